// common
rtl/pjt_pkg.sv
rtl/pjt_bdt_pkg.sv
rtl/pjt_pf_pkg.sv
rtl/pjt_reset_sync.sv
rtl/pjt_link_timer.sv
rtl/pjt_input_timer.sv
rtl/pjt_apb_port.sv
rtl/pjt_counter.sv
rtl/pjt_error_log.sv
// input
rtl/pjt_bdt_input_rx.sv
rtl/pjt_pf_input_track_rx.sv
rtl/pjt_pf_input_read.sv
rtl/pjt_pf_input.sv
// vertex
rtl/pjt_pf_vertex.sv
// link
rtl/pjt_pf_recip_table.sv
rtl/pjt_pf_link_pair.sv
rtl/pjt_pf_link.sv
// puppi sort out
rtl/pjt_pf_puppi.sv
rtl/pjt_pf_sort_merge.sv
rtl/pjt_pf_sort.sv
rtl/pjt_pf_out.sv
// regs
rtl/pjt_pf_regs_shadow.sv
rtl/pjt_pf_regs_counters.sv
rtl/pjt_pf_regs.sv
// top
rtl/pjt_pf_top.sv
