# ==============================================================================
# m24.sby : whole tagger with the conv valid flag set at reset
# ==============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL pjt_pkg.sv pjt_tag_pkg.sv pjt_tag_schedule.sv pjt_tag_weights.sv pjt_tag_operands.sv pjt_tag_mac_array.sv pjt_tag_combine.sv pjt_tag_requant.sv pjt_tag.sv mutant/pjt_tag_schedule.sv mutant/pjt_tag_weights.sv mutant/pjt_tag_operands.sv mutant/pjt_tag_mac_array.sv mutant/pjt_tag_combine.sv mutant/pjt_tag_requant.sv mutant/pjt_tag.sv pjt_tag_equiv.sv
prep -top pjt_tag_equiv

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
mutant/pjt_tag_schedule.sv ../../build/equiv/m24/pjt_tag_schedule.sv
mutant/pjt_tag_weights.sv ../../build/equiv/m24/pjt_tag_weights.sv
mutant/pjt_tag_operands.sv ../../build/equiv/m24/pjt_tag_operands.sv
mutant/pjt_tag_mac_array.sv ../../build/equiv/m24/pjt_tag_mac_array.sv
mutant/pjt_tag_combine.sv ../../build/equiv/m24/pjt_tag_combine.sv
mutant/pjt_tag_requant.sv ../../build/equiv/m24/pjt_tag_requant.sv
mutant/pjt_tag.sv ../../build/equiv/m24/pjt_tag.sv
pjt_tag_equiv.sv
