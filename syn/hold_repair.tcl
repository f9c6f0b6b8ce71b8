# Hold repair after the clock tree

# Repair hold again with room for more buffers. The delay lines join long chains
# of flip-flops Q to D, and each link needs its own hold buffer, which is more
# than the flow's default share of buffers allows.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
