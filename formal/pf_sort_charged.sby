# ==============================================================================
# pf_sort_charged.sby : charged register equals its reference, 1 link
# ==============================================================================
# Lemma of pf_sort.sby. The charged register is compared with a reference
# that inserts every step in rank order. This proof assumes the group and
# step lemmas over the same instance, which pf_sort_group.sby and
# pf_sort_step.sby prove from the same input rules.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL -D PROVE_CHARGED --top pjt_pf_sort_formal -G NUM_CALO=1 -G NUM_TRACK=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_sort_merge.sv pjt_pf_sort.sv pjt_pf_sort_formal.sv
prep -top pjt_pf_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_pf_sort_merge.sv
../rtl/pjt_pf_sort.sv
pjt_pf_sort_formal.sv
