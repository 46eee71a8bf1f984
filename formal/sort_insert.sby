# ==============================================================================
# sort_insert.sby : one insertion keeps the top six of its pool
# ==============================================================================
# Lemma of sort_reference.sby at full width. The property reads the harness
# state of one cycle only, so depth 1 proves it for every value of that state.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D PROVE_INSERT pjt_pkg.sv pjt_sort_network.sv pjt_sort.sv pjt_sort_formal.sv
prep -top pjt_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_sort_network.sv
../rtl/pjt_sort.sv
pjt_sort_formal.sv
