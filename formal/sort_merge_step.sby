# ==============================================================================
# sort_merge_step.sby : one merge is the top six of both lists
# ==============================================================================
# Lemma of sort_merge.sby at full width, from the input rules alone. Any
# sorted running list and sorted ring list are merged into the top six of
# their union, which the harness ranks in the cycle before.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D PROVE_MERGE pjt_pkg.sv pjt_sort_network.sv pjt_sort.sv pjt_sort_formal.sv
prep -top pjt_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_sort_network.sv
../rtl/pjt_sort.sv
pjt_sort_formal.sv
