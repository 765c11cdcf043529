# Hold repair past the flow's buffer cap
# The 50 ps clock uncertainty counts for hold too, so at BC most short paths
# between registers need a hold buffer. The flow's own repair stops at 20%
# more cells, and the rest are repaired here before routing.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
