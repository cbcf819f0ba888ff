# asap7 libraries are in picoseconds and femtofarads
set clk_period 3125
set clk_port_name clk

# clock insertion delay of the piece, 0 when no tree is known
# The flow evaluates this file once, at synthesis, and keeps the result for
# every later step, so a new value takes a fresh run from synthesis.
if { [info exists ::env(CTC_CLOCK_LATENCY)] && $::env(CTC_CLOCK_LATENCY) ne "" } {
  set clk_latency $::env(CTC_CLOCK_LATENCY)
} else {
  set clk_latency 0
}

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

# The neighbour's flops hang on the same balanced tree, so they see the edge
# at about this piece's own insertion delay. The port delays refer to a
# virtual clock that carries that delay as source latency, which holds after
# the real clock is propagated.
create_clock -name clk_io -period $clk_period
set_clock_latency -source $clk_latency [get_clocks clk_io]

# Before clock tree synthesis the real clock gets the same delay as ideal
# network latency, so port paths are timed as after the tree is built and
# pre-tree results do not depend on the value. A propagated clock ignores it.
set_clock_latency $clk_latency [get_clocks clk]

# inputs, rst_n included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max $io_max_delay $data_inputs
set_input_delay -clock clk_io -min $io_min_input_delay $data_inputs

# outputs
set_output_delay -clock clk_io -max $io_max_delay [all_outputs]
set_output_delay -clock clk_io -min $io_min_output_delay [all_outputs]

# port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
