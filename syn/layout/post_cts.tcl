# the reset tree is in place now, so recovery and removal are timed from here on
unset_path_exceptions -from [get_ports rst_ni]

# The clock uncertainty also holds for hold, so nearly every register needs a
# hold buffer at the fast corner and the repair runs past its default limit of
# buffers. Repair hold again with a higher limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
