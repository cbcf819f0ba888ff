`include "ctc_defs.vh"

module ctc_xbar_chk #(
    parameter NUM_L1    = 8,
    parameter NUM_SLICE = 4,
    parameter NUM_CTX   = 8
) (
    input                             clk,
    input                             rst_n,
    input [               NUM_L1-1:0] s_req_valid,
    input [               NUM_L1-1:0] s_req_ready,
    input [    NUM_L1*`CTC_REQ_W-1:0] s_req_data,
    input [            NUM_SLICE-1:0] m_req_valid,
    input [            NUM_SLICE-1:0] m_req_ready,
    input [ NUM_SLICE*`CTC_REQ_W-1:0] m_req_data,
    input [    NUM_SLICE*NUM_CTX-1:0] s_ctx_blocked,
    input [            NUM_SLICE-1:0] s_fill_valid,
    input [            NUM_SLICE-1:0] s_fill_ready,
    input [NUM_SLICE*`CTC_FILL_W-1:0] s_fill_data,
    input [               NUM_L1-1:0] m_fill_valid,
    input [               NUM_L1-1:0] m_fill_ready,
    input [   NUM_L1*`CTC_FILL_W-1:0] m_fill_data
);

  localparam REQ_W = `CTC_REQ_W;
  localparam FILL_W = `CTC_FILL_W;

  // requests of a context the slice may still see after it raises the block
  localparam int BLOCK_LAG = 2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic int slice_of(input logic [`CTC_TILE_ADDR_W-1:0] tile);
    logic [1:0] hash;
    hash = '0;
    for (int group = 0; group < `CTC_TILE_ADDR_W / 2; group++) hash ^= tile[2*group+:2];
    return int'(hash) % NUM_SLICE;
  endfunction

  genvar l1, slice, ctx;
  generate
    for (l1 = 0; l1 < NUM_L1; l1++) begin : g_l1
      // only routing fields are looked at
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ REQ_W-1:0] request = s_req_data[l1*REQ_W+:REQ_W];
      wire [FILL_W-1:0] fill = m_fill_data[l1*FILL_W+:FILL_W];
      /* verilator lint_on UNUSEDSIGNAL */

      // request inputs
      s_req_held :
      assert property (s_req_valid[l1] && !s_req_ready[l1] |=> s_req_valid[l1]);
      s_req_stable :
      assert property (s_req_valid[l1] && !s_req_ready[l1] |=> $stable(
          s_req_data[l1*REQ_W+:REQ_W]
      ));
      s_req_context :
      assert property (s_req_valid[l1] |-> int'(request[`CTC_REQ_CTX]) < NUM_CTX);

      // fill outputs
      m_fill_held :
      assert property (m_fill_valid[l1] && !m_fill_ready[l1] |=> m_fill_valid[l1]);
      m_fill_stable :
      assert property (m_fill_valid[l1] && !m_fill_ready[l1] |=> $stable(
          m_fill_data[l1*FILL_W+:FILL_W]
      ));
      m_fill_target :
      assert property (m_fill_valid[l1] |-> int'(fill[`CTC_FILL_L1]) == l1);
    end

    for (slice = 0; slice < NUM_SLICE; slice++) begin : g_slice
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ REQ_W-1:0] request = m_req_data[slice*REQ_W+:REQ_W];
      wire [FILL_W-1:0] fill = s_fill_data[slice*FILL_W+:FILL_W];
      /* verilator lint_on UNUSEDSIGNAL */

      // request outputs
      m_req_held :
      assert property (m_req_valid[slice] && !m_req_ready[slice] |=> m_req_valid[slice]);
      m_req_stable :
      assert property (m_req_valid[slice] && !m_req_ready[slice] |=> $stable(
          m_req_data[slice*REQ_W+:REQ_W]
      ));
      m_req_target :
      assert property (m_req_valid[slice] |-> slice_of(request[`CTC_REQ_TILE]) == slice);

      // fill inputs
      s_fill_held :
      assert property (s_fill_valid[slice] && !s_fill_ready[slice] |=> s_fill_valid[slice]);
      s_fill_stable :
      assert property (s_fill_valid[slice] && !s_fill_ready[slice] |=> $stable(
          s_fill_data[slice*FILL_W+:FILL_W]
      ));
      s_fill_target :
      assert property (s_fill_valid[slice] |-> int'(fill[`CTC_FILL_L1]) < NUM_L1);

      // requests that pass a raised block
      for (ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
        int late;
        wire blocked = s_ctx_blocked[slice*NUM_CTX+ctx];
        wire taken = m_req_valid[slice] && m_req_ready[slice] && (int'(request[`CTC_REQ_CTX]) == ctx);

        always_ff @(posedge clk) begin
          if (!rst_n || !blocked) begin
            late <= 0;
          end else if (taken) begin
            late <= late + 1;
          end
        end

        block_lag :
        assert property (blocked && taken |-> late < BLOCK_LAG);
      end
    end
  endgenerate


  // cover points
  wire traffic = (|s_req_valid) || (|m_req_valid) || (|s_fill_valid) || (|m_fill_valid);

  reset_under_traffic :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && $past(rst_n) && $past(traffic));
  request_input_full :
  cover property (|(s_req_valid & ~s_req_ready));
  fill_input_held :
  cover property (|(s_fill_valid & ~s_fill_ready));
  context_blocked :
  cover property (|s_ctx_blocked);

endmodule

bind ctc_xbar ctc_xbar_chk #(
    .NUM_L1   (NUM_L1),
    .NUM_SLICE(NUM_SLICE),
    .NUM_CTX  (NUM_CTX)
) u_ctc_xbar_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_req_valid  (s_req_valid),
    .s_req_ready  (s_req_ready),
    .s_req_data   (s_req_data),
    .m_req_valid  (m_req_valid),
    .m_req_ready  (m_req_ready),
    .m_req_data   (m_req_data),
    .s_ctx_blocked(s_ctx_blocked),
    .s_fill_valid (s_fill_valid),
    .s_fill_ready (s_fill_ready),
    .s_fill_data  (s_fill_data),
    .m_fill_valid (m_fill_valid),
    .m_fill_ready (m_fill_ready),
    .m_fill_data  (m_fill_data)
);

