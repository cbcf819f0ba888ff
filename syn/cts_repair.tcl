# the flow's repair after clock tree synthesis with the buffer limit of the piece
repair_timing_helper -max_buffer_percent $::env(CTC_CTS_BUFFER_PERCENT)
log_cmd detailed_placement
check_placement -verbose
