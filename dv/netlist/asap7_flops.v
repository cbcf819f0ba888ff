// A library flop is a UDP, whose state cannot be set from outside, so the replay reads this
// model of the one flop that synthesis maps to and sets Q to zero at time zero.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  always @(posedge CLK) Q <= D;

endmodule
