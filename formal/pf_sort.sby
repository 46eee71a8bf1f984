# ==============================================================================
# pf_sort.sby : neutral register and output equal the reference
# ==============================================================================
# The neutral register is compared with a reference that starts from the
# charged reference and inserts every group in rank order. This proof assumes
# the group, step and charged lemmas over the same instance, which
# pf_sort_group.sby, pf_sort_step.sby and pf_sort_charged.sby prove from the
# same input rules, so the formal target must run all four.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL --top pjt_pf_sort_formal -G NUM_CALO=1 -G NUM_TRACK=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_pf_sort_merge.sv pjt_pf_sort.sv pjt_pf_sort_formal.sv
prep -top pjt_pf_sort_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_pf_sort_merge.sv
../rtl/pjt_pf_sort.sv
pjt_pf_sort_formal.sv
