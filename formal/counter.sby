# ==============================================================================
# counter.sby : saturating counter at the widths of the blocks
# ==============================================================================
# The wide steps are read from the packages, so the proof follows them. The
# induction closes at depth 2, and depth 5 takes the base case through the
# first three cycles after reset.
[tasks]
count16
count32
count32_mac
count32_pileup

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
count16: read_slang -D FORMAL --top pjt_counter_formal -G COUNT_W=16 -G STEP_W=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_counter.sv pjt_counter_formal.sv
count32: read_slang -D FORMAL --top pjt_counter_formal -G COUNT_W=32 -G STEP_W=1 pjt_pkg.sv pjt_pf_pkg.sv pjt_counter.sv pjt_counter_formal.sv
count32_mac: read_slang -D FORMAL --top pjt_counter_formal -G COUNT_W=32 -G STEP_W=pjt_pkg::MAC_COUNT_W pjt_pkg.sv pjt_pf_pkg.sv pjt_counter.sv pjt_counter_formal.sv
count32_pileup: read_slang -D FORMAL --top pjt_counter_formal -G COUNT_W=32 -G STEP_W=pjt_pf_pkg::PILEUP_COUNT_W pjt_pkg.sv pjt_pf_pkg.sv pjt_counter.sv pjt_counter_formal.sv
prep -top pjt_counter_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_counter.sv
pjt_counter_formal.sv
