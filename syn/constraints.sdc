# asap7 libraries are in picoseconds and femtofarads
set clk_period 3125
set clk_port_name clk

# port budgets
# Each port meets a flop of a neighbouring unit on the same clock tree. The
# neighbour keeps 20% of the period (625 ps) for its clock-to-output or its
# setup time. The minimum input delay is the smallest clock-to-output of
# DFFHQx4_ASAP7_75t_R in the FF Liberty (46.2 ps at 5 ps slew and 1.44 fF).
# The minimum output delay is minus the largest hold time of that flop in
# the same Liberty (33.8 ps). Both figures are for the fast corner and are
# applied at both corners.
set io_max_delay [expr {$clk_period * 0.2}]
set io_min_input_delay 46
set io_min_output_delay -34

create_clock -name clk -period $clk_period [get_ports $clk_port_name]

# port reference
# The neighbour's flops hang on the same balanced tree as the flops of this
# piece and see the edge at about the same time, at every corner. The port
# delays are therefore taken from the clock pin of a flop of the piece that
# drives an output, and the timer follows that pin through the ideal clock
# before the tree is built and through the built tree after it, at WC and at
# BC alike. A fixed source latency cannot follow the tree, which is much
# faster at BC. The flop first by name is taken, so that the choice is the
# same in every run, and dead logic removal cannot take a flop that drives a
# port.
set port_flops [get_cells -quiet -filter "ref_name =~ DFF*" \
  [sta::get_fanin -to [all_outputs] -startpoints_only -only_cells]]
if { [llength $port_flops] == 0 } {
  set port_flops [get_cells -quiet -filter "ref_name =~ DFF*" \
    [sta::get_fanout -from [all_inputs -no_clocks] -endpoints_only -only_cells]]
}
if { [llength $port_flops] == 0 } {
  error "no flop next to a port to take the port delays from"
}
set port_flop_names {}
foreach flop $port_flops {
  dict set port_flop_names [get_full_name $flop] $flop
}
set port_flop [dict get $port_flop_names [lindex [lsort [dict keys $port_flop_names]] 0]]
set port_reference [get_pins -filter "is_clock" -of_objects $port_flop]

# inputs, rst_n included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $port_reference -max $io_max_delay $data_inputs
set_input_delay -clock clk -reference_pin $port_reference -min $io_min_input_delay $data_inputs

# outputs
set_output_delay -clock clk -reference_pin $port_reference -max $io_max_delay [all_outputs]
set_output_delay -clock clk -reference_pin $port_reference -min $io_min_output_delay [all_outputs]

# port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# macro derates
# The fakeram and fakeregfile macros have one typical Liberty view (0.7 V,
# 25 C), which is loaded at both corners. Their arcs are scaled by the spread
# of the clock-to-output time of DFFHQNx1_ASAP7_75t_R between the platform's
# TT library and its SS (1.41 to 1.58) and FF (0.67 to 0.73) libraries. One
# derate set serves both corners, so late delays take the slow factor and
# early delays the fast one at each, and the setup and hold times take the
# slow factor, the larger one, at each. That bounds the macro at both corners.
set macro_slow_derate 1.6
set macro_fast_derate 0.67
set macros [get_cells -hierarchical -quiet -filter "ref_name =~ fake*" *]
if { [llength $macros] > 0 } {
  set_timing_derate -late -cell_delay $macro_slow_derate $macros
  set_timing_derate -early -cell_delay $macro_fast_derate $macros
  set_timing_derate -late -cell_check $macro_slow_derate $macros
  set_timing_derate -early -cell_check $macro_slow_derate $macros
}
