# ==============================================================================
# bdt_merge_reference.sby : reference list is the top four of its crossing
# ==============================================================================
# Assumes the lemma of bdt_merge_insert.sby, which is proved for every state
# of the harness, and the distinct places of the input format.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D PROVE_REFERENCE --top pjt_bdt_merge_formal -G NUM_INPUTS=2 pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_merge_network.sv pjt_bdt_merge_sums.sv pjt_bdt_merge.sv pjt_bdt_merge_formal.sv
prep -top pjt_bdt_merge_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_bdt_pkg.sv
../rtl/pjt_bdt_merge_network.sv
../rtl/pjt_bdt_merge_sums.sv
../rtl/pjt_bdt_merge.sv
pjt_bdt_merge_formal.sv
