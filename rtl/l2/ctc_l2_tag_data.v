`include "ctc_defs.vh"

module ctc_l2_tag_data (
    input                      clk,
    input                      read_valid,
    input                      write_valid,
    input  [              3:0] way,
    input                      sector,
    input  [              6:0] set,
    input  [  `CTC_LINE_W-1:0] write_data,
    output [`CTC_SECTOR_W-1:0] read_data
);

  localparam BANKS = 16;
  localparam ROW_W = 8;

  // bank {way[2:0], sector}, row {way[3], set}
  wire [ROW_W-1:0] row = {way[3], set};
  wire [`CTC_SECTOR_W-1:0] bank_rdata[0:BANKS-1];
  reg [3:0] read_bank_reg;

  always @(posedge clk) begin
    if (read_valid) begin
      read_bank_reg <= {way[2:0], sector};
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [3:0] BANK_ID = bank;
      wire pair_selected = (way[2:0] == BANK_ID[3:1]);
      wire read_selected = read_valid && pair_selected && (sector == BANK_ID[0]);
      wire write_selected = write_valid && pair_selected;

      ctc_ram_sp #(
          .WIDTH (`CTC_SECTOR_W),
          .DEPTH (256),
          .ADDR_W(ROW_W)
      ) u_bank (
          .clk  (clk),
          .en   (read_selected || write_selected),
          .we   (write_valid),
          .addr (row),
          .wdata(write_data[BANK_ID[0]*`CTC_SECTOR_W+:`CTC_SECTOR_W]),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  assign read_data = bank_rdata[read_bank_reg];

endmodule
