`include "ctc_defs.vh"

module ctc_xbar_fill #(
    parameter NUM_L1    = `CTC_NUM_L1,
    parameter NUM_SLICE = `CTC_NUM_SLICE
) (
    input                              clk,
    input                              rst_n,
    input  [            NUM_SLICE-1:0] s_fill_valid,
    output [            NUM_SLICE-1:0] s_fill_ready,
    input  [NUM_SLICE*`CTC_FILL_W-1:0] s_fill_data,
    output [               NUM_L1-1:0] m_fill_valid,
    input  [               NUM_L1-1:0] m_fill_ready,
    output [   NUM_L1*`CTC_FILL_W-1:0] m_fill_data
);

  localparam FILL_W = `CTC_FILL_W;
  localparam SLICE_W = (NUM_SLICE > 1) ? $clog2(NUM_SLICE) : 1;

  wire [       NUM_SLICE-1:0] in_valid;
  reg  [       NUM_SLICE-1:0] in_ready;
  wire [NUM_SLICE*FILL_W-1:0] in_data;
  wire [NUM_L1*NUM_SLICE-1:0] slice_grant;
  wire [          NUM_L1-1:0] out_ready;

  genvar l1, slice;
  generate
    // input registers
    for (slice = 0; slice < NUM_SLICE; slice = slice + 1) begin : g_slice
      ctc_skid #(
          .WIDTH(FILL_W)
      ) u_input (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_fill_valid[slice]),
          .s_ready(s_fill_ready[slice]),
          .s_data (s_fill_data[slice*FILL_W+:FILL_W]),
          .m_valid(in_valid[slice]),
          .m_ready(in_ready[slice]),
          .m_data (in_data[slice*FILL_W+:FILL_W])
      );
    end

    // round robin per l1 over the slices that hold a fill for it
    for (l1 = 0; l1 < NUM_L1; l1 = l1 + 1) begin : g_l1
      localparam [31:0] L1_WORD = l1;
      localparam [`CTC_L1_ID_W-1:0] L1_ID = L1_WORD[`CTC_L1_ID_W-1:0];

      wire [NUM_SLICE-1:0] slice_req;
      wire [  SLICE_W-1:0] slice_grant_idx;
      wire                 slice_grant_valid;

      for (slice = 0; slice < NUM_SLICE; slice = slice + 1) begin : g_req
        // only the l1 field of a fill is compared here
        /* verilator lint_off UNUSEDSIGNAL */
        wire [FILL_W-1:0] fill = in_data[slice*FILL_W+:FILL_W];
        /* verilator lint_on UNUSEDSIGNAL */
        assign slice_req[slice] = in_valid[slice] && (fill[`CTC_FILL_L1] == L1_ID);
      end

      ctc_rr_arb #(
          .N    (NUM_SLICE),
          .IDX_W(SLICE_W)
      ) u_slice_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (slice_req),
          .advance    (slice_grant_valid && out_ready[l1]),
          .grant      (slice_grant[l1*NUM_SLICE+:NUM_SLICE]),
          .grant_idx  (slice_grant_idx),
          .grant_valid(slice_grant_valid)
      );

      // output register
      ctc_skid #(
          .WIDTH(FILL_W)
      ) u_output (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(slice_grant_valid && out_ready[l1]),
          .s_ready(out_ready[l1]),
          .s_data (in_data[slice_grant_idx*FILL_W+:FILL_W]),
          .m_valid(m_fill_valid[l1]),
          .m_ready(m_fill_ready[l1]),
          .m_data (m_fill_data[l1*FILL_W+:FILL_W])
      );
    end
  endgenerate

  // a slice fill leaves when its l1 output takes it
  integer source, target;
  always @(*) begin
    for (source = 0; source < NUM_SLICE; source = source + 1) begin
      in_ready[source] = 1'b0;
      for (target = 0; target < NUM_L1; target = target + 1) begin
        in_ready[source] = in_ready[source] | (slice_grant[target*NUM_SLICE+source] & out_ready[target]);
      end
    end
  end

endmodule
