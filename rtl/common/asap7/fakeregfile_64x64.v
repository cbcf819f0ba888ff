module fakeregfile_64x64 (
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out
);

  reg [63:0] mem_reg[0:63];
  reg [63:0] rdata_out_reg;

  always @(posedge wclk) begin
    if (wen_in) begin
      mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // rdata_out holds while ren_in is low, and a read of the address being written returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out_reg <= mem_reg[raddr_in];
    end
  end

  assign rdata_out = rdata_out_reg;

endmodule
