# ==============================================================================
# tag_reads.sby : every layer result is read fresh from its requantizer
# ==============================================================================
[options]
mode prove
depth 20

[engines]
abc pdr

[script]
read_slang -D FORMAL pjt_pkg.sv pjt_tag_pkg.sv pjt_tag_schedule.sv pjt_tag_weights.sv pjt_tag_operands.sv pjt_tag_mac_array.sv pjt_tag_combine.sv pjt_tag_requant.sv pjt_tag.sv pjt_tag_reads.sv
prep -top pjt_tag
flatten
opt_clean

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_tag_pkg.sv
../../rtl/pjt_tag_schedule.sv
../../rtl/pjt_tag_weights.sv
../../rtl/pjt_tag_operands.sv
../../rtl/pjt_tag_mac_array.sv
../../rtl/pjt_tag_combine.sv
../../rtl/pjt_tag_requant.sv
../../rtl/pjt_tag.sv
pjt_tag_reads.sv
