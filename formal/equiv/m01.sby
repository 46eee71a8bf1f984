# ==============================================================================
# m01.sby : link read with good flags reset high
# ==============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL pjt_pkg.sv pjt_link_read.sv mutant/pjt_link_read.sv pjt_link_read_equiv.sv
prep -top pjt_link_read_equiv

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_link_read.sv
mutant/pjt_link_read.sv ../../build/equiv/m01/pjt_link_read.sv
pjt_link_read_equiv.sv
