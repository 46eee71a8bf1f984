// input
rtl/checkers/pjt_link_timer_checker.sv
rtl/checkers/pjt_bdt_input_rx_checker.sv
rtl/checkers/pjt_bdt_input_checker.sv
// merge feature
rtl/checkers/pjt_bdt_merge_checker.sv
rtl/checkers/pjt_bdt_feature_checker.sv
// engine score
rtl/checkers/pjt_bdt_engine_checker.sv
rtl/checkers/pjt_bdt_score_checker.sv
// regs out
rtl/checkers/pjt_apb_port_checker.sv
rtl/checkers/pjt_bdt_regs_checker.sv
rtl/checkers/pjt_bdt_out_checker.sv
