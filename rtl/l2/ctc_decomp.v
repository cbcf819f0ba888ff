`include "ctc_defs.vh"

module ctc_decomp #(
    parameter TAG_W = 16
) (
    input                             clk,
    input                             rst_n,
    input                             s_valid,
    output                            s_ready,
    input  [  `CTC_DECOMP_KIND_W-1:0] s_kind,
    input  [                     1:0] s_sector,
    input  [                     3:0] s_code,
    input  [`CTC_DECOMP_HEADER_W-1:0] s_header,
    input  [        `CTC_TEXEL_W-1:0] s_clear,
    input  [`CTC_DECOMP_WINDOW_W-1:0] s_window,
    input  [               TAG_W-1:0] s_tag,
    output                            m_valid,
    input                             m_ready,
    output [       `CTC_SECTOR_W-1:0] m_data,
    output                            m_error,
    output [               TAG_W-1:0] m_tag
);

  localparam SECTOR_W = `CTC_SECTOR_W;
  localparam WINDOW_W = `CTC_DECOMP_WINDOW_W;
  localparam GROUP_W = `CTC_TEXEL_W;
  localparam TEXELS = SECTOR_W / GROUP_W;
  localparam CHANNELS = 4;
  localparam CHANNEL_W = 8;
  localparam WIDTH_FIELD_W = 4;
  localparam WIDTHS_LSB = CHANNELS * CHANNEL_W;
  localparam UNIT_W = 16;
  localparam ALIGN_W = 4;
  localparam GAP_W = 5;
  localparam OFFSET_W = 5;
  localparam OFFSETS_W = (CHANNELS - 1) * OFFSET_W;
  localparam OUT_W = SECTOR_W + 1 + TAG_W;

  genvar texel;
  genvar channel;
  genvar level;

  // tile controls
  wire [WIDTH_FIELD_W-1:0] width[0:CHANNELS-1];
  wire locate_error;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] first_beat;
  wire [2:0] last_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  ctc_decomp_locate u_locate (
      .kind      (s_kind),
      .sector    (s_sector),
      .code      (s_code),
      .widths    (s_header[WIDTHS_LSB+:CHANNELS*WIDTH_FIELD_W]),
      .first_beat(first_beat),
      .last_beat (last_beat),
      .error     (locate_error)
  );

  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : width_gen
      assign width[channel] = s_header[WIDTHS_LSB+WIDTH_FIELD_W*channel+:WIDTH_FIELD_W];
    end
  endgenerate

  wire coded = (s_kind == `CTC_DECOMP_CODED) && !locate_error;
  wire raw = (s_kind == `CTC_DECOMP_RAW);
  wire constant = (s_kind == `CTC_DECOMP_CONSTANT);
  wire failed = (s_kind == `CTC_DECOMP_FAILED) || ((s_kind == `CTC_DECOMP_CODED) && locate_error);

  wire [OFFSET_W-1:0] offset_1 = {1'b0, width[0]};
  wire [OFFSET_W-1:0] offset_2 = offset_1 + {1'b0, width[1]};
  wire [OFFSET_W-1:0] offset_3 = offset_2 + {1'b0, width[2]};
  wire [GAP_W-1:0] group_bits = offset_3 + {1'b0, width[3]};

  // Only the sector start modulo one beat matters here. It is 16 * (3 + s*W)
  // bits, so the low four bits of s*W are enough.
  wire [ALIGN_W-1:0] group_low = group_bits[ALIGN_W-1:0];
  wire [ALIGN_W-1:0] sector_units = (s_sector[0] ? group_low : {ALIGN_W{1'b0}}) +
      (s_sector[1] ? {group_low[ALIGN_W-2:0], 1'b0} : {ALIGN_W{1'b0}});

  reg [ALIGN_W-1:0] align_next;
  reg [GAP_W-1:0] gap_next;
  reg [OFFSETS_W-1:0] offsets_next;
  reg [CHANNELS*CHANNEL_W-1:0] mask_next;
  reg [CHANNELS*CHANNEL_W-1:0] base_next;
  integer index;

  // A raw sector goes through the same path with no shift, full masks and zero
  // bases, and a constant or failed one with empty masks, so the output needs
  // no select by kind.
  always @(*) begin
    align_next   = {ALIGN_W{1'b0}};
    gap_next     = {GAP_W{1'b0}};
    offsets_next = {OFFSETS_W{1'b0}};
    mask_next    = {CHANNELS * CHANNEL_W{1'b0}};
    base_next    = {CHANNELS * CHANNEL_W{1'b0}};
    if (coded) begin
      align_next   = sector_units + 4'd3;
      gap_next     = 5'd0 - group_bits;
      offsets_next = {offset_3, offset_2, offset_1};
      for (index = 0; index < CHANNELS; index = index + 1) begin
        mask_next[CHANNEL_W*index+:CHANNEL_W] = ~(8'hff << width[index]);
      end
      base_next = s_header[WIDTHS_LSB-1:0];
    end else if (raw) begin
      offsets_next = {5'd24, 5'd16, 5'd8};
      mask_next    = {CHANNELS * CHANNEL_W{1'b1}};
    end else if (constant) begin
      base_next = s_clear;
    end
  end

  // pipeline control
  wire advance;
  wire accept = s_valid && advance;

  reg  stage1_valid_reg;
  reg  stage2_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
    end else if (advance) begin
      stage1_valid_reg <= s_valid;
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  // stage 1 registers
  reg [WINDOW_W-1:0] stage1_window_reg;
  reg [ALIGN_W-1:0] stage1_align_reg;
  reg [GAP_W-1:0] stage1_gap_reg;
  reg [OFFSETS_W-1:0] stage1_offsets_reg;
  reg [CHANNELS*CHANNEL_W-1:0] stage1_mask_reg;
  reg [CHANNELS*CHANNEL_W-1:0] stage1_base_reg;
  reg stage1_error_reg;
  reg [TAG_W-1:0] stage1_tag_reg;

  always @(posedge clk) begin
    if (accept) begin
      stage1_window_reg  <= s_window;
      stage1_align_reg   <= align_next;
      stage1_gap_reg     <= gap_next;
      stage1_offsets_reg <= offsets_next;
      stage1_mask_reg    <= mask_next;
      stage1_base_reg    <= base_next;
      stage1_error_reg   <= failed;
      stage1_tag_reg     <= s_tag;
    end
  end

  // The top 16 bits of the window are never read, because a sector starts at
  // most 240 bits into its first beat.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WINDOW_W-1:0] align_level[0:ALIGN_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SECTOR_W-1:0] aligned = align_level[ALIGN_W][SECTOR_W-1:0];

  assign align_level[0] = stage1_window_reg;

  generate
    for (level = 0; level < ALIGN_W; level = level + 1) begin : align_gen
      assign align_level[level+1] = stage1_align_reg[level] ?
          align_level[level] >> (UNIT_W << level) : align_level[level];
    end
  endgenerate

  // texel t moves up by t * (32 - W) into its own 32-bit slot
  wire [SECTOR_W-1:0] expanded;

  generate
    for (texel = 0; texel < TEXELS; texel = texel + 1) begin : expand_gen
      localparam REGION_W = GROUP_W * (texel + 1);

      /* verilator lint_off UNUSEDSIGNAL */
      wire [REGION_W-1:0] spread_level[0:GAP_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign spread_level[0] = aligned[REGION_W-1:0];

      for (level = 0; level < GAP_W; level = level + 1) begin : spread_gen
        assign spread_level[level+1] = stage1_gap_reg[level] ?
            spread_level[level] << (texel << level) : spread_level[level];
      end

      assign expanded[GROUP_W*texel+:GROUP_W] = spread_level[GAP_W][GROUP_W*texel+:GROUP_W];
    end
  endgenerate

  // stage 2 registers
  reg [SECTOR_W-1:0] stage2_groups_reg;
  reg [OFFSETS_W-1:0] stage2_offsets_reg;
  reg [CHANNELS*CHANNEL_W-1:0] stage2_mask_reg;
  reg [CHANNELS*CHANNEL_W-1:0] stage2_base_reg;
  reg stage2_error_reg;
  reg [TAG_W-1:0] stage2_tag_reg;

  always @(posedge clk) begin
    if (advance && stage1_valid_reg) begin
      stage2_groups_reg  <= expanded;
      stage2_offsets_reg <= stage1_offsets_reg;
      stage2_mask_reg    <= stage1_mask_reg;
      stage2_base_reg    <= stage1_base_reg;
      stage2_error_reg   <= stage1_error_reg;
      stage2_tag_reg     <= stage1_tag_reg;
    end
  end

  // channel fields and bases
  wire [SECTOR_W-1:0] decoded;

  generate
    for (texel = 0; texel < TEXELS; texel = texel + 1) begin : texel_gen
      wire [GROUP_W-1:0] group = stage2_groups_reg[GROUP_W*texel+:GROUP_W];

      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : channel_gen
        /* verilator lint_off UNUSEDSIGNAL */
        wire [  GROUP_W-1:0] field;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [CHANNEL_W-1:0] residual;

        if (channel == 0) begin : first_gen
          assign field = group;
        end else begin : shift_gen
          assign field = group >> stage2_offsets_reg[OFFSET_W*(channel-1)+:OFFSET_W];
        end

        assign residual = field[CHANNEL_W-1:0] & stage2_mask_reg[CHANNEL_W*channel+:CHANNEL_W];
        assign decoded[GROUP_W*texel+CHANNEL_W*channel+:CHANNEL_W] =
            stage2_base_reg[CHANNEL_W*channel+:CHANNEL_W] + residual;
      end
    end
  endgenerate

  // output register and skid
  wire [OUT_W-1:0] out_data;

  ctc_skid #(
      .WIDTH(OUT_W)
  ) u_output (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage2_valid_reg),
      .s_ready(advance),
      .s_data ({stage2_tag_reg, stage2_error_reg, decoded}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (out_data)
  );

  assign s_ready = advance;
  assign m_data  = out_data[SECTOR_W-1:0];
  assign m_error = out_data[SECTOR_W];
  assign m_tag   = out_data[SECTOR_W+1+:TAG_W];

endmodule
