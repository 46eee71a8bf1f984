// =============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// Package constants are shared by every unit, the register header and the
// testbench, so no single build reads all of them.
lint_off -rule UNUSEDPARAM -file "*/pjt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pjt_bdt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pjt_pf_pkg.sv"

// The tag build's map channels, weights and tag banks have no reader in the
// cluster build. Synthesis removes the logic that drives them.
lint_off -rule UNUSEDSIGNAL -file "*/pjt_top.sv" -match "*regs_tag_weight*"
lint_off -rule UNUSEDSIGNAL -file "*/pjt_top.sv" -match "*regs_tag_bank*"
lint_off -rule UNUSEDSIGNAL -file "*/pjt_top.sv" -match "*pileup_map_region_s7*"

// The synchronizer output is the asynchronous reset of the block and also
// shifts through the synchronizer itself, which is the purpose of the wrapper.
lint_off -rule SYNCASYNCNET -file "*/pjt_reset_sync.sv"
