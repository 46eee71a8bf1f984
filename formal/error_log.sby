# ==============================================================================
# error_log.sby : sticky flags and error counts, 2 sources of 16 bits
# ==============================================================================
# The induction closes at depth 2, and depth 5 takes the base case through
# the first three cycles after reset.
[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top pjt_error_log_formal -G SOURCES=2 -G COUNT_W=16 pjt_counter.sv pjt_error_log.sv pjt_error_log_formal.sv
prep -top pjt_error_log_formal

[files]
../rtl/pjt_counter.sv
../rtl/pjt_error_log.sv
pjt_error_log_formal.sv
