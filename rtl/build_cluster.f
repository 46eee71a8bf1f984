// common
rtl/pjt_pkg.sv
rtl/pjt_reset_sync.sv
rtl/pjt_ram.sv
// link
rtl/pjt_link_rx.sv
rtl/pjt_link_timer.sv
rtl/pjt_link_read.sv
rtl/pjt_link.sv
// regs
rtl/pjt_apb_port.sv
rtl/pjt_counter.sv
rtl/pjt_error_log.sv
rtl/pjt_regs_counters.sv
rtl/pjt_regs.sv
// pileup window seed
rtl/pjt_pileup_carry_save.sv
rtl/pjt_pileup.sv
rtl/pjt_window.sv
rtl/pjt_seed_veto_map.sv
rtl/pjt_seed.sv
// sort out
rtl/pjt_sort_network.sv
rtl/pjt_sort.sv
rtl/pjt_out.sv
// top
rtl/pjt_top.sv
