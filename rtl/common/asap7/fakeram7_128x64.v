module fakeram7_128x64 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 6:0] addr_in,
    input  [63:0] wd_in,
    output [63:0] rd_out
);

  reg [63:0] mem_reg[0:127];
  reg [63:0] rd_out_reg;

  // rd_out holds through writes and idle clocks, which the ctc_ram_sp mapping relies on
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_reg[addr_in] <= wd_in;
      end else begin
        rd_out_reg <= mem_reg[addr_in];
      end
    end
  end

  assign rd_out = rd_out_reg;

endmodule
