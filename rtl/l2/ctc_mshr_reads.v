`include "ctc_defs.vh"

module ctc_mshr_reads #(
    parameter ENTRIES = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W = `CTC_MSHR_IDX_W,
    parameter NUM_CTX = `CTC_NUM_CTX
) (
    input                   clk,
    input                   rst_n,
    input                   enable,
    input                   push_valid,
    input  [   ENTRY_W-1:0] push_entry,
    input  [`CTC_CTX_W-1:0] push_ctx,
    input  [   NUM_CTX-1:0] m_rd_ready,
    input                   pop_hold,
    output                  m_rd_valid,
    output [   ENTRY_W-1:0] m_rd_id,
    output [`CTC_CTX_W-1:0] m_rd_ctx,
    // entries that become the head of a queue
    output                  head_load,
    output [   ENTRY_W-1:0] head_load_entry,
    output                  head_push
);

  localparam IW = ENTRY_W;
  localparam CW = `CTC_CTX_W;

  // one queue of entries per context, linked through the entries
  reg [IW-1:0] next_reg[0:ENTRIES-1];
  reg [IW-1:0] head_reg[0:NUM_CTX-1];
  reg [IW-1:0] tail_reg[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] nonempty_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // the index alone selects the queue
  wire [NUM_CTX-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CW-1:0] grant_idx;
  wire grant_valid;
  reg enable_reg;
  wire [NUM_CTX-1:0] request = nonempty_reg & m_rd_ready & {NUM_CTX{enable_reg}};
  integer c;

  // enable is taken a clock late to keep its input wiring off the read pick. It rises once after
  // reset and falls only with reset, and no entry is queued before it rises.
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= enable;
    end
  end

  ctc_rr_arb #(
      .N    (NUM_CTX),
      .IDX_W(CW)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (grant_valid),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  // a read is shown only for a context whose port queue is ready, so it always goes
  // the head stays for a second read under the same ID while pop_hold is high
  wire pop = grant_valid && !pop_hold;
  wire pop_last = head_reg[grant_idx] == tail_reg[grant_idx];

  always @(posedge clk) begin
    if (!rst_n) begin
      nonempty_reg <= {NUM_CTX{1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (push_valid && push_ctx == c[CW-1:0]) begin
          nonempty_reg[c] <= 1'b1;
        end else if (pop && grant_idx == c[CW-1:0] && pop_last) begin
          nonempty_reg[c] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (push_valid && push_ctx == c[CW-1:0]) begin
        tail_reg[c] <= push_entry;
        if (!nonempty_reg[c] || (pop && grant_idx == c[CW-1:0] && pop_last)) begin
          head_reg[c] <= push_entry;
        end else if (pop && grant_idx == c[CW-1:0]) begin
          head_reg[c] <= next_reg[head_reg[c]];
        end
      end else if (pop && grant_idx == c[CW-1:0]) begin
        head_reg[c] <= next_reg[head_reg[c]];
      end
    end
    if (push_valid && nonempty_reg[push_ctx]) begin
      next_reg[tail_reg[push_ctx]] <= push_entry;
    end
  end

  // a pop names the entry behind the head, and a push into an empty queue is its own head
  assign head_load = pop && !pop_last;
  assign head_load_entry = next_reg[head_reg[grant_idx]];
  assign head_push = push_valid &&
      (!nonempty_reg[push_ctx] || (pop && (grant_idx == push_ctx) && pop_last));

  assign m_rd_valid = grant_valid;
  assign m_rd_id = head_reg[grant_idx];
  assign m_rd_ctx = grant_idx;

endmodule
