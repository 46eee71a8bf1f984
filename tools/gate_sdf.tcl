# ==============================================================================
# gate_sdf.tcl : delays of a routed layout at one corner
# ==============================================================================
foreach lib $::env(SDF_LIBS) {
  read_liberty $lib
}
read_db $::env(SDF_DB)
read_sdc $::env(SDF_SDC)
read_spef $::env(SDF_SPEF)

# The timer leaves the set and reset arcs of the flops out, and without
# this option their rows in the file hold zero.
write_sdf -compute_unused_arcs $::env(SDF_OUT)
