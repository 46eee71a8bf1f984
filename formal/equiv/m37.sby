# ==============================================================================
# m37.sby : classifier read side taking the first tag match every cycle
# ==============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G NUM_INPUTS=4 --top pjt_bdt_input_read_equiv pjt_pkg.sv pjt_bdt_pkg.sv pjt_link_timer.sv pjt_bdt_input_read.sv mutant/pjt_bdt_input_read.sv pjt_bdt_input_read_equiv.sv
prep -top pjt_bdt_input_read_equiv

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_bdt_pkg.sv
../../rtl/pjt_link_timer.sv
../../rtl/pjt_bdt_input_read.sv
mutant/pjt_bdt_input_read.sv ../../build/equiv/m37/pjt_bdt_input_read.sv
pjt_bdt_input_read_equiv.sv
