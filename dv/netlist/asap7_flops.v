// The library flops are UDP tables, which Verilator does not take, so the one flop
// that synthesis maps to is modelled here for the gate-level data test only.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule
