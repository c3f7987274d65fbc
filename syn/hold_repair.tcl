# Second hold repair after the clock tree, with a larger buffer budget than the flow's.
# Units whose outputs leave registers directly (the register banks) need more hold buffers
# than a fifth of their cell count, where the flow's repair stops.
if {[worst_slack -min] < 0} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
  detailed_placement
  check_placement -verbose
}
