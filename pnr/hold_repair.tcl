# =============================================================================
# hold_repair.tcl : hold repair behind the clock tree
# =============================================================================

# The flow's own hold repair stops at 20% new buffers. With a 40 ps clock
# uncertainty on hold, a unit with many short paths between flops needs more
# (the pool needs about one buffer per flop), so hold is repaired again here
# with a higher cap before routing.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
