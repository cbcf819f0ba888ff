source $::env(SCRIPTS_DIR)/load.tcl

# Before routing only the reported corner is loaded, so the timer keeps one
# set of arrivals for the full top instead of two.
set corner WC
set stage [string index [file tail $::env(CTC_TIMING_DB)] 0]
set placed [expr {$stage >= 3}]
set routed [expr {$stage >= 5}]
if { !$routed } {
  set ::env(CORNERS) $corner
}
load_design $::env(CTC_TIMING_DB) $::env(CTC_TIMING_SDC)

set path_count $::env(CTC_TIMING_PATHS)
set heavy_fanout $::env(CTC_TIMING_FANOUT)
if { $routed } {
  set_propagated_clock [all_clocks]
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef [file join $::env(RESULTS_DIR) ctc_route.spef]
  write_spef $spef
  read_spef $spef
} elseif { $placed } {
  estimate_parasitics -placement
}

proc net_fanout { pin } {
  if { [get_property $pin is_port] } {
    set net [get_nets -quiet [get_full_name $pin]]
  } else {
    set net [get_nets -quiet -of_objects $pin]
  }
  if { $net == "" } {
    return 0
  }
  return [expr {[[sta::sta_to_db_net $net] getTermCount] - 1}]
}

# size
# report_cell_usage walks the instances in C++. A Tcl loop over getInsts
# creates a command for every instance, which runs to gigabytes on the top.
sta::redirect_string_begin
report_cell_usage
set usage [sta::redirect_string_end]
set usage_count {}
set usage_area {}
foreach line [split $usage "\n"] {
  if { [regexp {^\s*(Macro|Fill cell|Total)\s+([0-9]+)\s+([0-9.]+)} $line -> kind count area] } {
    dict set usage_count $kind $count
    dict set usage_area $kind $area
  }
}
foreach kind {Macro {Fill cell}} {
  if { ![dict exists $usage_count $kind] } {
    dict set usage_count $kind 0
    dict set usage_area $kind 0.0
  }
}
set macro_count [dict get $usage_count Macro]
set macro_area [dict get $usage_area Macro]

# filler cells of a routed design are left out of the count
set cell_count [expr {[dict get $usage_count Total] - $macro_count - [dict get $usage_count {Fill cell}]}]
set cell_area [expr {[dict get $usage_area Total] - $macro_area - [dict get $usage_area {Fill cell}]}]

puts ""
puts "design $::env(DESIGN_NAME) from $::env(CTC_TIMING_DB), corner $corner"
puts [format "standard cells %d, area %.1f um2" $cell_count $cell_area]
puts [format "macros %d, area %.1f um2" $macro_count $macro_area]

# Before placement rst_n reaches every flop through one unbuffered net, so
# its paths are reported on their own line and left out of the rest of the
# report. After placement the reset tree is buffered and timed like any net.
set reset_port [get_ports -quiet rst_n]
if { !$placed && $reset_port != "" } {
  set reset_paths [find_timing_paths -path_delay max -scenes $corner -from $reset_port]
  if { [llength $reset_paths] > 0 } {
    puts [format "worst setup slack from rst_n %.1f ps (unbuffered)" \
      [get_property [lindex $reset_paths 0] slack]]
  }
  set_false_path -from $reset_port
}
puts [format "worst setup slack %.1f ps" [sta::worst_slack -max -scene $corner]]
puts [format "total negative setup slack %.1f ps" [sta::total_negative_slack -max -scene $corner]]
puts "failing setup endpoints [sta::endpoint_violation_count max]"

# worst path families
# Bit and array indices are folded, so each line stands for the worst of a
# group of parallel paths. Levels count the cell outputs after the launch
# point. The heavy delay is the part of the path spent driving nets with at
# least CTC_TIMING_FANOUT loads, which placement buffers, so a path whose
# slack is mostly heavy delay is a fanout problem rather than a depth one.
proc fold_indices { name } {
  regsub -all {\\?\[[0-9]+\\?\]} $name {[*]} name
  regsub -all {_[0-9]+_} $name {_N_} name
  return $name
}

# One search serves both lists below. The families come from the first
# 100 x CTC_TIMING_PATHS endpoints, and the instance pairs from 50 times more,
# because on the top the worst families can all fall in one unit.
set family_count [expr {$path_count * 100}]
set pair_count [expr {$family_count * 50}]
set path_ends [find_timing_paths -path_delay max -scenes $corner \
  -group_path_count $pair_count -endpoint_path_count 1 -sort_by_slack]

