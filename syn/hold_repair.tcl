# Hold repair without the buffer cap
# With the port clock on our tree, each ring input and output needs some
# 90 ps of padding, far more buffers than the flow's own repair may add (a
# fifth of the design). The repair goes on here until hold is met, whatever
# the count.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
