# ==============================================================================
# m44.sby : beat sort network with stage 2 as the first default
# ==============================================================================
[tasks]
small
default
large

[options]
mode prove

[engines]
abc pdr

[script]
small: read_slang -D FORMAL -G NUM_INPUTS=2 --top pjt_bdt_merge_network_equiv pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_merge_network.sv mutant/pjt_bdt_merge_network.sv pjt_bdt_merge_network_equiv.sv
default: read_slang -D FORMAL -G NUM_INPUTS=4 --top pjt_bdt_merge_network_equiv pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_merge_network.sv mutant/pjt_bdt_merge_network.sv pjt_bdt_merge_network_equiv.sv
large: read_slang -D FORMAL -G NUM_INPUTS=8 --top pjt_bdt_merge_network_equiv pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_merge_network.sv mutant/pjt_bdt_merge_network.sv pjt_bdt_merge_network_equiv.sv
prep -top pjt_bdt_merge_network_equiv

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_bdt_pkg.sv
../../rtl/pjt_bdt_merge_network.sv
mutant/pjt_bdt_merge_network.sv ../../build/equiv/m44/pjt_bdt_merge_network.sv
pjt_bdt_merge_network_equiv.sv
