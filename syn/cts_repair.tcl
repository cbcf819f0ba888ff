# repair after clock tree synthesis with the buffer limit of the piece
log_cmd repair_timing -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -hold_margin $::env(HOLD_SLACK_MARGIN) -repair_tns $::env(TNS_END_PERCENT) \
  -max_buffer_percent $::env(CTC_CTS_BUFFER_PERCENT) -verbose
log_cmd detailed_placement
check_placement -verbose
