# ==============================================================================
# m33.sby : tree engine with the next walk register loading every cycle
# ==============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL pjt_pkg.sv pjt_bdt_pkg.sv pjt_ram_model.sv pjt_bdt_engine.sv mutant/pjt_bdt_engine.sv pjt_bdt_engine_equiv.sv
prep -top pjt_bdt_engine_equiv

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_bdt_pkg.sv
pjt_ram_model.sv
../../rtl/pjt_bdt_engine.sv
mutant/pjt_bdt_engine.sv ../../build/equiv/m33/pjt_bdt_engine.sv
pjt_bdt_engine_equiv.sv
