# ==============================================================================
# bdt_merge_insert.sby : one insertion keeps the top four of its pool
# ==============================================================================
# Lemma of bdt_merge_reference.sby. The property reads the harness state of
# one cycle only, so depth 1 proves it for every value of that state.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D PROVE_INSERT --top pjt_bdt_merge_formal -G NUM_INPUTS=2 pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_merge_network.sv pjt_bdt_merge_sums.sv pjt_bdt_merge.sv pjt_bdt_merge_formal.sv
prep -top pjt_bdt_merge_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_bdt_pkg.sv
../rtl/pjt_bdt_merge_network.sv
../rtl/pjt_bdt_merge_sums.sv
../rtl/pjt_bdt_merge.sv
pjt_bdt_merge_formal.sv
