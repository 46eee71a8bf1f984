# ==============================================================================
# bdt_merge_network.sby : sort network output is its sorted beat
# ==============================================================================
# Lemma of bdt_merge.sby at full width, from the input rules alone. The
# output is compared with a ranking of the beat two cycles earlier, so
# k-induction needs the pipeline's depth and a step more.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D PROVE_NETWORK --top pjt_bdt_merge_formal -G NUM_INPUTS=2 pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_merge_network.sv pjt_bdt_merge_sums.sv pjt_bdt_merge.sv pjt_bdt_merge_formal.sv
prep -top pjt_bdt_merge_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_bdt_pkg.sv
../rtl/pjt_bdt_merge_network.sv
../rtl/pjt_bdt_merge_sums.sv
../rtl/pjt_bdt_merge.sv
pjt_bdt_merge_formal.sv
