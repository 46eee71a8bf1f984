// common
rtl/pjt_pkg.sv
rtl/pjt_bdt_pkg.sv
rtl/pjt_reset_sync.sv
rtl/pjt_ram.sv
rtl/pjt_link_timer.sv
rtl/pjt_input_timer.sv
rtl/pjt_apb_port.sv
rtl/pjt_counter.sv
rtl/pjt_error_log.sv
// input
rtl/pjt_bdt_input_rx.sv
rtl/pjt_bdt_input_read.sv
rtl/pjt_bdt_input.sv
// merge feature
rtl/pjt_bdt_merge_network.sv
rtl/pjt_bdt_merge_sums.sv
rtl/pjt_bdt_merge.sv
rtl/pjt_bdt_mass_table.sv
rtl/pjt_bdt_feature_mass.sv
rtl/pjt_bdt_feature.sv
// engine score
rtl/pjt_bdt_engine.sv
rtl/pjt_bdt_score.sv
// regs out
rtl/pjt_bdt_regs_counters.sv
rtl/pjt_bdt_regs_shadow.sv
rtl/pjt_bdt_regs.sv
rtl/pjt_bdt_out.sv
// top
rtl/pjt_bdt_top.sv
