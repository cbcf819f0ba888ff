`include "ctc_defs.vh"

module ctc_xbar #(
    parameter NUM_L1    = `CTC_NUM_L1,
    parameter NUM_SLICE = `CTC_NUM_SLICE,
    parameter NUM_CTX   = `CTC_NUM_CTX
) (
    input                              clk,
    input                              rst_n,
    input  [NUM_CTX*`CTC_WEIGHT_W-1:0] cfg_weight,
    input  [               NUM_L1-1:0] s_req_valid,
    output [               NUM_L1-1:0] s_req_ready,
    input  [    NUM_L1*`CTC_REQ_W-1:0] s_req_data,
    output [            NUM_SLICE-1:0] m_req_valid,
    input  [            NUM_SLICE-1:0] m_req_ready,
    output [ NUM_SLICE*`CTC_REQ_W-1:0] m_req_data,
    input  [    NUM_SLICE*NUM_CTX-1:0] s_ctx_blocked,
    input  [            NUM_SLICE-1:0] s_fill_valid,
    output [            NUM_SLICE-1:0] s_fill_ready,
    input  [NUM_SLICE*`CTC_FILL_W-1:0] s_fill_data,
    output [               NUM_L1-1:0] m_fill_valid,
    input  [               NUM_L1-1:0] m_fill_ready,
    output [   NUM_L1*`CTC_FILL_W-1:0] m_fill_data
);

  localparam REQ_W = `CTC_REQ_W;
  localparam TILE_W = `CTC_TILE_ADDR_W;
  localparam SLICE_W = (NUM_SLICE > 1) ? $clog2(NUM_SLICE) : 1;
  localparam L1_QUEUE_DEPTH = 2;
  localparam L1_QUEUE_COUNT_W = 2;

  // elaboration checks
  generate
    if ((NUM_SLICE != 1) && (NUM_SLICE != 2) && (NUM_SLICE != 4)) begin : g_slice_check
      ctc_xbar_slice_count_unsupported u_error ();
    end
    if ((NUM_L1 < 1) || (NUM_L1 > `CTC_NUM_L1)) begin : g_l1_check
      ctc_xbar_l1_count_unsupported u_error ();
    end
    if ((NUM_CTX < 1) || (NUM_CTX > `CTC_NUM_CTX)) begin : g_ctx_check
      ctc_xbar_ctx_count_unsupported u_error ();
    end
  endgenerate

  function [1:0] tile_hash;
    input [TILE_W-1:0] tile;
    integer group;
    begin
      tile_hash = 2'b00;
      for (group = 0; group < TILE_W / 2; group = group + 1) begin
        tile_hash = tile_hash ^ tile[2*group+:2];
      end
    end
  endfunction

  wire [                NUM_L1-1:0] in_valid;
  wire [                NUM_L1-1:0] in_ready;
  wire [      NUM_L1*NUM_SLICE-1:0] queue_ready;
  wire [      NUM_SLICE*NUM_L1-1:0] head_valid;
  wire [      NUM_SLICE*NUM_L1-1:0] head_ready;
  wire [NUM_SLICE*NUM_L1*REQ_W-1:0] head_data;

  genvar l1, slice;
  generate
    for (l1 = 0; l1 < NUM_L1; l1 = l1 + 1) begin : g_l1
      wire [REQ_W-1:0] request = s_req_data[l1*REQ_W+:REQ_W];
      wire [1:0] hash = tile_hash(request[`CTC_REQ_TILE]);
      wire [SLICE_W-1:0] target = (NUM_SLICE == 1) ? {SLICE_W{1'b0}} : hash[SLICE_W-1:0];
      wire [SLICE_W-1:0] in_slice;
      wire [REQ_W-1:0] in_request;

      // input register, slice computed on the way in
      ctc_skid #(
          .WIDTH(SLICE_W + REQ_W)
      ) u_input (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_req_valid[l1]),
          .s_ready(s_req_ready[l1]),
          .s_data ({target, request}),
          .m_valid(in_valid[l1]),
          .m_ready(in_ready[l1]),
          .m_data ({in_slice, in_request})
      );

      wire [NUM_SLICE-1:0] slice_ready = queue_ready[l1*NUM_SLICE+:NUM_SLICE];
      assign in_ready[l1] = slice_ready[in_slice];

      // one queue per slice
      for (slice = 0; slice < NUM_SLICE; slice = slice + 1) begin : g_slice
        localparam [31:0] SLICE_WORD = slice;
        localparam [SLICE_W-1:0] SLICE_ID = SLICE_WORD[SLICE_W-1:0];

        // occupancy is not needed, s_ready already says full
        /* verilator lint_off UNUSEDSIGNAL */
        wire [L1_QUEUE_COUNT_W-1:0] count;
        /* verilator lint_on UNUSEDSIGNAL */

        ctc_fifo #(
            .WIDTH  (REQ_W),
            .DEPTH  (L1_QUEUE_DEPTH),
            .COUNT_W(L1_QUEUE_COUNT_W)
        ) u_queue (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(in_valid[l1] && (in_slice == SLICE_ID)),
            .s_ready(queue_ready[l1*NUM_SLICE+slice]),
            .s_data (in_request),
            .m_valid(head_valid[slice*NUM_L1+l1]),
            .m_ready(head_ready[slice*NUM_L1+l1]),
            .m_data (head_data[(slice*NUM_L1+l1)*REQ_W+:REQ_W]),
            .count  (count)
        );
      end
    end

    // per slice context queues and arbitration
    for (slice = 0; slice < NUM_SLICE; slice = slice + 1) begin : g_port
      ctc_xbar_port #(
          .NUM_L1 (NUM_L1),
          .NUM_CTX(NUM_CTX)
      ) u_port (
          .clk         (clk),
          .rst_n       (rst_n),
          .cfg_weight  (cfg_weight),
          .ctx_blocked (s_ctx_blocked[slice*NUM_CTX+:NUM_CTX]),
          .s_head_valid(head_valid[slice*NUM_L1+:NUM_L1]),
          .s_head_ready(head_ready[slice*NUM_L1+:NUM_L1]),
          .s_head_data (head_data[slice*NUM_L1*REQ_W+:NUM_L1*REQ_W]),
          .m_req_valid (m_req_valid[slice]),
          .m_req_ready (m_req_ready[slice]),
          .m_req_data  (m_req_data[slice*REQ_W+:REQ_W])
      );
    end
  endgenerate

  ctc_xbar_fill #(
      .NUM_L1   (NUM_L1),
      .NUM_SLICE(NUM_SLICE)
  ) u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_data (s_fill_data),
      .m_fill_valid(m_fill_valid),
      .m_fill_ready(m_fill_ready),
      .m_fill_data (m_fill_data)
  );

endmodule
