# Hold repair past the default buffer cap
# Input ports carry a minimum delay of 20 ps against a clock that reaches the
# registers and macros some 250 ps late, so every input path needs that much
# in hold buffers. On the scratchpad's macro pins this passes the repair's
# default cap of a fifth of the cells, so we lift the cap and place again.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
