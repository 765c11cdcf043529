# Hold repair past the flow's buffer cap
# At BC many short paths between registers and from the ports need a hold
# buffer. The flow's own repair stops at 20% more cells, and the rest are
# repaired here before routing.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
