`include "ctc_defs.vh"

module ctc_mshr_fill_store #(
    parameter ENTRIES = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W = `CTC_MSHR_IDX_W
) (
    input                                 clk,
    input                                 write_valid,
    input      [             ENTRY_W-1:0] write_entry,
    input      [                     2:0] write_beat,
    input      [     `CTC_AXI_DATA_W-1:0] write_data,
    input                                 read_valid,
    input      [             ENTRY_W-1:0] read_entry,
    input      [                     2:0] read_first,
    output reg [`CTC_DECOMP_WINDOW_W-1:0] read_window
);

  localparam BANKS = 4;
  localparam DW = `CTC_AXI_DATA_W;
  localparam ROW_W = ENTRY_W + 1;

  // beat k of an entry sits in bank k mod 4, row {entry, k[2]}, so any three
  // consecutive beats are in three different banks
  wire [DW-1:0] bank_rdata[0:BANKS-1];
  reg [1:0] first_reg;
  reg [1:0] bank_index;
  integer i;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      // the borrow says the beat lies in the next group of four
      wire [2:0] offset = {1'b0, b[1:0]} - {1'b0, read_first[1:0]};
      wire row_high = read_first[2] ^ offset[2];

      ctc_ram_1r1w #(
          .WIDTH (DW),
          .DEPTH (2 * ENTRIES),
          .ADDR_W(ROW_W)
      ) u_bank (
          .clk  (clk),
          .we   (write_valid && (write_beat[1:0] == b[1:0])),
          .waddr({write_entry, write_beat[2]}),
          .wdata(write_data),
          .re   (read_valid && (offset[1:0] != 2'd3)),
          .raddr({read_entry, row_high}),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (read_valid) begin
      first_reg <= read_first[1:0];
    end
  end

  // rotate the banks into window order
  always @(*) begin
    for (i = 0; i < 3; i = i + 1) begin
      bank_index = first_reg + i[1:0];
      read_window[i*DW+:DW] = bank_rdata[bank_index];
    end
  end

endmodule
