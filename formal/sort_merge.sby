# ==============================================================================
# sort_merge.sby : streaming top six equals a full sort, 4 rings by 6 sectors
# ==============================================================================
# The running list is compared with a reference that inserts every candidate
# in turn. This proof assumes the network and merge lemmas over the same
# instance. That is sound only because sort_network.sby and
# sort_merge_step.sby prove both lemmas for every input that keeps the same
# input rules, so the formal target fails unless all three pass.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL pjt_pkg.sv pjt_sort_network.sv pjt_sort.sv pjt_sort_formal.sv
prep -top pjt_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_sort_network.sv
../rtl/pjt_sort.sv
pjt_sort_formal.sv
