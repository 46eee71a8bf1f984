# ==============================================================================
# bdt_merge_step.sby : one merge is the top four of both lists
# ==============================================================================
# Lemma of bdt_merge.sby at full width, from the input rules alone. The
# merged list is a function of one cycle's state, so depth 1 proves it for
# every sorted running list and beat.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D PROVE_STEP --top pjt_bdt_merge_formal -G NUM_INPUTS=2 pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_merge_network.sv pjt_bdt_merge_sums.sv pjt_bdt_merge.sv pjt_bdt_merge_formal.sv
prep -top pjt_bdt_merge_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_bdt_pkg.sv
../rtl/pjt_bdt_merge_network.sv
../rtl/pjt_bdt_merge_sums.sv
../rtl/pjt_bdt_merge.sv
pjt_bdt_merge_formal.sv
