`include "ctc_defs.vh"

module ctc_l2_xlate_track #(
    parameter ENTRIES = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W = `CTC_MSHR_IDX_W,
    parameter NUM_CTX = `CTC_NUM_CTX
) (
    input                   clk,
    input                   rst_n,
    input                   issue_valid,
    input  [   ENTRY_W-1:0] issue_id,
    input  [`CTC_CTX_W-1:0] issue_ctx,
    input                   issue_walk,
    input                   issue_translated,
    input                   s_beat_valid,
    input  [   ENTRY_W-1:0] s_beat_id,
    input                   s_beat_last,
    output                  walk_beat,
    output [   ENTRIES-1:0] walk_out,
    output [   ENTRIES-1:0] translated_out,
    output [   ENTRIES-1:0] drain_wait,
    input                   inval_valid,
    input  [   NUM_CTX-1:0] inval_mask,
    output                  inval_done
);

  localparam IW = ENTRY_W;

  // reads of one id return in issue order: the metadata read, then the walk reads, then the tile
  // read. A walk read is issued only while the tile read is held here, so at most the metadata read
  // can be ahead of it, and a beat is a walk beat when a walk read is out and nothing is ahead.
  reg [1:0] through_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] ahead_reg;
  reg [ENTRIES-1:0] walk_out_reg;
  reg [ENTRIES-1:0] translated_reg;
  reg [ENTRIES-1:0] drain_reg;
  reg [`CTC_CTX_W-1:0] ctx_reg[0:ENTRIES-1];
  reg pending_reg;
  reg done_reg;
  integer i;

  assign walk_beat = s_beat_valid && walk_out_reg[s_beat_id] && !ahead_reg[s_beat_id];

  wire pass_last = s_beat_valid && s_beat_last && !walk_beat;

  reg [ENTRIES-1:0] issue_here;
  reg [ENTRIES-1:0] done_here;
  reg [ENTRIES-1:0] translated_next;
  reg [ENTRIES-1:0] drain_next;
  reg [ENTRIES-1:0] ahead_next;
  reg [ENTRIES-1:0] walk_out_next;
  reg [1:0] through_next[0:ENTRIES-1];

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      issue_here[i] = issue_valid && (issue_id == i[IW-1:0]);
      done_here[i] = pass_last && (s_beat_id == i[IW-1:0]);

      // pass-through reads in flight
      through_next[i] = through_reg[i] + {1'b0, issue_here[i] && !issue_walk} - {1'b0, done_here[i]};

      // walk reads
      walk_out_next[i] = walk_out_reg[i];
      ahead_next[i] = ahead_reg[i];
      if (issue_here[i] && issue_walk) begin
        walk_out_next[i] = 1'b1;
        ahead_next[i] = (through_reg[i] != 2'd0) && !done_here[i];
      end else begin
        if (walk_beat && (s_beat_id == i[IW-1:0])) begin
          walk_out_next[i] = 1'b0;
        end
        if (done_here[i]) begin
          ahead_next[i] = 1'b0;
        end
      end

      // translated tile reads, the last read of an id
      translated_next[i] = (translated_reg[i] && !(done_here[i] && (through_reg[i] == 2'd1))) ||
          (issue_here[i] && issue_translated);
      if (inval_valid) begin
        drain_next[i] = translated_next[i] &&
            inval_mask[(issue_here[i] && issue_translated) ? issue_ctx : ctx_reg[i]];
      end else begin
        drain_next[i] = drain_reg[i] && translated_next[i];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_reg      <= {ENTRIES{1'b0}};
      walk_out_reg   <= {ENTRIES{1'b0}};
      translated_reg <= {ENTRIES{1'b0}};
      drain_reg      <= {ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        through_reg[i] <= 2'd0;
      end
    end else begin
      ahead_reg      <= ahead_next;
      walk_out_reg   <= walk_out_next;
      translated_reg <= translated_next;
      drain_reg      <= drain_next;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        through_reg[i] <= through_next[i];
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (issue_valid && issue_translated && (issue_id == i[IW-1:0])) begin
        ctx_reg[i] <= issue_ctx;
      end
    end
  end

  // invalidation drain
  wire drained = (drain_reg == {ENTRIES{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      done_reg    <= 1'b0;
    end else begin
      done_reg <= pending_reg && drained && !inval_valid;
      if (inval_valid) begin
        pending_reg <= 1'b1;
      end else if (drained) begin
        pending_reg <= 1'b0;
      end
    end
  end

  assign walk_out = walk_out_reg;
  assign translated_out = translated_reg;
  assign drain_wait = drain_reg;
  assign inval_done = done_reg;

endmodule
