# Hold repair of port paths after the clock tree
#
# Port delays are timed against the ideal clock while the registers see the
# tree's latency (about 200 ps), so nearly every input bit needs that much
# delay in buffers. That is far more new buffers than the default share that
# repair_timing allows, so hold is repaired once more here without that limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
