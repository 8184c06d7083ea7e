# Setup and hold repair as in the flow's clock tree step, with the resizer's highest buffer limit. A small
# unit with wide ports can need nearly as many hold buffers as it has instances (the NI-in error arbiter
# took 919 for about 1,800 and still fell short at half).
repair_timing_helper -max_buffer_percent 100
detailed_placement
check_placement -verbose
