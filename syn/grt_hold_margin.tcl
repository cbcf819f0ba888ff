# hold margin of the repair after global routing
set ::env(HOLD_SLACK_MARGIN) $::env(CTC_GRT_HOLD_MARGIN)
