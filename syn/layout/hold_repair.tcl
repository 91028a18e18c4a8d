# hold repair after the clock tree, with a larger buffer budget
# The flow's own repair stops at a fifth of the instance count in added buffers. A
# block whose registers sit right behind wide input ports needs more, because its
# tree is long at the slow corner and every port bit must wait for it.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose
