# Setup and hold repair as in the flow's clock tree step, with a higher buffer limit. A small unit with
# wide ports can need more hold buffers than it has instances (the NI-in error arbiter took 919 for about
# 1,800 and still fell short at half), so the limit is three times the instances.
repair_timing_helper -max_buffer_percent 300
detailed_placement
check_placement -verbose
