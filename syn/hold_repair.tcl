# Hold repair after the clock tree may add buffers on up to half of the
# instances, because short register paths of table-like logic need more pads
# at the fast corner than the flow's default share of 20 percent allows.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
