`include "ctc_defs.vh"

module ctc_l1_tag_split #(
    parameter SET_W = 4
) (
    input clk,
    input rst_n,

    // addressed quad
    input                                    s_valid,
    output                                   s_ready,
    input                                    s_outdated,
    input  [                `CTC_SLOT_W-1:0] s_slot,
    input  [                 `CTC_LANES-1:0] s_lane_valid,
    input  [                 `CTC_VER_W-1:0] s_version,
    input  [                 `CTC_CTX_W-1:0] s_ctx,
    input                                    s_comp,
    input  [               `CTC_TEXEL_W-1:0] s_clear,
    input                                    s_err_disabled,
    input                                    s_err_format,
    input  [`CTC_LANES*`CTC_TILE_ADDR_W-1:0] s_tile,
    input  [                 `CTC_LANES-1:0] s_line,
    input  [                 `CTC_LANES-1:0] s_half,
    input  [     `CTC_LANES*`CTC_ADDR_W-1:0] s_meta_addr,
    input  [                 `CTC_LANES-1:0] s_meta_nibble,
    input  [           `CTC_LANES*SET_W-1:0] s_set,
    input  [                            5:0] s_same_line,

    // commit applied this clock
    input                   update_valid,
    input [`CTC_SLOT_W-1:0] update_slot,

    // one pass, at most one line per bank
    output                                      p_valid,
    input                                       p_ready,
    output                                      p_last,
    output                                      p_outdated,
    output [                    `CTC_LANES-1:0] p_pass_lanes,
    output [                 `CTC_L1_BANKS-1:0] p_look_valid,
    output [           `CTC_L1_BANKS*SET_W-1:0] p_look_set,
    output [               `CTC_L1_BANKS*2-1:0] p_look_need_half,
    output [      `CTC_L1_BANKS*`CTC_LANES-1:0] p_look_lanes,
    output [`CTC_L1_BANKS*`CTC_TILE_ADDR_W-1:0] p_look_tile,
    output [                 `CTC_L1_BANKS-1:0] p_look_line,
    output [     `CTC_L1_BANKS*`CTC_ADDR_W-1:0] p_look_meta_addr,
    output [                 `CTC_L1_BANKS-1:0] p_look_meta_nibble,

    // quad fields
    output [     `CTC_SLOT_W-1:0] p_slot,
    output [      `CTC_VER_W-1:0] p_version,
    output [      `CTC_CTX_W-1:0] p_ctx,
    output                        p_comp,
    output [    `CTC_TEXEL_W-1:0] p_clear,
    output [      `CTC_LANES-1:0] p_lane_valid,
    output [      `CTC_LANES-1:0] p_lane_error,
    output [    `CTC_LANES*2-1:0] p_lane_bank,
    output [`CTC_LANES*SET_W-1:0] p_lane_set,
    output [      `CTC_LANES-1:0] p_lane_half,
    output                        p_err_disabled,
    output                        p_err_format
);

  localparam LANES = `CTC_LANES;
  localparam BANKS = `CTC_L1_BANKS;
  localparam SLOT_W = `CTC_SLOT_W;
  localparam TILE_W = `CTC_TILE_ADDR_W;
  localparam ADDR_W = `CTC_ADDR_W;
  localparam VER_W = `CTC_VER_W;
  localparam CTX_W = `CTC_CTX_W;
  localparam TEXEL_W = `CTC_TEXEL_W;

  reg r_valid_reg;
  reg r_outdated_reg;
  reg [LANES-1:0] r_remaining_reg;
  reg [SLOT_W-1:0] r_slot_reg;
  reg [LANES-1:0] r_lane_valid_reg;
  reg [VER_W-1:0] r_version_reg;
  reg [CTX_W-1:0] r_ctx_reg;
  reg r_comp_reg;
  reg [TEXEL_W-1:0] r_clear_reg;
  reg r_err_disabled_reg;
  reg r_err_format_reg;
  reg [LANES*TILE_W-1:0] r_tile_reg;
  reg [LANES-1:0] r_line_reg;
  reg [LANES-1:0] r_half_reg;
  reg [LANES*ADDR_W-1:0] r_meta_addr_reg;
  reg [LANES-1:0] r_meta_nibble_reg;
  reg [LANES*SET_W-1:0] r_set_reg;
  reg [5:0] r_same_line_reg;

  wire s_error = s_err_disabled || s_err_format;
  wire r_update_hit = update_valid && (r_slot_reg == update_slot);
  wire s_update_hit = update_valid && (s_slot == update_slot);

  // lanes of each bank, and lanes that share a line
  reg [LANES*2-1:0] lane_bank;
  reg [LANES*LANES-1:0] line_peers;
  integer lane;
  integer peer;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_bank[lane*2+:2] = {r_tile_reg[lane*TILE_W], r_line_reg[lane]};
    end
    line_peers = {LANES * LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      line_peers[lane*LANES+lane] = 1'b1;
    end
    line_peers[0*LANES+1] = r_same_line_reg[0];
    line_peers[1*LANES+0] = r_same_line_reg[0];
    line_peers[0*LANES+2] = r_same_line_reg[1];
    line_peers[2*LANES+0] = r_same_line_reg[1];
    line_peers[0*LANES+3] = r_same_line_reg[2];
    line_peers[3*LANES+0] = r_same_line_reg[2];
    line_peers[1*LANES+2] = r_same_line_reg[3];
    line_peers[2*LANES+1] = r_same_line_reg[3];
    line_peers[1*LANES+3] = r_same_line_reg[4];
    line_peers[3*LANES+1] = r_same_line_reg[4];
    line_peers[2*LANES+3] = r_same_line_reg[5];
    line_peers[3*LANES+2] = r_same_line_reg[5];
  end

  // Each bank takes the line of its lowest remaining lane, with every remaining lane on that line.
  reg [BANKS-1:0] look_valid;
  reg [BANKS*LANES-1:0] look_lanes;
  reg [BANKS*SET_W-1:0] look_set;
  reg [BANKS*2-1:0] look_need_half;
  reg [BANKS*TILE_W-1:0] look_tile;
  reg [BANKS-1:0] look_line;
  reg [BANKS*ADDR_W-1:0] look_meta_addr;
  reg [BANKS-1:0] look_meta_nibble;
  reg [LANES-1:0] pass_lanes;
  reg [LANES-1:0] candidates;
  reg [LANES-1:0] members;
  reg [1:0] leader;
  reg leader_found;
  integer bank;

  always @(*) begin
    pass_lanes = {LANES{1'b0}};
    look_valid = {BANKS{1'b0}};
    look_lanes = {BANKS * LANES{1'b0}};
    look_set = {BANKS * SET_W{1'b0}};
    look_need_half = {BANKS * 2{1'b0}};
    look_tile = {BANKS * TILE_W{1'b0}};
    look_line = {BANKS{1'b0}};
    look_meta_addr = {BANKS * ADDR_W{1'b0}};
    look_meta_nibble = {BANKS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        candidates[lane] = r_remaining_reg[lane] && (lane_bank[lane*2+:2] == bank[1:0]);
      end
      leader = 2'd0;
      leader_found = 1'b0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (candidates[lane] && !leader_found) begin
          leader = lane[1:0];
          leader_found = 1'b1;
        end
      end
      members = candidates & line_peers[leader*LANES+:LANES];
      look_valid[bank] = leader_found;
      look_lanes[bank*LANES+:LANES] = members;
      pass_lanes = pass_lanes | members;
      for (peer = 0; peer < LANES; peer = peer + 1) begin
        if (members[peer]) begin
          look_need_half[bank*2+r_half_reg[peer]] = 1'b1;
        end
      end
      look_set[bank*SET_W+:SET_W] = r_set_reg[leader*SET_W+:SET_W];
      look_tile[bank*TILE_W+:TILE_W] = r_tile_reg[leader*TILE_W+:TILE_W];
      look_line[bank] = r_line_reg[leader];
      look_meta_addr[bank*ADDR_W+:ADDR_W] = r_meta_addr_reg[leader*ADDR_W+:ADDR_W];
      look_meta_nibble[bank] = r_meta_nibble_reg[leader];
    end
  end

  wire [LANES-1:0] remaining_next = r_remaining_reg & ~pass_lanes;
  wire last = (remaining_next == {LANES{1'b0}});
  wire load = s_valid && s_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg     <= 1'b0;
      r_outdated_reg  <= 1'b0;
      r_remaining_reg <= {LANES{1'b0}};
    end else if (load) begin
      r_valid_reg     <= 1'b1;
      r_outdated_reg  <= s_outdated || s_update_hit;
      r_remaining_reg <= s_error ? {LANES{1'b0}} : s_lane_valid;
    end else begin
      if (r_valid_reg && p_ready) begin
        r_valid_reg     <= !last;
        r_remaining_reg <= remaining_next;
      end
      r_outdated_reg <= r_outdated_reg || r_update_hit;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      r_slot_reg         <= s_slot;
      r_lane_valid_reg   <= s_lane_valid;
      r_version_reg      <= s_version;
      r_ctx_reg          <= s_ctx;
      r_comp_reg         <= s_comp;
      r_clear_reg        <= s_clear;
      r_err_disabled_reg <= s_err_disabled;
      r_err_format_reg   <= s_err_format;
      r_tile_reg         <= s_tile;
      r_line_reg         <= s_line;
      r_half_reg         <= s_half;
      r_meta_addr_reg    <= s_meta_addr;
      r_meta_nibble_reg  <= s_meta_nibble;
      r_set_reg          <= s_set;
      r_same_line_reg    <= s_same_line;
    end
  end

  wire r_error = r_err_disabled_reg || r_err_format_reg;

  assign s_ready = !r_valid_reg || (p_ready && last);
  assign p_valid = r_valid_reg;
  assign p_last = last;
  assign p_outdated = r_outdated_reg || r_update_hit;
  assign p_pass_lanes = pass_lanes;
  assign p_look_valid = look_valid;
  assign p_look_set = look_set;
  assign p_look_need_half = look_need_half;
  assign p_look_lanes = look_lanes;
  assign p_look_tile = look_tile;
  assign p_look_line = look_line;
  assign p_look_meta_addr = look_meta_addr;
  assign p_look_meta_nibble = look_meta_nibble;
  assign p_slot = r_slot_reg;
  assign p_version = r_version_reg;
  assign p_ctx = r_ctx_reg;
  assign p_comp = r_comp_reg;
  assign p_clear = r_clear_reg;
  assign p_lane_valid = r_lane_valid_reg;
  assign p_lane_error = r_error ? r_lane_valid_reg : {LANES{1'b0}};
  assign p_lane_bank = lane_bank;
  assign p_lane_set = r_set_reg;
  assign p_lane_half = r_half_reg;
  assign p_err_disabled = r_err_disabled_reg;
  assign p_err_format = r_err_format_reg && !r_err_disabled_reg;

endmodule
