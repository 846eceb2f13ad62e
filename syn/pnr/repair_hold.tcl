# Shift chains and registered outputs, as in the line buffer, need more hold
# buffers than the 20 % of the cells at which the flow's repair stops. The
# repair runs again with room for as many buffers as there are cells, and
# only warns when that is reached. The new buffers are then placed.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -warn_on_max_buffer_count
detailed_placement
check_placement
