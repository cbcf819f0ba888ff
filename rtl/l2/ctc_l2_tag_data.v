`include "ctc_defs.vh"

module ctc_l2_tag_data (
    input                      clk,
    input                      rst_n,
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

  // The access is registered before it reaches the banks, so the way decided at Decide drives
  // only these flops and the 32 macros see a decode of flops. Data follows two clocks later.
  reg access_read_reg;
  reg access_write_reg;
  reg [3:0] access_way_reg;
  reg access_sector_reg;
  reg [6:0] access_set_reg;
  reg [`CTC_LINE_W-1:0] access_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      access_read_reg  <= 1'b0;
      access_write_reg <= 1'b0;
    end else begin
      access_read_reg  <= read_valid;
      access_write_reg <= write_valid;
    end
  end

  always @(posedge clk) begin
    if (read_valid || write_valid) begin
      access_way_reg    <= way;
      access_sector_reg <= sector;
      access_set_reg    <= set;
    end
    if (write_valid) begin
      access_data_reg <= write_data;
    end
  end

  // bank {way[2:0], sector}, row {way[3], set}
  wire [ROW_W-1:0] row = {access_way_reg[3], access_set_reg};
  wire [`CTC_SECTOR_W-1:0] bank_rdata[0:BANKS-1];
  reg [3:0] read_bank_reg;

  always @(posedge clk) begin
    if (access_read_reg) begin
      read_bank_reg <= {access_way_reg[2:0], access_sector_reg};
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [3:0] BANK_ID = bank;
      wire pair_selected = (access_way_reg[2:0] == BANK_ID[3:1]);
      wire read_selected = access_read_reg && pair_selected && (access_sector_reg == BANK_ID[0]);
      wire write_selected = access_write_reg && pair_selected;

      ctc_ram_sp #(
          .WIDTH (`CTC_SECTOR_W),
          .DEPTH (256),
          .ADDR_W(ROW_W)
      ) u_bank (
          .clk  (clk),
          .en   (read_selected || write_selected),
          .we   (access_write_reg),
          .addr (row),
          .wdata(access_data_reg[BANK_ID[0]*`CTC_SECTOR_W+:`CTC_SECTOR_W]),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  assign read_data = bank_rdata[read_bank_reg];

endmodule
