# asap7 libraries are in picoseconds and femtofarads
set clk_period 3125
set clk_port_name clk

# port budgets
# Each port is assumed to meet a flop on the other side. The neighbour keeps
# 20% of the period (625 ps) for its clock-to-output or setup time, and the
# minimum of 0 ps checks hold against a flop launching on the same edge.
set io_max_delay [expr {$clk_period * 0.2}]
set io_min_delay 0

create_clock -name clk -period $clk_period [get_ports $clk_port_name]

# inputs, rst_n included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_min_delay $data_inputs

# outputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

# port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
