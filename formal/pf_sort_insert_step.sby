# ==============================================================================
# pf_sort_insert_step.sby : one charged step keeps the top 13
# ==============================================================================
# Lemma of pf_sort_reference_charged.sby, which assumes it for every charged
# step. Assumes the lemma of pf_sort_insert.sby for the insertions of the
# step. The property reads a free list, pool, step and flags held from the
# first cycle, so depth 1 proves it for every value of the key fields.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL -D PROVE_REFERENCE -D PROVE_MERGE -D PROVE_CHARGED --top pjt_pf_sort_formal -G NUM_CALO=1 -G NUM_TRACK=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_sort_merge.sv pjt_pf_sort.sv pjt_pf_sort_formal.sv
prep -top pjt_pf_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_pf_sort_merge.sv
../rtl/pjt_pf_sort.sv
pjt_pf_sort_formal.sv
