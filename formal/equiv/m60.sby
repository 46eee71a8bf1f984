# ==============================================================================
# m60.sby : score adder tree with the level sums reset to all ones
# ==============================================================================
[tasks]
small
default
large

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL -G NUM_ENGINES=1 --top pjt_bdt_score_equiv pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_score.sv mutant/pjt_bdt_score.sv pjt_bdt_score_equiv.sv
default: read_slang -D FORMAL -G NUM_ENGINES=4 --top pjt_bdt_score_equiv pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_score.sv mutant/pjt_bdt_score.sv pjt_bdt_score_equiv.sv
large: read_slang -D FORMAL -G NUM_ENGINES=8 --top pjt_bdt_score_equiv pjt_pkg.sv pjt_bdt_pkg.sv pjt_bdt_score.sv mutant/pjt_bdt_score.sv pjt_bdt_score_equiv.sv
prep -top pjt_bdt_score_equiv

[files]
../../rtl/pjt_pkg.sv
../../rtl/pjt_bdt_pkg.sv
../../rtl/pjt_bdt_score.sv
mutant/pjt_bdt_score.sv ../../build/equiv/m60/pjt_bdt_score.sv
pjt_bdt_score_equiv.sv
