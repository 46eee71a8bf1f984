// =============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// Package constants are shared by every unit, the register header and the
// testbench, so no single build reads all of them.
lint_off -rule UNUSEDPARAM -file "*/pjt_pkg.sv"
