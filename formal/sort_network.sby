# ==============================================================================
# sort_network.sby : ring network output is its sorted ring
# ==============================================================================
# Lemma of sort_merge.sby at full width, from the input rules alone. The
# network output is compared with a ranking of the candidates five cycles
# earlier, so k-induction needs the pipeline's depth and one more step.
[options]
mode prove
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D PROVE_NETWORK pjt_pkg.sv pjt_sort_network.sv pjt_sort.sv pjt_sort_formal.sv
prep -top pjt_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_sort_network.sv
../rtl/pjt_sort.sv
pjt_sort_formal.sv
