`timescale 1ns / 1ps

// Model of the one flop that synthesis maps to. Its state starts at zero for the replay and
// unknown for the X run (CTC_NETLIST_X). It is a UDP because Icarus compares every
// behavioural clock event with every other on the same net, and with an always block per
// flop the compile of the reduced top did not end in half an hour.
primitive ctc_dff_zero (q, d, clk);
  output q;
  input d, clk;
  reg q;

`ifndef CTC_NETLIST_X
  initial q = 1'b0;
`endif

  table
    // d  clk  : q : q+
    0 (01) : ? : 0;
    1 (01) : ? : 1;
    0 (0x) : 0 : -;
    1 (0x) : 1 : -;
    ? (?0) : ? : -;
    ? (1x) : ? : -;
    * ? : ? : -;
  endtable
endprimitive

module DFFHQx4_ASAP7_75t_R (
    output Q,
    input  D,
    input  CLK
);

  // The output changes 10 ps after the edge. The macro models sample their pins in an always
  // block at the same edge, and a zero-delay flop that drives a macro pin directly can change
  // it first, which lost every write of the L2 data macros.
  ctc_dff_zero #0.010 u_flop (Q, D, CLK);

endmodule
