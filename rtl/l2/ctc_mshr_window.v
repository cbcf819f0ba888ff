`include "ctc_defs.vh"

module ctc_mshr_window #(
    parameter ENTRIES = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W = `CTC_MSHR_IDX_W,
    parameter CODE_W  = 4,
    parameter TAG_W   = 2
) (
    input                        clk,
    input                        rst_n,
    // beats
    input                        write_valid,
    input  [        ENTRY_W-1:0] write_entry,
    input  [                2:0] write_beat,
    input  [`CTC_AXI_DATA_W-1:0] write_data,
    // sector requests from the service
    input                        s_req_valid,
    input  [        ENTRY_W-1:0] s_req_entry,
    input  [                1:0] s_req_sector,
    input  [          TAG_W-1:0] s_req_tag,
    // entry fields of the registered request
    output [        ENTRY_W-1:0] look_entry,
    input                        look_failed,
    input                        look_constant,
    input  [         CODE_W-1:0] look_code,
    input  [   `CTC_TEXEL_W-1:0] look_clear,
    input                        look_raw,
    // last beat of line 0 of every coded entry
    output [      3*ENTRIES-1:0] line0_last,
    // decoded sectors
    output                       m_valid,
    output [  `CTC_SECTOR_W-1:0] m_data,
    output                       m_error,
    output [            TAG_W:0] m_tag,
    output                       s_ready
);

  localparam HEADER_W = `CTC_DECOMP_HEADER_W;
  localparam [CODE_W-1:0] CODE_RAW = `CTC_META_RAW;
  localparam HEADER_FLOP_LIMIT = 2048;

  // request register
  reg b_valid_reg;
  reg [ENTRY_W-1:0] b_entry_reg;
  reg [1:0] b_sector_reg;
  reg [TAG_W-1:0] b_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= s_req_valid;
    end
    b_entry_reg  <= s_req_entry;
    b_sector_reg <= s_req_sector;
    b_tag_reg    <= s_req_tag;
  end

  assign look_entry = b_entry_reg;

  reg [`CTC_DECOMP_KIND_W-1:0] look_kind;

  always @(*) begin
    if (look_failed) begin
      look_kind = `CTC_DECOMP_FAILED;
    end else if (look_raw) begin
      look_kind = `CTC_DECOMP_RAW;
    end else if (look_constant) begin
      look_kind = `CTC_DECOMP_CONSTANT;
    end else begin
      look_kind = `CTC_DECOMP_CODED;
    end
  end

  // fill storage and headers
  wire write_header = write_valid && (write_beat == 3'd0);

  // sector positions from the header widths
  wire [11:0] first_beats;
  wire [2:0] header_line0_last;
  reg [11:0] first_beats_reg[0:ENTRIES-1];
  reg [2:0] line0_last_reg[0:ENTRIES-1];

  genvar sector;
  generate
    for (sector = 0; sector < 4; sector = sector + 1) begin : g_locate
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2:0] last_beat;
      wire locate_error;
      /* verilator lint_on UNUSEDSIGNAL */

      ctc_decomp_locate u_locate (
          .kind      (`CTC_DECOMP_CODED),
          .sector    (sector[1:0]),
          .code      (CODE_RAW - 1'b1),
          .widths    (write_data[47:32]),
          .first_beat(first_beats[3*sector+:3]),
          .last_beat (last_beat),
          .error     (locate_error)
      );

      if (sector == 1) begin : g_line0
        assign header_line0_last = last_beat;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (write_header) begin
      first_beats_reg[write_entry] <= first_beats;
      line0_last_reg[write_entry]  <= header_line0_last;
    end
  end

  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_line0_last
      assign line0_last[3*g+:3] = line0_last_reg[g];
    end
  endgenerate

  wire [2:0] look_first = look_raw ? {b_sector_reg, 1'b0} :
      first_beats_reg[b_entry_reg][3*b_sector_reg+:3];
  wire [`CTC_DECOMP_WINDOW_W-1:0] window;
  wire [HEADER_W-1:0] header;

  ctc_mshr_fill_store #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W)
  ) u_store (
      .clk        (clk),
      .write_valid(write_valid),
      .write_entry(write_entry),
      .write_beat (write_beat),
      .write_data (write_data),
      .read_valid (b_valid_reg),
      .read_entry (b_entry_reg),
      .read_first (look_first),
      .read_window(window)
  );

  // the 64 x 48 store is held in a register file macro rather than in flops, which the wrapper would
  // otherwise choose at this size
  ctc_ram_1r1w #(
      .WIDTH     (HEADER_W),
      .DEPTH     (ENTRIES),
      .ADDR_W    (ENTRY_W),
      .FLOP_LIMIT(HEADER_FLOP_LIMIT)
  ) u_headers (
      .clk  (clk),
      .we   (write_header),
      .waddr(write_entry),
      .wdata(write_data[HEADER_W-1:0]),
      .re   (b_valid_reg),
      .raddr(b_entry_reg),
      .rdata(header)
  );

  // decoder input
  reg c_valid_reg;
  reg [`CTC_DECOMP_KIND_W-1:0] c_kind_reg;
  reg [CODE_W-1:0] c_code_reg;
  reg [`CTC_TEXEL_W-1:0] c_clear_reg;
  reg [1:0] c_sector_reg;
  reg [TAG_W:0] c_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
    c_kind_reg   <= look_kind;
    c_code_reg   <= look_code;
    c_clear_reg  <= look_clear;
    c_sector_reg <= b_sector_reg;
    c_tag_reg    <= {look_kind == `CTC_DECOMP_CODED, b_tag_reg};
  end

  // the tag carries whether the sector was coded, so that only coded errors count as decode errors
  ctc_decomp #(
      .TAG_W(TAG_W + 1)
  ) u_decomp (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_valid (c_valid_reg),
      .s_ready (s_ready),
      .s_kind  (c_kind_reg),
      .s_sector(c_sector_reg),
      .s_code  (c_code_reg),
      .s_header(header),
      .s_clear (c_clear_reg),
      .s_window(window),
      .s_tag   (c_tag_reg),
      .m_valid (m_valid),
      .m_ready (1'b1),
      .m_data  (m_data),
      .m_error (m_error),
      .m_tag   (m_tag)
  );

endmodule
