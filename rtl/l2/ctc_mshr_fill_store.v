`include "ctc_defs.vh"

module ctc_mshr_fill_store (
    input                        clk,
    input                        write_valid,
    input  [                7:0] write_row,
    input                        write_odd,
    input  [`CTC_AXI_DATA_W-1:0] write_data,
    input                        read_valid,
    input  [                7:0] read_row,
    output [  `CTC_SECTOR_W-1:0] read_data
);

  // even and odd beats in separate banks, so a sector is one row {entry, line, half} of both
  ctc_ram_1r1w #(
      .WIDTH (`CTC_AXI_DATA_W),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_even (
      .clk  (clk),
      .we   (write_valid && !write_odd),
      .waddr(write_row),
      .wdata(write_data),
      .re   (read_valid),
      .raddr(read_row),
      .rdata(read_data[`CTC_AXI_DATA_W-1:0])
  );

  ctc_ram_1r1w #(
      .WIDTH (`CTC_AXI_DATA_W),
      .DEPTH (256),
      .ADDR_W(8)
  ) u_odd (
      .clk  (clk),
      .we   (write_valid && write_odd),
      .waddr(write_row),
      .wdata(write_data),
      .re   (read_valid),
      .raddr(read_row),
      .rdata(read_data[`CTC_SECTOR_W-1:`CTC_AXI_DATA_W])
  );

endmodule
