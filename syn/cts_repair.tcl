# Timing repair after the clock tree

# Give hold repair room for 60% more cells in buffers, where the stock flow
# stops at 20%. A unit's inputs carry the hold budget of the constraints at
# WC as well, where the unit's own tree is three to four times later than at
# BC, so every input path needs about 300 ps of hold buffers at WC.
repair_timing -setup_margin 0 -hold_margin $::env(HOLD_SLACK_MARGIN) -repair_tns 100 \
  -max_buffer_percent 60 -verbose

# Place the new buffers
detailed_placement
check_placement -verbose
