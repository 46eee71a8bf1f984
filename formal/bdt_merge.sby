# ==============================================================================
# bdt_merge.sby : running top four equals the reference, 2 inputs
# ==============================================================================
# The running list is compared with a reference that inserts every jet in
# turn. This proof assumes the network and merge step lemmas over the same
# instance, which bdt_merge_network.sby and bdt_merge_step.sby prove from the
# same input rules, so the formal target must run all three.
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top pjt_bdt_merge_formal -G NUM_INPUTS=2 pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_merge_network.sv pjt_bdt_merge_sums.sv pjt_bdt_merge.sv pjt_bdt_merge_formal.sv
prep -top pjt_bdt_merge_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_bdt_pkg.sv
../rtl/pjt_bdt_merge_network.sv
../rtl/pjt_bdt_merge_sums.sv
../rtl/pjt_bdt_merge.sv
pjt_bdt_merge_formal.sv
