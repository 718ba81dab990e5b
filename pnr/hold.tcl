# Hold repair once more after the clock tree
#
# The flow's own repair after the tree stops at its default share of new
# buffers (RSZ-0508), which the 60 ps of clock uncertainty at the fast corner
# can use up on blocks with wide buses. This pass has no such share.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