puts ""
puts "worst $path_count setup path families (heavy fanout is $heavy_fanout loads or more)"
set families {}
set rows {}
set names {}
foreach path_end [lrange $path_ends 0 [expr {$family_count - 1}]] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set family "[fold_indices $start] [fold_indices $end]"
  if { [dict exists $families $family] } {
    dict incr families $family
    continue
  }
  if { [dict size $families] >= $path_count } {
    continue
  }
  dict set families $family 1
  set levels 0
  set worst_fanout 0
  set heavy_delay 0.0
  set previous_arrival 0.0
  set carry 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    set step [expr {$arrival - $previous_arrival}]
    if { $carry } {
      set heavy_delay [expr {$heavy_delay + $step}]
    }
    set carry 0
    if { [get_property $pin direction] == "output" || ($first && [get_property $pin is_port]) } {
      if { !$first } {
        incr levels
      }
      set fanout [net_fanout $pin]
      if { $fanout > $worst_fanout } {
        set worst_fanout $fanout
      }
      if { $fanout >= $heavy_fanout } {
        set heavy_delay [expr {$heavy_delay + $step}]
        set carry 1
      }
    }
    set previous_arrival $arrival
    set first 0
  }
  dict set rows $family [format "%9.1f %6d %7d %9.1f" [get_property $path_end slack] $levels \
    $worst_fanout $heavy_delay]
  dict set names $family "$start -> $end"
}
puts [format "%9s %6s %7s %9s %6s  %s" slack levels fanout heavy paths "startpoint -> endpoint"]
dict for {family row} $rows {
  puts [format "%s %6d  %s" $row [dict get $families $family] [dict get $names $family]]
}

# worst path per pair of top-level instances
# A pin of a cell in the top itself has no hierarchy in its instance name.
proc top_instance { pin_name } {
  set cut [string last "/" $pin_name]
  if { $cut < 0 } {
    return "port"
  }
  if { [regexp {^([^./]+)[./]} [string range $pin_name 0 [expr {$cut - 1}]] -> instance] } {
    return [fold_indices $instance]
  }
  return "top"
}

puts ""
puts "worst setup path per pair of top-level instances among the [llength $path_ends] worst endpoints"
if { [llength $path_ends] > 0 } {
  puts [format "down to %.1f ps" [get_property [lindex $path_ends end] slack]]
}
set pairs {}
foreach path_end $path_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set pair "[top_instance $start] -> [top_instance $end]"
  if { [dict exists $pairs $pair] } {
    dict set pairs $pair count [expr {[dict get $pairs $pair count] + 1}]
  } else {
    dict set pairs $pair [dict create slack [get_property $path_end slack] count 1 \
      path "$start -> $end"]
  }
}
unset path_ends
puts [format "%9s %6s  %s" slack paths "instances: worst path"]
dict for {pair entry} $pairs {
  puts [format "%9.1f %6d  %s: %s" [dict get $entry slack] [dict get $entry count] $pair \
    [dict get $entry path]]
}

# heavy nets
# The fanout check of the timer flags loads above the limit, so the limit is
# one below the heavy fanout. It walks the drivers in C++, where a Tcl walk
# over every net made a command per object and outgrew 15 GB on the top.
set_max_fanout [expr {$heavy_fanout - 1}] [current_design]
sta::redirect_string_begin
report_check_types -max_fanout -violators
set fanout_report [sta::redirect_string_end]
set heavy_nets {}
foreach line [split $fanout_report "\n"] {
  if { [regexp {^(\S+)\s+[0-9]+\s+([0-9]+)\s} $line -> driver loads] } {
    lappend heavy_nets [list $loads $driver]
  }
}
unset fanout_report
puts ""
puts "nets with $heavy_fanout loads or more, by driver pin, constant and clock nets left out"
puts "[llength $heavy_nets] nets"
foreach entry [lrange $heavy_nets 0 29] {
  puts [format "%7d  %s" {*}$entry]
}

# worst path in full
puts ""
report_checks -path_delay max -scenes $corner -fields {fanout cap slew} -digits 1

# routed checks at both corners
if { $routed } {
  puts ""
  foreach scene $::env(CORNERS) {
    puts [format "corner %s worst setup slack %.1f ps, worst hold slack %.1f ps" $scene \
      [sta::worst_slack -max -scene $scene] [sta::worst_slack -min -scene $scene]]
  }
  puts "failing setup endpoints [sta::endpoint_violation_count max]"
  puts "failing hold endpoints [sta::endpoint_violation_count min]"

  # A net with two or more pins and no wire is unrouted.
  set net_count 0
  set open_count 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK RESET} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    incr net_count
    if { [$net getWire] == "NULL" } {
      incr open_count
    }
  }
  puts "routed nets [expr {$net_count - $open_count}] of $net_count"
}

if { [sta::worst_slack -max -scene $corner] < 0 } {
  puts "setup fails at corner $corner"
  exit 1
}
puts "setup met at corner $corner"
