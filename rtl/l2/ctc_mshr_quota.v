`include "ctc_defs.vh"

module ctc_mshr_quota #(
    parameter ENTRIES = `CTC_MSHR_ENTRIES,
    parameter NUM_CTX = `CTC_NUM_CTX,
    parameter QUOTA_W = `CTC_QUOTA_W
) (
    input                        clk,
    input                        rst_n,
    input  [NUM_CTX*QUOTA_W-1:0] cfg_quota,
    input  [NUM_CTX*QUOTA_W-1:0] cfg_floor,
    input                        alloc_valid,
    input  [     `CTC_CTX_W-1:0] alloc_ctx,
    input                        free_valid,
    input  [     `CTC_CTX_W-1:0] free_ctx,
    output [        NUM_CTX-1:0] may_alloc,
    output [NUM_CTX*QUOTA_W-1:0] headroom,
    output [NUM_CTX*QUOTA_W-1:0] used,
    output [NUM_CTX*QUOTA_W-1:0] quota,
    output [NUM_CTX*QUOTA_W-1:0] reserve,
    output [        QUOTA_W-1:0] free_count
);

  localparam QW = QUOTA_W;
  localparam PAD_W = `CTC_CTX_W;
  localparam SUM_W = QW + PAD_W;
  localparam [31:0] ENTRY_COUNT = ENTRIES;
  localparam [QW-1:0] ALL_FREE = ENTRY_COUNT[QW-1:0];
  localparam [QW-1:0] ONE = 1;

  // configuration, registered once
  reg [QW-1:0] quota_reg[0:NUM_CTX-1];
  reg [QW-1:0] floor_reg[0:NUM_CTX-1];

  // occupancy
  reg [QW-1:0] used_reg[0:NUM_CTX-1];
  reg [QW-1:0] free_reg;

  reg [NUM_CTX-1:0] may_alloc_reg;
  reg [QW-1:0] headroom_reg[0:NUM_CTX-1];

  reg [QW-1:0] reserve_value[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] below;
  reg [QW-1:0] shortfall[0:NUM_CTX-1];
  reg [SUM_W-1:0] shortfall_total;
  reg [SUM_W-1:0] others[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] allow_idle;
  reg [NUM_CTX-1:0] allow_self;
  reg [NUM_CTX-1:0] allow_other_below;
  reg [NUM_CTX-1:0] allow_other_above;
  reg [NUM_CTX-1:0] may_alloc_next;
  reg [QW-1:0] headroom_next[0:NUM_CTX-1];
  reg [SUM_W:0] quota_room;
  reg [SUM_W:0] floor_room;
  wire [SUM_W-1:0] free_wide = {{PAD_W{1'b0}}, free_reg};
  integer c;

  // shortfalls below the reserve r = max(floor, 1)
  always @(*) begin
    shortfall_total = {SUM_W{1'b0}};
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      reserve_value[c] = (floor_reg[c] == {QW{1'b0}}) ? ONE : floor_reg[c];
      below[c] = used_reg[c] < reserve_value[c];
      shortfall[c] = below[c] ? reserve_value[c] - used_reg[c] : {QW{1'b0}};
      shortfall_total = shortfall_total + {{PAD_W{1'b0}}, shortfall[c]};
    end
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      others[c] = shortfall_total - {{PAD_W{1'b0}}, shortfall[c]};
    end
  end

  // the allocation of this clock is folded into the next permission, so back-to-back
  // allocations never pass a quota; frees are left out, which only delays an allocation
  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      allow_idle[c] = (free_reg != {QW{1'b0}}) && (used_reg[c] < quota_reg[c]) &&
          (below[c] || (free_wide > others[c]));
      allow_self[c] = (free_reg > ONE) && (used_reg[c] + ONE < quota_reg[c]) &&
          ((used_reg[c] + ONE < reserve_value[c]) || (free_wide - 1'b1 > others[c]));
      allow_other_below[c] = (free_reg > ONE) && (used_reg[c] < quota_reg[c]) &&
          (below[c] || (free_wide > others[c]));
      allow_other_above[c] = (free_reg > ONE) && (used_reg[c] < quota_reg[c]) &&
          (below[c] || (free_wide - 1'b1 > others[c]));
      if (!alloc_valid) begin
        may_alloc_next[c] = allow_idle[c];
      end else if (alloc_ctx == c[`CTC_CTX_W-1:0]) begin
        may_alloc_next[c] = allow_self[c];
      end else if (below[alloc_ctx]) begin
        may_alloc_next[c] = allow_other_below[c];
      end else begin
        may_alloc_next[c] = allow_other_above[c];
      end
    end
  end

  // entries a context could take now, used only to pace retries
  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      quota_room = {{PAD_W{1'b0}}, quota_reg[c]} - {{PAD_W{1'b0}}, used_reg[c]};
      floor_room = {1'b0, free_wide} - {1'b0, others[c]};
      if (quota_room[SUM_W] || floor_room[SUM_W]) begin
        headroom_next[c] = {QW{1'b0}};
      end else if (quota_room < floor_room) begin
        headroom_next[c] = quota_room[QW-1:0];
      end else begin
        headroom_next[c] = floor_room[QW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        quota_reg[c]    <= ALL_FREE;
        floor_reg[c]    <= {QW{1'b0}};
        used_reg[c]     <= {QW{1'b0}};
        headroom_reg[c] <= {QW{1'b0}};
      end
      free_reg      <= ALL_FREE;
      may_alloc_reg <= {NUM_CTX{1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        quota_reg[c] <= cfg_quota[c*QW+:QW];
        floor_reg[c] <= cfg_floor[c*QW+:QW];
        headroom_reg[c] <= headroom_next[c];
        if (alloc_valid && alloc_ctx == c[`CTC_CTX_W-1:0] &&
            !(free_valid && free_ctx == c[`CTC_CTX_W-1:0])) begin
          used_reg[c] <= used_reg[c] + ONE;
        end else if (free_valid && free_ctx == c[`CTC_CTX_W-1:0] &&
                     !(alloc_valid && alloc_ctx == c[`CTC_CTX_W-1:0])) begin
          used_reg[c] <= used_reg[c] - ONE;
        end
      end
      if (alloc_valid && !free_valid) begin
        free_reg <= free_reg - ONE;
      end else if (free_valid && !alloc_valid) begin
        free_reg <= free_reg + ONE;
      end
      may_alloc_reg <= may_alloc_next;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_ctx
      assign headroom[g*QW+:QW] = headroom_reg[g];
      assign used[g*QW+:QW]     = used_reg[g];
      assign quota[g*QW+:QW]    = quota_reg[g];
      assign reserve[g*QW+:QW]  = reserve_value[g];
    end
  endgenerate

  assign may_alloc  = may_alloc_reg;
  assign free_count = free_reg;

endmodule
