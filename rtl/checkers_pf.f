// input
rtl/checkers/pjt_link_timer_checker.sv
rtl/checkers/pjt_bdt_input_rx_checker.sv
rtl/checkers/pjt_pf_input_track_rx_checker.sv
rtl/checkers/pjt_pf_input_checker.sv
// vertex link
rtl/checkers/pjt_pf_vertex_checker.sv
rtl/checkers/pjt_pf_link_checker.sv
// puppi sort out
rtl/checkers/pjt_pf_puppi_checker.sv
rtl/checkers/pjt_pf_sort_checker.sv
rtl/checkers/pjt_pf_out_checker.sv
// regs
rtl/checkers/pjt_apb_port_checker.sv
rtl/checkers/pjt_pf_regs_checker.sv
