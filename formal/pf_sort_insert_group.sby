# ==============================================================================
# pf_sort_insert_group.sby : one neutral group keeps the top 13
# ==============================================================================
# Lemma of pf_sort_reference.sby, which assumes it for every neutral group.
# Assumes the lemma of pf_sort_insert.sby for the four insertions of the
# group. The property reads a free list, pool and group held from the first
# cycle, so depth 1 proves it for every value of the key fields.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL -D PROVE_REFERENCE -D PROVE_MERGE --top pjt_pf_sort_formal -G NUM_CALO=1 -G NUM_TRACK=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_sort_merge.sv pjt_pf_sort.sv pjt_pf_sort_formal.sv
prep -top pjt_pf_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_pf_sort_merge.sv
../rtl/pjt_pf_sort.sv
pjt_pf_sort_formal.sv
