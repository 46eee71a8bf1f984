# ==============================================================================
# hold_repair.tcl : hold repair beyond the default buffer cap
# ==============================================================================

# Units whose inputs feed many registers directly need a hold buffer on each
# path, more than the repair of the clock tree step adds under its default cap
# of 20 % of the cells, so hold is repaired again here with a higher cap.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
