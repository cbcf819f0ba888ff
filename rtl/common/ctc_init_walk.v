module ctc_init_walk #(
    parameter ADDR_W = 7,
    parameter [ADDR_W-1:0] LAST = {ADDR_W{1'b1}}
) (
    input               clk,
    input               rst_n,
    output              busy,
    output              done,
    output [ADDR_W-1:0] addr
);

  reg              done_reg;
  reg [ADDR_W-1:0] addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
      addr_reg <= {ADDR_W{1'b0}};
    end else if (!done_reg) begin
      addr_reg <= addr_reg + 1'b1;
      if (addr_reg == LAST) begin
        done_reg <= 1'b1;
      end
    end
  end

  assign busy = !done_reg;
  assign done = done_reg;
  assign addr = addr_reg;

endmodule
