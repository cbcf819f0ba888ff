module ctc_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 128,
    parameter ADDR_W = 7,
    // largest array in bits that is kept in flops on ASAP7
    /* verilator lint_off UNUSEDPARAM */
    parameter FLOP_LIMIT = 4096
    /* verilator lint_on UNUSEDPARAM */
) (
    input               clk,
    input               we,
    input  [ADDR_W-1:0] waddr,
    input  [ WIDTH-1:0] wdata,
    input               re,
    input  [ADDR_W-1:0] raddr,
    output [ WIDTH-1:0] rdata
);

  // a read of the address written in the same clock returns the old data

  // array mapping
  localparam MAP_FLOPS = 0;
  localparam MAP_128X64 = 1;
  localparam MAP_64X64 = 2;
  localparam MAP_32X46 = 3;
  localparam MAP_NONE = 4;

`ifdef CTC_ASAP7
  localparam MAP = (WIDTH * DEPTH <= FLOP_LIMIT) ? MAP_FLOPS :
      (DEPTH % 128 == 0) ? MAP_128X64 :
      (DEPTH % 64 == 0) ? MAP_64X64 :
      (DEPTH % 32 == 0) ? MAP_32X46 : MAP_NONE;
`else
  localparam MAP = MAP_FLOPS;
`endif

  localparam MACRO_DEPTH = (MAP == MAP_32X46) ? 32 : (MAP == MAP_64X64) ? 64 : 128;
  localparam MACRO_WIDTH = (MAP == MAP_32X46) ? 46 : 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = DEPTH / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = COLS * MACRO_WIDTH;

  generate
    if ((1 << ADDR_W) < DEPTH) begin : g_addr_check
      ctc_ram_1r1w_address_too_narrow u_error ();
    end

    if (MAP == MAP_NONE) begin : g_unsupported
      ctc_ram_1r1w_unsupported_geometry u_error ();
    end else if (MAP == MAP_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (we) begin
          mem_reg[waddr] <= wdata;
        end
        if (re) begin
          rdata_reg <= mem_reg[raddr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      wire [PAD_WIDTH-1:0] wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
      wire [PAD_WIDTH-1:0] wmask = {PAD_WIDTH{1'b1}};
      wire [MACRO_ADDR_W-1:0] macro_waddr = waddr[MACRO_ADDR_W-1:0];
      wire [MACRO_ADDR_W-1:0] macro_raddr = raddr[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] write_row;
      wire [ROW_W-1:0] read_row;
      reg [ROW_W-1:0] read_row_reg;
      /* verilator lint_off UNUSEDSIGNAL */
      // padding columns above WIDTH are read but never used
      wire [PAD_WIDTH-1:0] row_rdata[0:ROWS-1];
      reg [PAD_WIDTH-1:0] rdata_pad;
      /* verilator lint_on UNUSEDSIGNAL */
      integer r;

      if (ROWS > 1) begin : g_row
        assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
        assign read_row  = raddr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign write_row = 1'b0;
        assign read_row  = 1'b0;
      end

      always @(posedge clk) begin
        if (re) begin
          read_row_reg <= read_row;
        end
      end

      always @(*) begin
        rdata_pad = row_rdata[0];
        for (r = 1; r < ROWS; r = r + 1) begin
          if (read_row_reg == r[ROW_W-1:0]) begin
            rdata_pad = row_rdata[r];
          end
        end
      end

      assign rdata = rdata_pad[WIDTH-1:0];

      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_rows
        wire row_we = we && (write_row == row_index[ROW_W-1:0]);
        wire row_re = re && (read_row == row_index[ROW_W-1:0]);

        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_cols
          localparam LSB = col_index * MACRO_WIDTH;

          if (MAP == MAP_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[LSB+:MACRO_WIDTH]),
                .wmask_in (wmask[LSB+:MACRO_WIDTH]),
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[row_index][LSB+:MACRO_WIDTH])
            );
          end else if (MAP == MAP_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[LSB+:MACRO_WIDTH]),
                .wmask_in (wmask[LSB+:MACRO_WIDTH]),
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[row_index][LSB+:MACRO_WIDTH])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[LSB+:MACRO_WIDTH]),
                .wmask_in (wmask[LSB+:MACRO_WIDTH]),
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[row_index][LSB+:MACRO_WIDTH])
            );
          end
        end
      end
    end
  endgenerate

endmodule
