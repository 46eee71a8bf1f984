# ==============================================================================
# sort_reference.sby : reference list is the top six of its crossing
# ==============================================================================
# Assumes the lemma of sort_insert.sby, which is proved for every state of
# the harness. This proof also assumes that every candidate sits at its own
# place, which the unit proofs do not need.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D PROVE_REFERENCE pjt_pkg.sv pjt_sort_network.sv pjt_sort.sv pjt_sort_formal.sv
prep -top pjt_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_sort_network.sv
../rtl/pjt_sort.sv
pjt_sort_formal.sv