// the slice port checker sits with the crossbar checker it belongs to
/* verilator lint_off DECLFILENAME */
module ctc_xbar_port_chk #(
    parameter NUM_CTX = 8
) (
    input                             clk,
    input                             rst_n,
    input [NUM_CTX*`CTC_WEIGHT_W-1:0] cfg_weight,
    input [              NUM_CTX-1:0] ctx_valid,
    input [              NUM_CTX-1:0] ctx_blocked,
    input [              NUM_CTX-1:0] ctx_pop,
    input                             out_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // a blocked context is never granted, at most one context leaves per clock
  blocked_not_granted :
  assert property ((ctx_pop & ctx_blocked) == '0);
  one_grant :
  assert property ($onehot0(ctx_pop));

  // progress bound
  // only clocks in which the output register has room are counted, because the slice holds its input
  // while its fill output waits behind another slice's fill for the same L1.
  function automatic int weight_of(input logic [NUM_CTX*`CTC_WEIGHT_W-1:0] vector, input int index);
    int value;
    value = int'(vector[index*`CTC_WEIGHT_W+:`CTC_WEIGHT_W]);
    return (value == 0) ? 1 : value;
  endfunction

  int peak_weight[NUM_CTX];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!rst_n) peak_weight[c] <= 1;
      else if (weight_of(cfg_weight, c) > peak_weight[c])
        peak_weight[c] <= weight_of(cfg_weight, c);
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g++) begin : g_ctx
      int waited;
      int others;

      always_comb begin
        others = 0;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (c != g) others += peak_weight[c];
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n || !ctx_valid[g] || ctx_blocked[g] || ctx_pop[g]) begin
          waited <= 0;
        end else if (out_ready) begin
          waited <= waited + 1;
        end
      end

      progress_bound :
      assert property (ctx_valid[g] && !ctx_blocked[g] && out_ready |-> waited <= others);
    end
  endgenerate

endmodule
/* verilator lint_on DECLFILENAME */

bind ctc_xbar_port ctc_xbar_port_chk #(
    .NUM_CTX(NUM_CTX)
) u_ctc_xbar_port_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_weight (cfg_weight),
    .ctx_valid  (ctx_valid),
    .ctx_blocked(ctx_blocked),
    .ctx_pop    (ctx_pop),
    .out_ready  (out_ready)
);
