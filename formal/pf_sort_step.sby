# ==============================================================================
# pf_sort_step.sby : one merge is the top 13 of both lists
# ==============================================================================
# Lemma of pf_sort.sby, from the input rules alone. The merged list is a
# function of one cycle's state, so depth 1 proves it for every sorted held
# list and sorted group of both registers.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL -D PROVE_STEP --top pjt_pf_sort_formal -G NUM_CALO=1 -G NUM_TRACK=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_sort_merge.sv pjt_pf_sort.sv pjt_pf_sort_formal.sv
prep -top pjt_pf_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_pf_sort_merge.sv
../rtl/pjt_pf_sort.sv
pjt_pf_sort_formal.sv
