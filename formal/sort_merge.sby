# ==============================================================================
# sort_merge.sby : streaming top six equals a full sort, 4 rings by 6 sectors
# ==============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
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
