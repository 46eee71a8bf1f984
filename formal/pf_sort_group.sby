# ==============================================================================
# pf_sort_group.sby : group stages are their sorted steps, 1 link, 1 input
# ==============================================================================
# Lemma of pf_sort.sby, from the input rules alone. Both group stages hold
# their sorted step with its sums, and every stage flag of the unit is the
# one the streams put there.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL -D PROVE_GROUP --top pjt_pf_sort_formal -G NUM_CALO=1 -G NUM_TRACK=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_sort_merge.sv pjt_pf_sort.sv pjt_pf_sort_formal.sv
prep -top pjt_pf_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_pf_sort_merge.sv
../rtl/pjt_pf_sort.sv
pjt_pf_sort_formal.sv
