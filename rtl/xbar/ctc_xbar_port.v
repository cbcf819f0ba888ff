`include "ctc_defs.vh"

module ctc_xbar_port #(
    parameter NUM_L1  = `CTC_NUM_L1,
    parameter NUM_CTX = `CTC_NUM_CTX
) (
    input                                  clk,
    input                                  rst_n,
    input      [NUM_CTX*`CTC_WEIGHT_W-1:0] cfg_weight,
    input      [              NUM_CTX-1:0] ctx_blocked,
    input      [               NUM_L1-1:0] s_head_valid,
    output reg [               NUM_L1-1:0] s_head_ready,
    input      [    NUM_L1*`CTC_REQ_W-1:0] s_head_data,
    output                                 m_req_valid,
    input                                  m_req_ready,
    output     [           `CTC_REQ_W-1:0] m_req_data
);

  localparam REQ_W = `CTC_REQ_W;
  localparam L1_W = (NUM_L1 > 1) ? $clog2(NUM_L1) : 1;
  localparam CTX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam CTX_QUEUE_DEPTH = 2;
  localparam CTX_QUEUE_COUNT_W = 2;

  // requests cost one each, so the quantum is the weight
  localparam REQ_QUANTUM = 1;
  localparam REQ_COST_W = 1;
  localparam REQ_DEFICIT_W = `CTC_WEIGHT_W;

  wire [NUM_CTX*NUM_L1-1:0] l1_grant;
  wire [       NUM_CTX-1:0] ctx_in_ready;
  wire [       NUM_CTX-1:0] ctx_valid;
  wire [       NUM_CTX-1:0] ctx_pop;
  wire [ NUM_CTX*REQ_W-1:0] ctx_data;

  wire [       NUM_CTX-1:0] ctx_grant;
  wire [         CTX_W-1:0] ctx_grant_idx;
  wire                      ctx_grant_valid;

  // without charges from outside the round every grant is paid
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      ctx_grant_paid;
  wire [       NUM_CTX-1:0] ctx_debt_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      out_ready;

  genvar l1, ctx;
  generate
    for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_ctx
      localparam [31:0] CTX_WORD = ctx;
      localparam [`CTC_CTX_W-1:0] CTX_ID = CTX_WORD[`CTC_CTX_W-1:0];

      wire [           NUM_L1-1:0] l1_req;
      wire [             L1_W-1:0] l1_grant_idx;
      wire                         l1_grant_valid;
      // occupancy is not needed, s_ready already says full
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CTX_QUEUE_COUNT_W-1:0] count;
      /* verilator lint_on UNUSEDSIGNAL */

      for (l1 = 0; l1 < NUM_L1; l1 = l1 + 1) begin : g_l1
        // only the context field of a head is compared here
        /* verilator lint_off UNUSEDSIGNAL */
        wire [REQ_W-1:0] head = s_head_data[l1*REQ_W+:REQ_W];
        /* verilator lint_on UNUSEDSIGNAL */
        assign l1_req[l1] = s_head_valid[l1] && (head[`CTC_REQ_CTX] == CTX_ID);
      end

      // round robin over the l1 heads of this context
      ctc_rr_arb #(
          .N    (NUM_L1),
          .IDX_W(L1_W)
      ) u_l1_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (l1_req),
          .advance    (l1_grant_valid && ctx_in_ready[ctx]),
          .grant      (l1_grant[ctx*NUM_L1+:NUM_L1]),
          .grant_idx  (l1_grant_idx),
          .grant_valid(l1_grant_valid)
      );

      ctc_fifo #(
          .WIDTH  (REQ_W),
          .DEPTH  (CTX_QUEUE_DEPTH),
          .COUNT_W(CTX_QUEUE_COUNT_W)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(l1_grant_valid && ctx_in_ready[ctx]),
          .s_ready(ctx_in_ready[ctx]),
          .s_data (s_head_data[l1_grant_idx*REQ_W+:REQ_W]),
          .m_valid(ctx_valid[ctx]),
          .m_ready(ctx_pop[ctx]),
          .m_data (ctx_data[ctx*REQ_W+:REQ_W]),
          .count  (count)
      );
    end
  endgenerate

  // a head leaves when its context queue takes it
  integer source, queue;
  always @(*) begin
    for (source = 0; source < NUM_L1; source = source + 1) begin
      s_head_ready[source] = 1'b0;
      for (queue = 0; queue < NUM_CTX; queue = queue + 1) begin
        s_head_ready[source] = s_head_ready[source] | (l1_grant[queue*NUM_L1+source] & ctx_in_ready[queue]);
      end
    end
  end

  // deficit round robin over contexts
  ctc_dwrr_arb #(
      .N        (NUM_CTX),
      .IDX_W    (CTX_W),
      .WEIGHT_W (`CTC_WEIGHT_W),
      .COST_W   (REQ_COST_W),
      .QUANTUM  (REQ_QUANTUM),
      .MAX_COST (REQ_QUANTUM),
      .DEFICIT_W(REQ_DEFICIT_W)
  ) u_ctx_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (ctx_valid & ~ctx_blocked),
      .weight      (cfg_weight),
      .cost        ({NUM_CTX{1'b1}}),
      .advance     (ctx_grant_valid && out_ready),
      .charge      (1'b0),
      .charge_grant({NUM_CTX{1'b0}}),
      .debt_limit  ({NUM_CTX{1'b0}}),
      .grant       (ctx_grant),
      .grant_idx   (ctx_grant_idx),
      .grant_valid (ctx_grant_valid),
      .grant_paid  (ctx_grant_paid),
      .debt_ok     (ctx_debt_ok)
  );

  assign ctx_pop = ctx_grant & {NUM_CTX{out_ready}};

  // output register
  ctc_skid #(
      .WIDTH(REQ_W)
  ) u_output (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ctx_grant_valid && out_ready),
      .s_ready(out_ready),
      .s_data (ctx_data[ctx_grant_idx*REQ_W+:REQ_W]),
      .m_valid(m_req_valid),
      .m_ready(m_req_ready),
      .m_data (m_req_data)
  );

endmodule
