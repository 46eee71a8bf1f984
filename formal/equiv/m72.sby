# ==============================================================================
# m72.sby : link unit with the crossing accumulators loaded in every cycle
# ==============================================================================
[tasks]
small
default
large

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL -G NUM_CALO=1 -G NUM_TRACK=1 --top pjt_pf_link_equiv pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_recip_table.sv pjt_pf_link_pair.sv pjt_pf_link.sv mutant/pjt_pf_link.sv pjt_pf_link_equiv.sv
default: read_slang -D FORMAL -G NUM_CALO=2 -G NUM_TRACK=2 --top pjt_pf_link_equiv pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_recip_table.sv pjt_pf_link_pair.sv pjt_pf_link.sv mutant/pjt_pf_link.sv pjt_pf_link_equiv.sv
large: read_slang -D FORMAL -G NUM_CALO=4 -G NUM_TRACK=4 --top pjt_pf_link_equiv pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_recip_table.sv pjt_pf_link_pair.sv pjt_pf_link.sv mutant/pjt_pf_link.sv pjt_pf_link_equiv.sv
prep -top pjt_pf_link_equiv
# The reciprocal tables come out of the front end as ROMs, whose contents the
# induction step would take as free, so they are mapped to logic first.
memory_map
opt -fast

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_pf_pkg.sv
../../rtl/pjt_pf_recip_table.sv
../../rtl/pjt_pf_link_pair.sv
../../rtl/pjt_pf_link.sv
mutant/pjt_pf_link.sv ../../build/equiv/m72/pjt_pf_link.sv
pjt_pf_link_equiv.sv
