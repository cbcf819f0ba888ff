`include "ctc_defs.vh"

module ctc_mshr_quota_props #(
    parameter ENTRY_COUNT = `FORMAL_ENTRIES,
    parameter NUM_CTX     = `FORMAL_CONTEXTS,
    parameter QW          = `FORMAL_QUOTA_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CTX*QW-1:0]   cfg_quota,
    input logic [NUM_CTX*QW-1:0]   cfg_floor,
    input logic                    alloc_valid,
    input logic [`CTC_CTX_W-1:0]   alloc_ctx,
    input logic                    free_valid,
    input logic [`CTC_CTX_W-1:0]   free_ctx
);

  localparam SUM_W = QW + 4;
  localparam [SUM_W-1:0] ENTRIES = ENTRY_COUNT;

  logic [   NUM_CTX-1:0] may_alloc;
  logic [NUM_CTX*QW-1:0] headroom;
  logic [NUM_CTX*QW-1:0] used;
  logic [NUM_CTX*QW-1:0] quota;
  logic [NUM_CTX*QW-1:0] reserve;
  logic [        QW-1:0] free_count;

  ctc_mshr_quota #(
      .ENTRIES(ENTRY_COUNT),
      .NUM_CTX(NUM_CTX),
      .QUOTA_W(QW)
  ) u_quota (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_quota  (cfg_quota),
      .cfg_floor  (cfg_floor),
      .alloc_valid(alloc_valid),
      .alloc_ctx  (alloc_ctx),
      .free_valid (free_valid),
      .free_ctx   (free_ctx),
      .may_alloc  (may_alloc),
      .headroom   (headroom),
      .used       (used),
      .quota      (quota),
      .reserve    (reserve),
      .free_count (free_count)
  );

  function automatic logic [QW-1:0] field(input logic [NUM_CTX*QW-1:0] vector, input int c);
    return vector[c*QW+:QW];
  endfunction

  // reset in the first clock
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // configuration in force one clock ago, which the permission was computed from
  logic                  past_valid = 1'b0;
  logic [NUM_CTX*QW-1:0] quota_past;
  logic [NUM_CTX*QW-1:0] reserve_past;
  logic                  free_past;
  logic [   NUM_CTX-1:0] lowered;
  logic                  reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    quota_past   <= quota;
    reserve_past <= reserve;
    free_past    <= free_valid;
    if (!rst_n) begin
      reset_seen <= 1'b1;
      past_valid <= 1'b0;
      lowered    <= '0;
    end else begin
      past_valid <= 1'b1;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (past_valid && field(quota, c) < field(quota_past, c)) lowered[c] <= 1'b1;
      end
    end
  end

  // legal configuration
  logic [SUM_W-1:0] reserve_total;
  always_comb begin
    reserve_total = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      reserve_total += (field(cfg_floor, c) == '0) ? SUM_W'(1) : SUM_W'(field(cfg_floor, c));
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      assume (field(cfg_quota, c) >= QW'(1) && field(cfg_quota, c) <= QW'(ENTRIES));
      assume (field(cfg_floor, c) <= field(cfg_quota, c));
    end
    assume (reserve_total <= ENTRIES);
  end

`ifdef ALLOC_CASE
  // The induction step is split by the context that allocated in the previous clock. With that
  // context left free the solver does not finish the shortfall sums within 15 minutes.
  logic [`CTC_CTX_W-1:0] alloc_ctx_past;
  always_ff @(posedge clk) alloc_ctx_past <= alloc_ctx;
  always_comb assume (alloc_ctx_past == `CTC_CTX_W'(`ALLOC_CASE));
`endif

  // the MSHR file allocates only with permission and releases only an entry the context holds
  always_comb begin
    assume (alloc_ctx < NUM_CTX && free_ctx < NUM_CTX);
    if (rst_n && alloc_valid) assume (may_alloc[alloc_ctx]);
    if (rst_n && free_valid) assume (field(used, free_ctx) != '0);
  end

  // shortfall below the reserve in force one clock ago, summed over the contexts other than c
  logic [  SUM_W-1:0] shortfall        [NUM_CTX];
  logic [  SUM_W-1:0] short_total;
  logic [  SUM_W-1:0] others_short     [NUM_CTX];
  logic [  SUM_W-1:0] used_total;
  logic [NUM_CTX-1:0] permission_sound;

  always_comb begin
    used_total  = '0;
    short_total = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      used_total += SUM_W'(field(used, c));
      shortfall[c] = (field(used, c) < field(reserve_past, c)) ?
          SUM_W'(field(reserve_past, c) - field(used, c)) : '0;
      short_total += shortfall[c];
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      others_short[c] = short_total - shortfall[c];
    end
  end

  // no context holds more than its quota unless the quota was lowered under it
  logic over_quota;

  always_comb begin
    over_quota = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!lowered[c] && field(
              quota, c
          ) >= field(
              quota_past, c
          ) && field(
              used, c
          ) > field(
              quota, c
          )) begin
        over_quota = 1'b1;
      end
    end
    if (reset_seen && past_valid) begin
      quota_held : assert (!over_quota);
    end
  end

  // a context below its reserve and its quota, with an entry free, is denied
  logic floor_denied;

  always_comb begin
    floor_denied = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!free_past && quota == quota_past && reserve == reserve_past && field(
              used, c
          ) < field(
              reserve, c
          ) && field(
              used, c
          ) < field(
              quota, c
          ) && free_count != '0 && !may_alloc[c]) begin
        floor_denied = 1'b1;
      end
    end
  end

  // a permission granted one clock ago still holds after that clock's allocation and releases
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      permission_sound[c] = !may_alloc[c] ||
          (free_count != '0 && field(used, c) < field(quota_past, c) &&
           (field(used, c) < field(reserve_past, c) || SUM_W'(free_count) > others_short[c]));
    end
  end

  always_comb begin
    if (reset_seen) begin
      entries_conserved : assert (used_total + SUM_W'(free_count) == ENTRIES);
      permission_kept : assert (&permission_sound);
      if (!past_valid) begin
        reset_state : assert (used_total == '0 && may_alloc == '0);
      end
    end

    if (reset_seen && rst_n && past_valid) begin
      // an allocation stays below its quota and leaves every other floor reachable
      if (alloc_valid) begin
        quota_kept : assert (field(used, alloc_ctx) < field(quota_past, alloc_ctx));
        floor_kept :
        assert (free_count != '0 && (field(
            used, alloc_ctx
        ) < field(
            reserve_past, alloc_ctx
        ) || SUM_W'(free_count) > others_short[alloc_ctx]));
      end

      // a context below its reserve reaches a free entry
      floor_reachable : assert (!floor_denied);
    end
  end

endmodule
