# Hold repair past the buffer cap

# Every unit output must hold 0.5 ns after the edge, so a small unit whose outputs all leave
# from flops needs a hold buffer on nearly every output. The repair after the clock tree stops
# at a buffer count of 20% of the cells, which a unit of a few hundred cells reaches first, so
# the rest is repaired here. Where nothing misses hold, nothing changes.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
