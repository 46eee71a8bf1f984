# ==============================================================================
# m20.sby : seed finder with the veto limit loading every cycle
# ==============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL pjt_pkg.sv pjt_seed_veto_map.sv pjt_seed.sv mutant/pjt_seed.sv pjt_seed_equiv.sv
prep -top pjt_seed_equiv

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_seed_veto_map.sv
../../rtl/pjt_seed.sv
mutant/pjt_seed.sv ../../build/equiv/m20/pjt_seed.sv
pjt_seed_equiv.sv
