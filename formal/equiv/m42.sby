# ==============================================================================
# m42.sby : global merge taking the crossing context from every beat
# ==============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G NUM_INPUTS=4 --top pjt_bdt_merge_equiv pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_merge_network.sv pjt_bdt_merge_sums.sv pjt_bdt_merge.sv mutant/pjt_bdt_merge.sv pjt_bdt_merge_equiv.sv
prep -top pjt_bdt_merge_equiv

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_bdt_pkg.sv
../../rtl/pjt_bdt_merge_network.sv
../../rtl/pjt_bdt_merge_sums.sv
../../rtl/pjt_bdt_merge.sv
mutant/pjt_bdt_merge.sv ../../build/equiv/m42/pjt_bdt_merge.sv
pjt_bdt_merge_equiv.sv
