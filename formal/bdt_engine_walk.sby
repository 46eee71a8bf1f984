# ==============================================================================
# bdt_engine_walk.sby : every row walks its reference path
# ==============================================================================
# Lemma of bdt_engine.sby, from the input rules alone. One row, free in the
# first cycle, is followed from the level 0 compare to the adder against the
# walk held from its vector's cycle. This proof assumes the table lemma over
# the same instance, which bdt_engine_tables.sby proves, so the formal
# target must run both.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL -D PROVE_WALK --top pjt_bdt_engine_formal pjt_pkg.sv pjt_bdt_pkg.sv pjt_ram.sv pjt_bdt_engine.sv pjt_bdt_engine_formal.sv
prep -top pjt_bdt_engine_formal
memory_map

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_bdt_pkg.sv
../rtl/pjt_ram.sv
../rtl/pjt_bdt_engine.sv
pjt_bdt_engine_formal.sv
