# ==============================================================================
# bdt_engine.sby : engine sum equals a reference walk of its rows
# ==============================================================================
# The tables start free and change only through the table port while no
# crossing walks. This proof assumes the walk lemma over the same instance,
# which bdt_engine_walk.sby proves from the same input rules for every row,
# so the formal target must run both. Depth 2 gives one step of induction
# hypothesis, because a clocked assertion checks the cycle before its step.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL --top pjt_bdt_engine_formal pjt_pkg.sv pjt_bdt_pkg.sv pjt_ram.sv pjt_bdt_engine.sv pjt_bdt_engine_formal.sv
prep -top pjt_bdt_engine_formal
memory_map

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_bdt_pkg.sv
../rtl/pjt_ram.sv
../rtl/pjt_bdt_engine.sv
pjt_bdt_engine_formal.sv
