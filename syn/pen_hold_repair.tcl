# ============================================================================
# pen_hold_repair.tcl : hold repair past the default buffer limit
# ============================================================================

# Every input port is timed from the ideal clock edge with its 0.5 ns minimum
# delay, while the registers behind it are clocked at the end of the clock
# tree, up to a few nanoseconds later on the larger layouts. Each input path
# therefore needs that much delay, and the repair after the clock tree stops
# at its default limit of buffers (a fifth of the instances) short of it.
# This pass lifts the limit and keeps the setup slack.
set HOLD_BUFFER_PERCENT 50

estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $HOLD_BUFFER_PERCENT -verbose
detailed_placement
check_placement -verbose
