# ==============================================================================
# pf_frames.sby : one output frame per crossing, 1 input, 1 link
# ==============================================================================
# Bounded check of the whole top from reset with every input free. The
# candidates held by the sort are cut to free values, which only adds
# behaviour, because no property reads them and the frame must not depend on
# them. The rest of the datapath is outside the cone of the properties. At
# depth 170 a trace can lock, resync with crossings in flight, drain, lock
# again and emit the first frame of the new orbit.
[options]
mode bmc
depth 170

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top pjt_pf_top_formal -G NUM_CALO=1 -G NUM_TRACK=1 pjt_pkg.sv pjt_bdt_pkg.sv pjt_pf_pkg.sv pjt_reset_sync.sv pjt_link_timer.sv pjt_input_timer.sv pjt_apb_port.sv pjt_counter.sv pjt_error_log.sv pjt_bdt_input_rx.sv pjt_pf_input_track_rx.sv pjt_pf_input_read.sv pjt_pf_input.sv pjt_pf_vertex.sv pjt_pf_recip_table.sv pjt_pf_link_pair.sv pjt_pf_link.sv pjt_pf_puppi.sv pjt_pf_sort_merge.sv pjt_pf_sort.sv pjt_pf_out.sv pjt_pf_regs_shadow.sv pjt_pf_regs_counters.sv pjt_pf_regs.sv pjt_pf_top.sv pjt_pf_top_formal.sv
prep -top pjt_pf_top_formal
flatten
cutpoint w:u_top.u_sort.sort_out_cand

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_bdt_pkg.sv
../rtl/pjt_pf_pkg.sv
../rtl/pjt_reset_sync.sv
../rtl/pjt_link_timer.sv
../rtl/pjt_input_timer.sv
../rtl/pjt_apb_port.sv
../rtl/pjt_counter.sv
../rtl/pjt_error_log.sv
../rtl/pjt_bdt_input_rx.sv
../rtl/pjt_pf_input_track_rx.sv
../rtl/pjt_pf_input_read.sv
../rtl/pjt_pf_input.sv
../rtl/pjt_pf_vertex.sv
../rtl/pjt_pf_recip_table.sv
../rtl/pjt_pf_link_pair.sv
../rtl/pjt_pf_link.sv
../rtl/pjt_pf_puppi.sv
../rtl/pjt_pf_sort_merge.sv
../rtl/pjt_pf_sort.sv
../rtl/pjt_pf_out.sv
../rtl/pjt_pf_regs_shadow.sv
../rtl/pjt_pf_regs_counters.sv
../rtl/pjt_pf_regs.sv
../rtl/pjt_pf_top.sv
pjt_pf_top_formal.sv
