`include "ctc_defs.vh"

module ctc_l1_addr_gen #(
    parameter SET_W = 4
) (
    input clk,
    input rst_n,

    // accepted quad and its descriptor
    input                                s_valid,
    output                               s_ready,
    input  [            `CTC_SLOT_W-1:0] s_slot,
    input  [             `CTC_LANES-1:0] s_lane_valid,
    input  [`CTC_LANES*`CTC_COORD_W-1:0] s_x,
    input  [`CTC_LANES*`CTC_COORD_W-1:0] s_y,
    /* verilator lint_off UNUSEDSIGNAL */
    // descriptor bits above the version field are reserved
    input  [            `CTC_DESC_W-1:0] s_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input                                s_outdated,

    // commit applied this clock
    input                   update_valid,
    input [`CTC_SLOT_W-1:0] update_slot,

    // addressed quad
    output                                   m_valid,
    input                                    m_ready,
    output                                   m_outdated,
    output [                `CTC_SLOT_W-1:0] m_slot,
    output [                 `CTC_LANES-1:0] m_lane_valid,
    output [                 `CTC_VER_W-1:0] m_version,
    output [                 `CTC_CTX_W-1:0] m_ctx,
    output                                   m_comp,
    output [               `CTC_TEXEL_W-1:0] m_clear,
    output                                   m_err_disabled,
    output                                   m_err_format,
    output [`CTC_LANES*`CTC_TILE_ADDR_W-1:0] m_tile,
    output [                 `CTC_LANES-1:0] m_line,
    output [                 `CTC_LANES-1:0] m_half,
    output [     `CTC_LANES*`CTC_ADDR_W-1:0] m_meta_addr,
    output [                 `CTC_LANES-1:0] m_meta_nibble,
    output [           `CTC_LANES*SET_W-1:0] m_set,
    output [                            5:0] m_same_line
);

  localparam LANES = `CTC_LANES;
  localparam SLOT_W = `CTC_SLOT_W;
  localparam COORD_W = `CTC_COORD_W;
  localparam TILE_W = `CTC_TILE_ADDR_W;
  localparam ADDR_W = `CTC_ADDR_W;
  localparam BASE_W = `CTC_DESC_BASE_W;
  localparam PITCH_W = `CTC_DESC_PITCH_W;
  localparam VER_W = `CTC_VER_W;
  localparam CTX_W = `CTC_CTX_W;
  localparam TEXEL_W = `CTC_TEXEL_W;
  localparam TILE_ROW_W = COORD_W - 3;
  localparam BYTE_COL_W = COORD_W + 3;
  localparam TILE_COL_W = BYTE_COL_W - 5;
  localparam PRODUCT_W = TILE_ROW_W + PITCH_W;
  localparam PAIRS = 6;
  localparam QUAD_W = LANES + VER_W + CTX_W + 1 + TEXEL_W + 2 +
      LANES * (TILE_W + 1 + 1 + ADDR_W + 1 + SET_W) + PAIRS;

  // The front stages move together. They hold only when the output buffer is full, and its
  // room flag is a register, so no stall reaches back from the tag stage in one clock.
  reg room_reg;
  wire go = room_reg;

  // descriptor stage
  reg d_valid_reg;
  reg d_outdated_reg;
  reg [SLOT_W-1:0] d_slot_reg;
  reg [LANES-1:0] d_lane_valid_reg;
  reg [LANES*COORD_W-1:0] d_x_reg;
  reg [LANES*COORD_W-1:0] d_y_reg;
  reg d_enable_reg;
  reg [BASE_W-1:0] d_base_reg;
  reg [PITCH_W-1:0] d_pitch_reg;
  reg [1:0] d_texel_reg;
  reg d_comp_reg;
  reg [BASE_W-1:0] d_meta_reg;
  reg [CTX_W-1:0] d_ctx_reg;
  reg [TEXEL_W-1:0] d_clear_reg;
  reg [VER_W-1:0] d_version_reg;

  wire d_update_hit = update_valid && (d_slot_reg == update_slot);

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg    <= 1'b0;
      d_outdated_reg <= 1'b0;
    end else if (go) begin
      d_valid_reg    <= s_valid;
      d_outdated_reg <= s_valid && s_outdated;
    end else begin
      d_outdated_reg <= d_outdated_reg || d_update_hit;
    end
  end

  always @(posedge clk) begin
    if (go && s_valid) begin
      d_slot_reg       <= s_slot;
      d_lane_valid_reg <= s_lane_valid;
      d_x_reg          <= s_x;
      d_y_reg          <= s_y;
      d_enable_reg     <= s_desc[`CTC_DESC_ENABLE];
      d_base_reg       <= s_desc[`CTC_DESC_BASE];
      d_pitch_reg      <= s_desc[`CTC_DESC_PITCH];
      d_texel_reg      <= s_desc[`CTC_DESC_TEXEL];
      d_comp_reg       <= s_desc[`CTC_DESC_COMP];
      d_meta_reg       <= s_desc[`CTC_DESC_META];
      d_ctx_reg        <= s_desc[`CTC_DESC_CTX];
      d_clear_reg      <= s_desc[`CTC_DESC_CLEAR];
      d_version_reg    <= s_desc[`CTC_DESC_VERSION];
    end
  end

  // pitch multiply and tile column
  reg [LANES*PRODUCT_W-1:0] product;
  reg [LANES*TILE_COL_W-1:0] tile_col;
  reg [LANES-1:0] lane_half;
  reg [LANES-1:0] lane_line;
  /* verilator lint_off UNUSEDSIGNAL */
  // the byte within a sector row is not needed
  reg [BYTE_COL_W-1:0] byte_col;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [TILE_ROW_W-1:0] tile_row;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      byte_col = {3'b000, d_x_reg[lane*COORD_W+:COORD_W]} << d_texel_reg;
      tile_row = d_y_reg[lane*COORD_W+3+:TILE_ROW_W];
      tile_col[lane*TILE_COL_W+:TILE_COL_W] = byte_col[BYTE_COL_W-1:5];
      lane_half[lane] = byte_col[4];
      lane_line[lane] = d_y_reg[lane*COORD_W+2];
      product[lane*PRODUCT_W+:PRODUCT_W] = {{PITCH_W{1'b0}}, tile_row} *
          {{TILE_ROW_W{1'b0}}, d_pitch_reg};
    end
  end

  reg p_valid_reg;
  reg p_outdated_reg;
  reg [SLOT_W-1:0] p_slot_reg;
  reg [LANES-1:0] p_lane_valid_reg;
  reg [LANES*PRODUCT_W-1:0] p_product_reg;
  reg [LANES*TILE_COL_W-1:0] p_tile_col_reg;
  reg [LANES-1:0] p_half_reg;
  reg [LANES-1:0] p_line_reg;
  reg [BASE_W-1:0] p_base_reg;
  reg [BASE_W-1:0] p_meta_reg;
  reg p_comp_reg;
  reg [CTX_W-1:0] p_ctx_reg;
  reg [TEXEL_W-1:0] p_clear_reg;
  reg [VER_W-1:0] p_version_reg;
  reg p_err_disabled_reg;
  reg p_err_format_reg;

  wire p_update_hit = update_valid && (p_slot_reg == update_slot);

  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid_reg    <= 1'b0;
      p_outdated_reg <= 1'b0;
    end else if (go) begin
      p_valid_reg    <= d_valid_reg;
      p_outdated_reg <= d_outdated_reg || d_update_hit;
    end else begin
      p_outdated_reg <= p_outdated_reg || p_update_hit;
    end
  end

  always @(posedge clk) begin
    if (go && d_valid_reg) begin
      p_slot_reg         <= d_slot_reg;
      p_lane_valid_reg   <= d_lane_valid_reg;
      p_product_reg      <= product;
      p_tile_col_reg     <= tile_col;
      p_half_reg         <= lane_half;
      p_line_reg         <= lane_line;
      p_base_reg         <= d_base_reg;
      p_meta_reg         <= d_meta_reg;
      p_comp_reg         <= d_comp_reg;
      p_ctx_reg          <= d_ctx_reg;
      p_clear_reg        <= d_clear_reg;
      p_version_reg      <= d_version_reg;
      p_err_disabled_reg <= !d_enable_reg;
      p_err_format_reg   <= d_enable_reg && d_comp_reg && (d_texel_reg != `CTC_TEXEL_4B);
    end
  end

  // base add
  reg [LANES*TILE_W-1:0] tile;
  reg [LANES*ADDR_W-1:0] meta_addr;
  reg [PRODUCT_W-1:0] lane_product;
  reg [TILE_COL_W-1:0] lane_tile_col;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_product = p_product_reg[lane*PRODUCT_W+:PRODUCT_W];
      lane_tile_col = p_tile_col_reg[lane*TILE_COL_W+:TILE_COL_W];
      tile[lane*TILE_W+:TILE_W] = {p_base_reg, 4'b0000} +
          {{(TILE_W - PRODUCT_W - 1) {1'b0}}, lane_product, 1'b0} +
          {{(TILE_W - TILE_COL_W) {1'b0}}, lane_tile_col};
      meta_addr[lane*ADDR_W+:ADDR_W] = {p_meta_reg, 12'h000} +
          {{(ADDR_W - PRODUCT_W) {1'b0}}, lane_product} +
          {{(ADDR_W - TILE_COL_W + 1) {1'b0}}, lane_tile_col[TILE_COL_W-1:1]};
    end
  end

  reg b_valid_reg;
  reg b_outdated_reg;
  reg [SLOT_W-1:0] b_slot_reg;
  reg [LANES-1:0] b_lane_valid_reg;
  reg [LANES*TILE_W-1:0] b_tile_reg;
  reg [LANES*ADDR_W-1:0] b_meta_addr_reg;
  reg [LANES-1:0] b_meta_nibble_reg;
  reg [LANES-1:0] b_half_reg;
  reg [LANES-1:0] b_line_reg;
  reg b_comp_reg;
  reg [CTX_W-1:0] b_ctx_reg;
  reg [TEXEL_W-1:0] b_clear_reg;
  reg [VER_W-1:0] b_version_reg;
  reg b_err_disabled_reg;
  reg b_err_format_reg;
  reg [LANES-1:0] tile_col_low;

  wire b_update_hit = update_valid && (b_slot_reg == update_slot);

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      tile_col_low[lane] = p_tile_col_reg[lane*TILE_COL_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg    <= 1'b0;
      b_outdated_reg <= 1'b0;
    end else if (go) begin
      b_valid_reg    <= p_valid_reg;
      b_outdated_reg <= p_outdated_reg || p_update_hit;
    end else begin
      b_outdated_reg <= b_outdated_reg || b_update_hit;
    end
  end

  always @(posedge clk) begin
    if (go && p_valid_reg) begin
      b_slot_reg         <= p_slot_reg;
      b_lane_valid_reg   <= p_lane_valid_reg;
      b_tile_reg         <= tile;
      b_meta_addr_reg    <= meta_addr;
      b_meta_nibble_reg  <= tile_col_low;
      b_half_reg         <= p_half_reg;
      b_line_reg         <= p_line_reg;
      b_comp_reg         <= p_comp_reg;
      b_ctx_reg          <= p_ctx_reg;
      b_clear_reg        <= p_clear_reg;
      b_version_reg      <= p_version_reg;
      b_err_disabled_reg <= p_err_disabled_reg;
      b_err_format_reg   <= p_err_format_reg;
    end
  end

  // Set index: tile address bits 4:1 folded with three higher nibbles, so that tile rows whose
  // pitch is a power of two still spread over the sets. Bit 0 of the tile address is part of
  // the bank, and the tag keeps bits 31:5, from which bits 4:1 follow through the set.
  reg [LANES*SET_W-1:0] set_index;
  reg [PAIRS-1:0] same_line;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      set_index[lane*SET_W+:SET_W] = b_tile_reg[lane*TILE_W+1+:SET_W] ^
          b_tile_reg[lane*TILE_W+5+:SET_W] ^ b_tile_reg[lane*TILE_W+9+:SET_W] ^
          b_tile_reg[lane*TILE_W+13+:SET_W];
    end
    same_line[0] = (b_tile_reg[0*TILE_W+:TILE_W] == b_tile_reg[1*TILE_W+:TILE_W]) &&
        (b_line_reg[0] == b_line_reg[1]);
    same_line[1] = (b_tile_reg[0*TILE_W+:TILE_W] == b_tile_reg[2*TILE_W+:TILE_W]) &&
        (b_line_reg[0] == b_line_reg[2]);
    same_line[2] = (b_tile_reg[0*TILE_W+:TILE_W] == b_tile_reg[3*TILE_W+:TILE_W]) &&
        (b_line_reg[0] == b_line_reg[3]);
    same_line[3] = (b_tile_reg[1*TILE_W+:TILE_W] == b_tile_reg[2*TILE_W+:TILE_W]) &&
        (b_line_reg[1] == b_line_reg[2]);
    same_line[4] = (b_tile_reg[1*TILE_W+:TILE_W] == b_tile_reg[3*TILE_W+:TILE_W]) &&
        (b_line_reg[1] == b_line_reg[3]);
    same_line[5] = (b_tile_reg[2*TILE_W+:TILE_W] == b_tile_reg[3*TILE_W+:TILE_W]) &&
        (b_line_reg[2] == b_line_reg[3]);
  end

  wire [QUAD_W-1:0] b_quad = {
    same_line,
    set_index,
    b_meta_nibble_reg,
    b_meta_addr_reg,
    b_half_reg,
    b_line_reg,
    b_tile_reg,
    b_err_format_reg,
    b_err_disabled_reg,
    b_clear_reg,
    b_comp_reg,
    b_ctx_reg,
    b_version_reg,
    b_lane_valid_reg
  };

  // output buffer, two entries, both watched for commits
  reg out_valid_reg;
  reg out_outdated_reg;
  reg [SLOT_W-1:0] out_slot_reg;
  reg [QUAD_W-1:0] out_quad_reg;
  reg spare_valid_reg;
  reg spare_outdated_reg;
  reg [SLOT_W-1:0] spare_slot_reg;
  reg [QUAD_W-1:0] spare_quad_reg;

  wire push = go && b_valid_reg;
  wire out_free = m_ready || !out_valid_reg;
  wire out_update_hit = update_valid && (out_slot_reg == update_slot);
  wire spare_update_hit = update_valid && (spare_slot_reg == update_slot);
  wire push_outdated = b_outdated_reg || b_update_hit;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg      <= 1'b0;
      out_outdated_reg   <= 1'b0;
      spare_valid_reg    <= 1'b0;
      spare_outdated_reg <= 1'b0;
      room_reg           <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= spare_valid_reg || push;
      out_outdated_reg   <= spare_valid_reg ? (spare_outdated_reg || spare_update_hit) : push_outdated;
      spare_valid_reg <= 1'b0;
      spare_outdated_reg <= 1'b0;
      room_reg <= 1'b1;
    end else begin
      out_outdated_reg <= out_outdated_reg || out_update_hit;
      if (push) begin
        spare_valid_reg    <= 1'b1;
        spare_outdated_reg <= push_outdated;
        room_reg           <= 1'b0;
      end else begin
        spare_outdated_reg <= spare_outdated_reg || spare_update_hit;
        room_reg           <= !spare_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (out_free && (spare_valid_reg || push)) begin
      out_slot_reg <= spare_valid_reg ? spare_slot_reg : b_slot_reg;
      out_quad_reg <= spare_valid_reg ? spare_quad_reg : b_quad;
    end
    if (push && !out_free) begin
      spare_slot_reg <= b_slot_reg;
      spare_quad_reg <= b_quad;
    end
  end

  assign s_ready = go;
  assign m_valid = out_valid_reg;
  assign m_outdated = out_outdated_reg;
  assign m_slot = out_slot_reg;
  assign {
    m_same_line,
    m_set,
    m_meta_nibble,
    m_meta_addr,
    m_half,
    m_line,
    m_tile,
    m_err_format,
    m_err_disabled,
    m_clear,
    m_comp,
    m_ctx,
    m_version,
    m_lane_valid
  } = out_quad_reg;

endmodule
