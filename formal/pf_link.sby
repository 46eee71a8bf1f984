# ==============================================================================
# pf_link.sby : track links equal a reference minimum, 1 input, 1 link
# ==============================================================================
# The whole link unit is checked. The harness also proves that the unit's
# staging and cluster registers hold the clusters of the crossing in replay,
# so depth 10 covers the pipeline from replay to candidate. The PUPPI terms
# and sums are outside the properties.
[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top pjt_pf_link_formal -G NUM_CALO=1 -G NUM_TRACK=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_recip_table.sv pjt_pf_link_pair.sv pjt_pf_link.sv pjt_pf_link_formal.sv
prep -top pjt_pf_link_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_pf_recip_table.sv
../rtl/pjt_pf_link_pair.sv
../rtl/pjt_pf_link.sv
pjt_pf_link_formal.sv
