// link
rtl/checkers/pjt_link_rx_checker.sv
rtl/checkers/pjt_link_timer_checker.sv
rtl/checkers/pjt_link_checker.sv
// regs
rtl/checkers/pjt_apb_port_checker.sv
rtl/checkers/pjt_regs_checker.sv
// pileup window seed
rtl/checkers/pjt_pileup_checker.sv
rtl/checkers/pjt_window_checker.sv
rtl/checkers/pjt_seed_checker.sv
// sort out
rtl/checkers/pjt_sort_checker.sv
rtl/checkers/pjt_out_checker.sv
