`include "ctc_defs.vh"

module ctc_mshr_decide #(
    parameter ENTRIES      = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W      = `CTC_MSHR_IDX_W,
    parameter NUM_CTX      = `CTC_NUM_CTX,
    parameter QUOTA_W      = `CTC_QUOTA_W,
    parameter RETRY_DEPTH  = 16,
    parameter RETRY_PTR_W  = 4,
    parameter RETRY_WINDOW = 8
) (
    input                                    clk,
    input                                    rst_n,
    input                                    enable,
    input      [        NUM_CTX*QUOTA_W-1:0] cfg_quota,
    input      [        NUM_CTX*QUOTA_W-1:0] cfg_floor,
    input                                    bcast_apply,
    input      [            `CTC_SLOT_W-1:0] bcast_slot,
    // compare result
    input                                    s2_valid,
    input      [             `CTC_REQ_W-1:0] s2_data,
    input                                    s2_outdated,
    input      [                ENTRIES-1:0] s2_match,
    // entry views
    input      [                ENTRIES-1:0] entry_visible,
    input      [                ENTRIES-1:0] entry_valid,
    input      [                ENTRIES-1:0] entry_freeable,
    input      [                ENTRY_W-1:0] free_entry,
    input                                    free_any,
    input      [             `CTC_CTX_W-1:0] free_ctx,
    // decision
    output                                   s2_stale,
    output     [                ENTRIES-1:0] s2_match_live,
    output                                   s2_merge,
    output                                   s2_alloc,
    output                                   s2_park,
    output                                   s2_add,
    output reg [                ENTRY_W-1:0] match_entry,
    output     [                ENTRY_W-1:0] s2_entry,
    // free entries for the next allocation and the release of this clock
    output reg [                ENTRY_W-1:0] first_free,
    output reg                               first_any,
    output reg [                ENTRY_W-1:0] second_free,
    output reg                               second_any,
    output                                   free_fire,
    output reg [                ENTRY_W-1:0] free_pick,
    // quotas and retries
    output     [                NUM_CTX-1:0] may_alloc,
    output     [        NUM_CTX*QUOTA_W-1:0] ctx_used,
    output     [        NUM_CTX*QUOTA_W-1:0] ctx_quota,
    output     [        NUM_CTX*QUOTA_W-1:0] ctx_reserve,
    output     [                QUOTA_W-1:0] free_count,
    output                                   m_retry_valid,
    input                                    m_retry_ready,
    output     [             `CTC_REQ_W-1:0] m_retry_data,
    output     [                NUM_CTX-1:0] ctx_blocked,
    output     [NUM_CTX*(RETRY_PTR_W+1)-1:0] retry_count
);

  localparam IW = ENTRY_W;
  localparam CW = `CTC_CTX_W;
  localparam QW = QUOTA_W;

  wire [NUM_CTX*QW-1:0] headroom;
  integer i;

  // merge, allocate or park
  wire [CW-1:0] s2_ctx = s2_data[`CTC_REQ_CTX];
  wire s2_bcast_hit = bcast_apply && (s2_data[`CTC_REQ_SLOT] == bcast_slot);

  assign s2_stale = s2_outdated || s2_bcast_hit;
  assign s2_match_live = s2_match & entry_visible;
  assign s2_merge = s2_valid && !s2_stale && (s2_match_live != {ENTRIES{1'b0}});
  assign s2_alloc = s2_valid && !s2_merge && may_alloc[s2_ctx] && free_any;
  assign s2_park = s2_valid && !s2_merge && !s2_alloc;
  assign s2_add = s2_merge || s2_alloc;

  always @(*) begin
    match_entry = {IW{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (s2_match_live[i]) begin
        match_entry = match_entry | i[IW-1:0];
      end
    end
  end

  assign s2_entry = s2_merge ? match_entry : free_entry;

  // next free entry, chosen a clock ahead
  always @(*) begin
    first_free  = {IW{1'b0}};
    first_any   = 1'b0;
    second_free = {IW{1'b0}};
    second_any  = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!entry_valid[i]) begin
        first_free = i[IW-1:0];
        first_any  = 1'b1;
      end
      if (!entry_valid[i] && (i[IW-1:0] != free_entry)) begin
        second_free = i[IW-1:0];
        second_any  = 1'b1;
      end
    end
  end

  // entry release, one per clock
  always @(*) begin
    free_pick = {IW{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (entry_freeable[i]) begin
        free_pick = i[IW-1:0];
      end
    end
  end

  assign free_fire = entry_freeable != {ENTRIES{1'b0}};

  ctc_mshr_quota #(
      .ENTRIES(ENTRIES),
      .NUM_CTX(NUM_CTX),
      .QUOTA_W(QUOTA_W)
  ) u_quota (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_quota  (cfg_quota),
      .cfg_floor  (cfg_floor),
      .alloc_valid(s2_alloc),
      .alloc_ctx  (s2_ctx),
      .free_valid (free_fire),
      .free_ctx   (free_ctx),
      .may_alloc  (may_alloc),
      .headroom   (headroom),
      .used       (ctx_used),
      .quota      (ctx_quota),
      .reserve    (ctx_reserve),
      .free_count (free_count)
  );

  // retry store
  wire [`CTC_REQ_W-1:0] park_data;
  assign park_data[`CTC_REQ_OUTDATED] = s2_data[`CTC_REQ_OUTDATED] || s2_stale;
  assign park_data[`CTC_REQ_OUTDATED-1:0] = s2_data[`CTC_REQ_OUTDATED-1:0];

  ctc_mshr_retry #(
      .NUM_CTX(NUM_CTX),
      .QUOTA_W(QUOTA_W),
      .DEPTH  (RETRY_DEPTH),
      .PTR_W  (RETRY_PTR_W),
      .WINDOW (RETRY_WINDOW)
  ) u_retry (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .park_valid   (s2_park),
      .park_ctx     (s2_ctx),
      .park_data    (park_data),
      .may_alloc    (may_alloc),
      .headroom     (headroom),
      .m_retry_valid(m_retry_valid),
      .m_retry_ready(m_retry_ready),
      .m_retry_data (m_retry_data),
      .ctx_blocked  (ctx_blocked),
      .store_count  (retry_count)
  );

endmodule
