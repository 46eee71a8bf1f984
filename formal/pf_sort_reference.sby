# ==============================================================================
# pf_sort_reference.sby : neutral reference is the top 13 of the crossing
# ==============================================================================
# Assumes the group lemma of pf_sort_insert_group.sby, the stream invariant
# of pf_sort_group.sby, the candidate index of every place, and the charged
# lemma of pf_sort_reference_charged.sby over the same instance. Only the key
# fields of the harness copies are kept.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL -D PROVE_REFERENCE --top pjt_pf_sort_formal -G NUM_CALO=1 -G NUM_TRACK=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_sort_merge.sv pjt_pf_sort.sv pjt_pf_sort_formal.sv
prep -top pjt_pf_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_pf_sort_merge.sv
../rtl/pjt_pf_sort.sv
pjt_pf_sort_formal.sv
