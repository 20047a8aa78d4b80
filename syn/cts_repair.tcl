# Timing repair after clock tree synthesis with a buffer budget of ARL_CTS_BUFFER_PERCENT of the
# instances. The flow's own repair step stops at repair_timing's default of 20 %, which the hold
# buffers of a unit with many flops behind its inputs can exceed, so the unit sets
# SKIP_CTS_REPAIR_TIMING and the same repair runs here instead.
repair_timing_helper -max_buffer_percent $::env(ARL_CTS_BUFFER_PERCENT)

# Legalize the repair
detailed_placement
check_placement -verbose
