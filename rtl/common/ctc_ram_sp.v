module ctc_ram_sp #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input               clk,
    input               en,
    input               we,
    input  [ADDR_W-1:0] addr,
    input  [ WIDTH-1:0] wdata,
    output [ WIDTH-1:0] rdata
);

  // array mapping
  localparam MAP_FLOPS = 0;
  localparam MAP_64X256 = 1;
  localparam MAP_256X256 = 2;
  localparam MAP_256X128 = 3;
  localparam MAP_128X64 = 4;
  localparam MAP_NONE = 5;

`ifdef CTC_ASAP7
  localparam MAP = (WIDTH * DEPTH <= 4096) ? MAP_FLOPS :
      ((DEPTH % 256 == 0) && (WIDTH > 128)) ? MAP_256X256 :
      ((DEPTH % 256 == 0) && (WIDTH > 64)) ? MAP_256X128 :
      ((DEPTH % 128 == 0) && (WIDTH <= 64)) ? MAP_128X64 :
      (DEPTH % 64 == 0) ? MAP_64X256 : MAP_NONE;
`else
  localparam MAP = MAP_FLOPS;
`endif

  localparam MACRO_DEPTH = (MAP == MAP_64X256) ? 64 : (MAP == MAP_128X64) ? 128 : 256;
  localparam MACRO_WIDTH = (MAP == MAP_256X128) ? 128 : (MAP == MAP_128X64) ? 64 : 256;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = DEPTH / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = COLS * MACRO_WIDTH;

  generate
    if ((1 << ADDR_W) < DEPTH) begin : g_addr_check
      ctc_ram_sp_address_too_narrow u_error ();
    end

    if (MAP == MAP_NONE) begin : g_unsupported
      ctc_ram_sp_unsupported_geometry u_error ();
    end else if (MAP == MAP_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      wire [PAD_WIDTH-1:0] wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
      wire [MACRO_ADDR_W-1:0] macro_addr = addr[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] row;
      reg [ROW_W-1:0] row_reg;
      /* verilator lint_off UNUSEDSIGNAL */
      // padding columns above WIDTH are read but never used
      wire [PAD_WIDTH-1:0] row_rdata[0:ROWS-1];
      reg [PAD_WIDTH-1:0] rdata_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      integer r;

      if (ROWS > 1) begin : g_row
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign row = 1'b0;
      end

      // rdata follows the row of the last read
      always @(posedge clk) begin
        if (en && !we) begin
          row_reg <= row;
        end
      end

      always @(*) begin
        rdata_pad = row_rdata[0];
        for (r = 1; r < ROWS; r = r + 1) begin
          if (row_reg == r[ROW_W-1:0]) begin
            rdata_pad = row_rdata[r];
          end
        end
      end

      assign rdata = rdata_pad[WIDTH-1:0];

      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_rows
        wire ce = en && (row == row_index[ROW_W-1:0]);

        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_cols
          localparam LSB = col_index * MACRO_WIDTH;

          if (MAP == MAP_64X256) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[LSB+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][LSB+:MACRO_WIDTH])
            );
          end else if (MAP == MAP_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[LSB+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][LSB+:MACRO_WIDTH])
            );
          end else if (MAP == MAP_256X128) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[LSB+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][LSB+:MACRO_WIDTH])
            );
          end else begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[LSB+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][LSB+:MACRO_WIDTH])
            );
          end
        end
      end
    end
  endgenerate

endmodule
