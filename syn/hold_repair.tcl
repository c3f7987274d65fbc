# Second hold repair after the clock tree, with a larger buffer budget than the flow's, which
# stops at a fifth of the cell count. It runs only where hold is still missed at some corner.
if {[worst_slack -min] < 0} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
  detailed_placement
  check_placement -verbose
}
