`include "ctc_defs.vh"

module ctc_ctrl_stats #(
    parameter NUM_L1    = `CTC_NUM_L1,
    parameter NUM_SLICE = `CTC_NUM_SLICE,
    parameter NUM_CTX   = `CTC_NUM_CTX
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            clear,
    // events
    input  wire [              NUM_L1-1:0] l1_stat_valid,
    input  wire [   NUM_L1*`CTC_CTX_W-1:0] l1_stat_ctx,
    input  wire [            NUM_L1*3-1:0] l1_stat_hits,
    input  wire [            NUM_L1*3-1:0] l1_stat_misses,
    input  wire [           NUM_SLICE-1:0] l2_stat_hit,
    input  wire [           NUM_SLICE-1:0] l2_stat_miss,
    input  wire [NUM_SLICE*`CTC_CTX_W-1:0] l2_stat_ctx,
    input  wire [           NUM_SLICE-1:0] fill_stat_beat,
    input  wire [NUM_SLICE*`CTC_CTX_W-1:0] fill_stat_ctx,
    input  wire [   NUM_SLICE*NUM_CTX-1:0] ctx_blocked,
    input  wire [           NUM_SLICE-1:0] xlate_walk_valid,
    input  wire [NUM_SLICE*`CTC_CTX_W-1:0] xlate_walk_ctx,
    input  wire [           NUM_SLICE-1:0] xlate_fault_valid,
    input  wire [NUM_SLICE*`CTC_CTX_W-1:0] xlate_fault_ctx,
    // read port, answered in the same clock
    input  wire                            read_valid,
    // verilator lint_off UNUSEDSIGNAL
    // byte address bits [1:0] are ignored
    input  wire [                     8:0] read_addr,
    // verilator lint_on UNUSEDSIGNAL
    output reg  [    `CTC_AXIL_DATA_W-1:0] read_data,
    output wire                            read_error
);

  localparam CTX_W = `CTC_CTX_W;
  localparam COUNT_W = 48;
  localparam HIGH_W = COUNT_W - 32;
  localparam KINDS = 8;
  localparam COUNTERS = NUM_CTX * KINDS;
  localparam L1_SUM_W = $clog2(NUM_L1 * 4 + 1);
  localparam SLICE_SUM_W = $clog2(NUM_SLICE + 1);
  localparam DELTA_W = (L1_SUM_W > SLICE_SUM_W + 5) ? L1_SUM_W : SLICE_SUM_W + 5;

  // counter kinds
  localparam L1_HITS = 0;
  localparam L1_MISSES = 1;
  localparam L2_HITS = 2;
  localparam L2_MISSES = 3;
  localparam FILL_BYTES = 4;
  localparam STALL_CYCLES = 5;
  localparam XLATE_WALKS = 6;
  localparam XLATE_FAULTS = 7;

  localparam [31:0] CTX_COUNT = NUM_CTX;

  // stage 1: registered events
  reg [NUM_L1-1:0] l1_valid_reg;
  reg [NUM_L1*CTX_W-1:0] l1_ctx_reg;
  reg [NUM_L1*3-1:0] l1_hits_reg;
  reg [NUM_L1*3-1:0] l1_misses_reg;
  reg [NUM_SLICE-1:0] l2_hit_reg;
  reg [NUM_SLICE-1:0] l2_miss_reg;
  reg [NUM_SLICE*CTX_W-1:0] l2_ctx_reg;
  reg [NUM_SLICE-1:0] beat_reg;
  reg [NUM_SLICE*CTX_W-1:0] beat_ctx_reg;
  reg [NUM_SLICE*NUM_CTX-1:0] blocked_reg;
  reg [NUM_SLICE-1:0] walk_reg;
  reg [NUM_SLICE*CTX_W-1:0] walk_ctx_reg;
  reg [NUM_SLICE-1:0] fault_reg;
  reg [NUM_SLICE*CTX_W-1:0] fault_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_valid_reg <= {NUM_L1{1'b0}};
      l2_hit_reg   <= {NUM_SLICE{1'b0}};
      l2_miss_reg  <= {NUM_SLICE{1'b0}};
      beat_reg     <= {NUM_SLICE{1'b0}};
      blocked_reg  <= {NUM_SLICE * NUM_CTX{1'b0}};
      walk_reg     <= {NUM_SLICE{1'b0}};
      fault_reg    <= {NUM_SLICE{1'b0}};
    end else begin
      l1_valid_reg <= l1_stat_valid;
      l2_hit_reg   <= l2_stat_hit;
      l2_miss_reg  <= l2_stat_miss;
      beat_reg     <= fill_stat_beat;
      blocked_reg  <= ctx_blocked;
      walk_reg     <= xlate_walk_valid;
      fault_reg    <= xlate_fault_valid;
    end
  end

  always @(posedge clk) begin
    l1_ctx_reg    <= l1_stat_ctx;
    l1_hits_reg   <= l1_stat_hits;
    l1_misses_reg <= l1_stat_misses;
    l2_ctx_reg    <= l2_stat_ctx;
    beat_ctx_reg  <= fill_stat_ctx;
    walk_ctx_reg  <= xlate_walk_ctx;
    fault_ctx_reg <= xlate_fault_ctx;
  end

  // stage 2: per-context sums
  reg [COUNTERS*DELTA_W-1:0] delta_reg;
  reg [COUNTERS*DELTA_W-1:0] delta_next;
  reg [L1_SUM_W-1:0] l1_hit_sum;
  reg [L1_SUM_W-1:0] l1_miss_sum;
  reg [SLICE_SUM_W-1:0] l2_hit_sum;
  reg [SLICE_SUM_W-1:0] l2_miss_sum;
  reg [SLICE_SUM_W-1:0] beat_sum;
  reg [SLICE_SUM_W-1:0] walk_sum;
  reg [SLICE_SUM_W-1:0] fault_sum;
  reg stalled;
  integer c;
  integer k;
  integer p;

  always @(*) begin
    delta_next = {COUNTERS * DELTA_W{1'b0}};
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      l1_hit_sum  = {L1_SUM_W{1'b0}};
      l1_miss_sum = {L1_SUM_W{1'b0}};
      for (k = 0; k < NUM_L1; k = k + 1) begin
        if (l1_valid_reg[k] && (l1_ctx_reg[k*CTX_W+:CTX_W] == c[CTX_W-1:0])) begin
          l1_hit_sum  = l1_hit_sum + {{(L1_SUM_W - 3) {1'b0}}, l1_hits_reg[k*3+:3]};
          l1_miss_sum = l1_miss_sum + {{(L1_SUM_W - 3) {1'b0}}, l1_misses_reg[k*3+:3]};
        end
      end

      l2_hit_sum  = {SLICE_SUM_W{1'b0}};
      l2_miss_sum = {SLICE_SUM_W{1'b0}};
      beat_sum    = {SLICE_SUM_W{1'b0}};
      walk_sum    = {SLICE_SUM_W{1'b0}};
      fault_sum   = {SLICE_SUM_W{1'b0}};
      stalled     = 1'b0;
      for (p = 0; p < NUM_SLICE; p = p + 1) begin
        if (l2_ctx_reg[p*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          l2_hit_sum  = l2_hit_sum + {{(SLICE_SUM_W - 1) {1'b0}}, l2_hit_reg[p]};
          l2_miss_sum = l2_miss_sum + {{(SLICE_SUM_W - 1) {1'b0}}, l2_miss_reg[p]};
        end
        if (beat_ctx_reg[p*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          beat_sum = beat_sum + {{(SLICE_SUM_W - 1) {1'b0}}, beat_reg[p]};
        end
        if (walk_ctx_reg[p*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          walk_sum = walk_sum + {{(SLICE_SUM_W - 1) {1'b0}}, walk_reg[p]};
        end
        if (fault_ctx_reg[p*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          fault_sum = fault_sum + {{(SLICE_SUM_W - 1) {1'b0}}, fault_reg[p]};
        end
        stalled = stalled | blocked_reg[p*NUM_CTX+c];
      end

      delta_next[(c*KINDS+L1_HITS)*DELTA_W+:DELTA_W] = {{(DELTA_W - L1_SUM_W) {1'b0}}, l1_hit_sum};
      delta_next[(c*KINDS+L1_MISSES)*DELTA_W+:DELTA_W] = {
        {(DELTA_W - L1_SUM_W) {1'b0}}, l1_miss_sum
      };
      delta_next[(c*KINDS+L2_HITS)*DELTA_W+:DELTA_W] = {
        {(DELTA_W - SLICE_SUM_W) {1'b0}}, l2_hit_sum
      };
      delta_next[(c*KINDS+L2_MISSES)*DELTA_W+:DELTA_W] = {
        {(DELTA_W - SLICE_SUM_W) {1'b0}}, l2_miss_sum
      };
      // 32 bytes per beat
      delta_next[(c*KINDS+FILL_BYTES)*DELTA_W+:DELTA_W] = {beat_sum, 5'd0};
      delta_next[(c*KINDS+STALL_CYCLES)*DELTA_W+:DELTA_W] = {{(DELTA_W - 1) {1'b0}}, stalled};
      delta_next[(c*KINDS+XLATE_WALKS)*DELTA_W+:DELTA_W] = {
        {(DELTA_W - SLICE_SUM_W) {1'b0}}, walk_sum
      };
      delta_next[(c*KINDS+XLATE_FAULTS)*DELTA_W+:DELTA_W] = {
        {(DELTA_W - SLICE_SUM_W) {1'b0}}, fault_sum
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      delta_reg <= {COUNTERS * DELTA_W{1'b0}};
    end else begin
      delta_reg <= delta_next;
    end
  end

  // stage 3: saturating counters
  reg [COUNTERS*COUNT_W-1:0] count_reg;

  genvar n;
  generate
    for (n = 0; n < COUNTERS; n = n + 1) begin : g_counter
      wire [COUNT_W:0] sum = {1'b0, count_reg[n*COUNT_W+:COUNT_W]} +
          {{(COUNT_W + 1 - DELTA_W) {1'b0}}, delta_reg[n*DELTA_W+:DELTA_W]};

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          count_reg[n*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (sum[COUNT_W]) begin
          count_reg[n*COUNT_W+:COUNT_W] <= {COUNT_W{1'b1}};
        end else begin
          count_reg[n*COUNT_W+:COUNT_W] <= sum[COUNT_W-1:0];
        end
      end
    end
  endgenerate

  // read: ctx in [8:6], kind in [5:3], high word in [2]
  wire [CTX_W-1:0] read_ctx = read_addr[8:6];
  wire [2:0] read_kind = read_addr[5:3];
  wire read_high = read_addr[2];
  assign read_error = ({1'b0, read_ctx} >= CTX_COUNT[CTX_W:0]);

  reg [COUNT_W-1:0] read_count;
  integer kind;

  always @(*) begin
    read_count = {COUNT_W{1'b0}};
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      for (kind = 0; kind < KINDS; kind = kind + 1) begin
        if ((read_ctx == c[CTX_W-1:0]) && (read_kind == kind[2:0])) begin
          read_count = count_reg[(c*KINDS+kind)*COUNT_W+:COUNT_W];
        end
      end
    end
  end

  // a low-word read captures the high word for the next high-word read of that counter
  reg capture_valid_reg;
  reg [CTX_W+2:0] capture_index_reg;
  reg [HIGH_W-1:0] capture_reg;
  wire capture_hit = capture_valid_reg && (capture_index_reg == {read_ctx, read_kind});

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      capture_valid_reg <= 1'b0;
    end else if (read_valid && !read_error && !read_high) begin
      capture_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (read_valid && !read_error && !read_high) begin
      capture_index_reg <= {read_ctx, read_kind};
      capture_reg       <= read_count[COUNT_W-1:32];
    end
  end

  always @(*) begin
    if (read_error) begin
      read_data = 32'd0;
    end else if (!read_high) begin
      read_data = read_count[31:0];
    end else if (capture_hit) begin
      read_data = {{(32 - HIGH_W) {1'b0}}, capture_reg};
    end else begin
      read_data = {{(32 - HIGH_W) {1'b0}}, read_count[COUNT_W-1:32]};
    end
  end

endmodule
