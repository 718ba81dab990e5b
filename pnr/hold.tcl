# Hold repair once more after the clock tree
#
# The flow's own repair after the tree stops at its default share of new
# buffers, which the 60 ps of clock uncertainty on short paths can use up in
# blocks with wide buses. This pass may add as many buffers as the block has
# cells.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
