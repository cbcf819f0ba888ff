`include "ctc_defs.vh"

module ctc_mshr_cam #(
    parameter ENTRIES = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W = `CTC_MSHR_IDX_W,
    parameter KEY_W   = `CTC_SLOT_W + `CTC_VER_W + `CTC_TILE_ADDR_W
) (
    input                          clk,
    input                          rst_n,
    input                          s_miss_valid,
    input      [   `CTC_REQ_W-1:0] s_miss_data,
    input                          s_miss_outdated,
    input                          bcast_valid,
    input      [  `CTC_SLOT_W-1:0] bcast_slot,
    output                         bcast_apply,
    output     [  `CTC_SLOT_W-1:0] bcast_apply_slot,
    input      [ENTRIES*KEY_W-1:0] entry_key,
    input      [      ENTRIES-1:0] entry_visible,
    input                          fwd_valid,
    input      [      ENTRY_W-1:0] fwd_entry,
    output reg                     s2_valid,
    output reg [   `CTC_REQ_W-1:0] s2_data,
    output reg                     s2_outdated,
    output reg [      ENTRIES-1:0] s2_match
);

  // broadcast, applied one clock after it arrives
  reg bcast_apply_reg;
  reg [`CTC_SLOT_W-1:0] bcast_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bcast_apply_reg <= 1'b0;
    end else begin
      bcast_apply_reg <= bcast_valid;
    end
    bcast_slot_reg <= bcast_slot;
  end

  assign bcast_apply = bcast_apply_reg;
  assign bcast_apply_slot = bcast_slot_reg;

  // compare stage
  reg s1_valid;
  reg [`CTC_REQ_W-1:0] s1_data;
  reg s1_outdated;

  wire [KEY_W-1:0] s1_key = {
    s1_data[`CTC_REQ_SLOT], s1_data[`CTC_REQ_VERSION], s1_data[`CTC_REQ_TILE]
  };
  wire [KEY_W-1:0] s2_key = {
    s2_data[`CTC_REQ_SLOT], s2_data[`CTC_REQ_VERSION], s2_data[`CTC_REQ_TILE]
  };
  wire miss_bcast_hit = bcast_apply && (s_miss_data[`CTC_REQ_SLOT] == bcast_apply_slot);
  wire s1_bcast_hit = bcast_apply && (s1_data[`CTC_REQ_SLOT] == bcast_apply_slot);

  // the entry allocated by the decision stage in this clock is not in entry_key yet,
  // so the miss behind it also compares against the decision stage's key
  wire forward_hit = fwd_valid && (s1_key == s2_key);

  reg [ENTRIES-1:0] match_next;
  integer i;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      match_next[i] = (entry_visible[i] && (entry_key[i*KEY_W+:KEY_W] == s1_key)) ||
          (forward_hit && (fwd_entry == i[ENTRY_W-1:0]));
    end
  end

  // misses here when a broadcast lands are taken as outdated, because their version
  // was checked against the shadow before it changed
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= s_miss_valid;
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    s1_data     <= s_miss_data;
    s1_outdated <= s_miss_outdated || s_miss_data[`CTC_REQ_OUTDATED] || miss_bcast_hit;
    s2_data     <= s1_data;
    s2_outdated <= s1_outdated || s1_bcast_hit;
    s2_match    <= match_next;
  end

endmodule
