# Shift chains and registered outputs, as in the line buffer, need more hold
# buffers than the 20 % of the cells at which the flow's repair stops. The
# repair is run again without that cap, and the new buffers are placed.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement
