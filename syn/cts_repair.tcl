# Timing repair after clock tree synthesis

# Repair setup and hold as the flow does, with a larger buffer limit
repair_timing_helper -max_buffer_percent $::env(MBO_HOLD_BUFFER_PERCENT)

# Legalize the buffers
detailed_placement
check_placement -verbose
