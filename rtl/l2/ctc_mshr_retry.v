`include "ctc_defs.vh"

module ctc_mshr_retry #(
    parameter NUM_CTX = `CTC_NUM_CTX,
    parameter QUOTA_W = `CTC_QUOTA_W,
    parameter DEPTH   = 16,
    parameter PTR_W   = 4,
    parameter WINDOW  = 8
) (
    input                          clk,
    input                          rst_n,
    input                          enable,
    input                          park_valid,
    input  [       `CTC_CTX_W-1:0] park_ctx,
    input  [       `CTC_REQ_W-1:0] park_data,
    input  [          NUM_CTX-1:0] may_alloc,
    input  [  NUM_CTX*QUOTA_W-1:0] headroom,
    output                         m_retry_valid,
    input                          m_retry_ready,
    output [       `CTC_REQ_W-1:0] m_retry_data,
    output [          NUM_CTX-1:0] ctx_blocked,
    output [NUM_CTX*(PTR_W+1)-1:0] store_count
);

  localparam CW = `CTC_CTX_W;
  localparam QW = QUOTA_W;
  localparam COUNT_W = PTR_W + 1;
  localparam ADDR_W = CW + PTR_W;
  localparam OUT_DEPTH = 2;

  generate
    if ((1 << PTR_W) != DEPTH) begin : g_depth_check
      ctc_mshr_retry_depth_not_power_of_two u_error ();
    end
  endgenerate

  // per-context queues in one array
  reg [PTR_W-1:0] write_ptr_reg[0:NUM_CTX-1];
  reg [PTR_W-1:0] read_ptr_reg[0:NUM_CTX-1];
  reg [COUNT_W-1:0] count_reg[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] blocked_reg;

  // retries sent within the last WINDOW clocks
  reg [WINDOW-1:0] window_valid_reg;
  reg [CW-1:0] window_ctx_reg[0:WINDOW-1];
  reg [QW-1:0] recent_reg[0:NUM_CTX-1];

  reg read_pending_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // the index alone selects the queue, and the credit keeps the output queue from filling
  wire [NUM_CTX-1:0] grant;
  wire out_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CW-1:0] grant_idx;
  wire grant_valid;
  wire [1:0] out_count;
  wire [`CTC_REQ_W-1:0] ram_rdata;
  reg [NUM_CTX-1:0] eligible;
  reg [COUNT_W-1:0] count_next[0:NUM_CTX-1];
  integer c;
  integer w;

  // the output queue takes the read that is in flight, so it is counted with the queue
  wire out_pop = m_retry_valid && m_retry_ready;
  wire [2:0] out_used = {1'b0, out_count} + {2'b00, read_pending_reg} - {2'b00, out_pop};
  wire credit = out_used < OUT_DEPTH;
  wire issue = grant_valid && credit;

  // retry choice
  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      eligible[c] = enable && (count_reg[c] != {COUNT_W{1'b0}}) && may_alloc[c] &&
          ((recent_reg[c] == {QW{1'b0}}) || (recent_reg[c] < headroom[c*QW+:QW]));
    end
  end

  ctc_rr_arb #(
      .N    (NUM_CTX),
      .IDX_W(CW)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (eligible),
      .advance    (issue),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  // queue pointers
  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      count_next[c] = count_reg[c];
      if (park_valid && park_ctx == c[CW-1:0] && !(issue && grant_idx == c[CW-1:0])) begin
        count_next[c] = count_reg[c] + 1'b1;
      end else if (issue && grant_idx == c[CW-1:0] && !(park_valid && park_ctx == c[CW-1:0])) begin
        count_next[c] = count_reg[c] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        write_ptr_reg[c] <= {PTR_W{1'b0}};
        read_ptr_reg[c]  <= {PTR_W{1'b0}};
        count_reg[c]     <= {COUNT_W{1'b0}};
      end
      blocked_reg      <= {NUM_CTX{1'b0}};
      read_pending_reg <= 1'b0;
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (park_valid && park_ctx == c[CW-1:0]) begin
          write_ptr_reg[c] <= write_ptr_reg[c] + 1'b1;
        end
        if (issue && grant_idx == c[CW-1:0]) begin
          read_ptr_reg[c] <= read_ptr_reg[c] + 1'b1;
        end
        count_reg[c]   <= count_next[c];
        blocked_reg[c] <= (count_next[c] != {COUNT_W{1'b0}});
      end
      read_pending_reg <= issue;
    end
  end

  // pacing window
  always @(posedge clk) begin
    if (!rst_n) begin
      window_valid_reg <= {WINDOW{1'b0}};
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        recent_reg[c] <= {QW{1'b0}};
      end
    end else begin
      window_valid_reg <= {window_valid_reg[WINDOW-2:0], issue};
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (issue && grant_idx == c[CW-1:0] &&
            !(window_valid_reg[WINDOW-1] && window_ctx_reg[WINDOW-1] == c[CW-1:0])) begin
          recent_reg[c] <= recent_reg[c] + 1'b1;
        end else if (window_valid_reg[WINDOW-1] && window_ctx_reg[WINDOW-1] == c[CW-1:0] &&
                     !(issue && grant_idx == c[CW-1:0])) begin
          recent_reg[c] <= recent_reg[c] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    window_ctx_reg[0] <= grant_idx;
    for (w = 1; w < WINDOW; w = w + 1) begin
      window_ctx_reg[w] <= window_ctx_reg[w-1];
    end
  end

  // parked requests
  ctc_ram_1r1w #(
      .WIDTH (`CTC_REQ_W),
      .DEPTH (NUM_CTX * DEPTH),
      .ADDR_W(ADDR_W)
  ) u_store (
      .clk  (clk),
      .we   (park_valid),
      .waddr({park_ctx, write_ptr_reg[park_ctx]}),
      .wdata(park_data),
      .re   (issue),
      .raddr({grant_idx, read_ptr_reg[grant_idx]}),
      .rdata(ram_rdata)
  );

  // output queue
  ctc_fifo #(
      .WIDTH  (`CTC_REQ_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(2)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_pending_reg),
      .s_ready(out_s_ready),
      .s_data (ram_rdata),
      .m_valid(m_retry_valid),
      .m_ready(m_retry_ready),
      .m_data (m_retry_data),
      .count  (out_count)
  );

  genvar g;
  generate
    for (g = 0; g < NUM_CTX; g = g + 1) begin : g_count
      assign store_count[g*COUNT_W+:COUNT_W] = count_reg[g];
    end
  endgenerate

  assign ctx_blocked = blocked_reg;

endmodule
