# ==============================================================================
# pf_sort_insert.sby : one insertion keeps the top 13 of its pool
# ==============================================================================
# Lemma of pf_sort_reference.sby. The property reads a free list, pool and
# candidate held from the first cycle, so depth 1 proves it for every value.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL -D PROVE_INSERT --top pjt_pf_sort_formal -G NUM_CALO=1 -G NUM_TRACK=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_sort_merge.sv pjt_pf_sort.sv pjt_pf_sort_formal.sv
prep -top pjt_pf_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_pf_sort_merge.sv
../rtl/pjt_pf_sort.sv
pjt_pf_sort_formal.sv
