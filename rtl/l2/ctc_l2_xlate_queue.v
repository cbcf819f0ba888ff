`include "ctc_defs.vh"

module ctc_l2_xlate_queue #(
    parameter ENTRIES = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W = `CTC_MSHR_IDX_W,
    parameter NUM_CTX = `CTC_NUM_CTX
) (
    input                   clk,
    input                   rst_n,
    input                   push_valid,
    input  [   ENTRY_W-1:0] push_id,
    input  [`CTC_CTX_W-1:0] push_ctx,
    input                   pop_valid,
    input  [`CTC_CTX_W-1:0] pop_ctx,
    output [   ENTRY_W-1:0] pop_id,
    output [   NUM_CTX-1:0] nonempty
);

  localparam CW = `CTC_CTX_W;

  // one list per context, linked through the ids
  reg [ENTRY_W-1:0] next_reg[0:ENTRIES-1];
  reg [ENTRY_W-1:0] head_reg[0:NUM_CTX-1];
  reg [ENTRY_W-1:0] tail_reg[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] nonempty_reg;
  integer c;

  wire pop_last = head_reg[pop_ctx] == tail_reg[pop_ctx];

  always @(posedge clk) begin
    if (!rst_n) begin
      nonempty_reg <= {NUM_CTX{1'b0}};
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (push_valid && (push_ctx == c[CW-1:0])) begin
          nonempty_reg[c] <= 1'b1;
        end else if (pop_valid && (pop_ctx == c[CW-1:0]) && pop_last) begin
          nonempty_reg[c] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (push_valid && (push_ctx == c[CW-1:0])) begin
        tail_reg[c] <= push_id;
        if (!nonempty_reg[c] || (pop_valid && (pop_ctx == c[CW-1:0]) && pop_last)) begin
          head_reg[c] <= push_id;
        end else if (pop_valid && (pop_ctx == c[CW-1:0])) begin
          head_reg[c] <= next_reg[head_reg[c]];
        end
      end else if (pop_valid && (pop_ctx == c[CW-1:0])) begin
        head_reg[c] <= next_reg[head_reg[c]];
      end
    end
    if (push_valid && nonempty_reg[push_ctx]) begin
      next_reg[tail_reg[push_ctx]] <= push_id;
    end
  end

  assign pop_id   = head_reg[pop_ctx];
  assign nonempty = nonempty_reg;

endmodule
