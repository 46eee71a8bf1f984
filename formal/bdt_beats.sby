# ==============================================================================
# bdt_beats.sby : one decision beat per crossing, 2 inputs, 1 engine
# ==============================================================================
# Bounded check of the whole top from reset. The datapath is outside the cone
# of the properties and is dropped before the check. At depth 150 a trace can
# lock, resync with crossings in flight, drain, lock again and emit the first
# beat of the new orbit.
[options]
mode bmc
depth 150

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top pjt_bdt_top_formal -G NUM_INPUTS=2 -G NUM_ENGINES=1 pjt_pkg.sv pjt_bdt_pkg.sv pjt_reset_sync.sv pjt_ram.sv pjt_link_timer.sv pjt_input_timer.sv pjt_apb_port.sv pjt_counter.sv pjt_error_log.sv pjt_bdt_input_rx.sv pjt_bdt_input_read.sv pjt_bdt_input.sv pjt_bdt_merge_network.sv pjt_bdt_merge_sums.sv pjt_bdt_merge.sv pjt_bdt_mass_table.sv pjt_bdt_feature_mass.sv pjt_bdt_feature.sv pjt_bdt_engine.sv pjt_bdt_score.sv pjt_bdt_regs_counters.sv pjt_bdt_regs_shadow.sv pjt_bdt_regs.sv pjt_bdt_out.sv pjt_bdt_top.sv pjt_bdt_top_formal.sv
prep -top pjt_bdt_top_formal

[files]
../rtl/pjt_pkg.sv
../rtl/pjt_bdt_pkg.sv
../rtl/pjt_reset_sync.sv
../rtl/pjt_ram.sv
../rtl/pjt_link_timer.sv
../rtl/pjt_input_timer.sv
../rtl/pjt_apb_port.sv
../rtl/pjt_counter.sv
../rtl/pjt_error_log.sv
../rtl/pjt_bdt_input_rx.sv
../rtl/pjt_bdt_input_read.sv
../rtl/pjt_bdt_input.sv
../rtl/pjt_bdt_merge_network.sv
../rtl/pjt_bdt_merge_sums.sv
../rtl/pjt_bdt_merge.sv
../rtl/pjt_bdt_mass_table.sv
../rtl/pjt_bdt_feature_mass.sv
../rtl/pjt_bdt_feature.sv
../rtl/pjt_bdt_engine.sv
../rtl/pjt_bdt_score.sv
../rtl/pjt_bdt_regs_counters.sv
../rtl/pjt_bdt_regs_shadow.sv
../rtl/pjt_bdt_regs.sv
../rtl/pjt_bdt_out.sv
../rtl/pjt_bdt_top.sv
pjt_bdt_top_formal.sv
