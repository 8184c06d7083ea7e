# Setup and hold repair as in the flow's clock tree step, with room for half as many buffers as instances.
repair_timing_helper -max_buffer_percent 50
detailed_placement
check_placement -verbose
