source $::env(SCRIPTS_DIR)/load.tcl

load_design 4_1_cts.odb 4_cts.sdc
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement

# The first latency line of the report is that of the rising edge, with the
# earliest and the latest sink.
set bounds {}
foreach corner {WC BC} {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks clk] -scenes $corner
  set report [sta::redirect_string_end]
  if { ![regexp -line {^\s*([0-9.]+)\s+([0-9.]+)\s+latency$} $report -> early late] } {
    error "no clock latency at corner $corner"
  }
  puts [format "corner %s sink latency %.1f to %.1f ps" $corner $early $late]
  lappend bounds $early $late
}

set mean [expr {([lindex $bounds 0] + [lindex $bounds 1] + [lindex $bounds 2] + [lindex $bounds 3]) / 4.0}]
puts [format "clock latency %.0f ps" $mean]
