# ==============================================================================
# bdt_engine_tables.sby : held reference walks agree with the tables
# ==============================================================================
# Lemma of bdt_engine_walk.sby, from the input rules alone. PROVE_WALK
# selects the single tracked row and PROVE_TABLES the property. A held walk
# is checked one level at a time against the tables and its vector for as
# long as its crossing is in flight.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D FORMAL -D PROVE_WALK -D PROVE_TABLES --top pjt_bdt_engine_formal pjt_pkg.sv pjt_bdt_pkg.sv pjt_ram.sv pjt_bdt_engine.sv pjt_bdt_engine_formal.sv
prep -top pjt_bdt_engine_formal
memory_map

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_bdt_pkg.sv
../rtl/pjt_ram.sv
../rtl/pjt_bdt_engine.sv
pjt_bdt_engine_formal.sv
