# Hold repair after clock tree synthesis

# Repair hold again with a higher buffer cap. The flow's own repair stops at
# 20 % of the instances in buffers, which leaves short register paths of the
# wide units below zero at BC after routing.
log_cmd estimate_parasitics -placement
log_cmd repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(BSR_HOLD_BUFFER_PERCENT) -verbose

# Legalize the new buffers
log_cmd detailed_placement
check_placement -verbose
