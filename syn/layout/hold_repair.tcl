# hold repair with a larger buffer budget
# The flow's own repair stops at a fifth of the instance count in added buffers. A
# block whose registers sit right behind wide input ports can need more.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
detailed_placement
check_placement -verbose
