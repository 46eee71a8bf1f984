# ==============================================================================
# m25_requant.sby : requantizer that always loads, equal while fresh
# ==============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL pjt_pkg.sv pjt_tag_requant.sv mutant/pjt_tag_requant.sv pjt_tag_requant_equiv.sv
prep -top pjt_tag_requant_equiv

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_tag_requant.sv
mutant/pjt_tag_requant.sv ../../build/equiv/m25/pjt_tag_requant.sv
pjt_tag_requant_equiv.sv
