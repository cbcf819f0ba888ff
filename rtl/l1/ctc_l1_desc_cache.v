`include "ctc_defs.vh"

module ctc_l1_desc_cache (
    input clk,
    input rst_n,

    // commit broadcast
    input                   bcast_valid,
    input [`CTC_SLOT_W-1:0] bcast_slot,
    input [`CTC_DESC_W-1:0] bcast_desc,
    input [`CTC_DESC_W-1:0] bcast_old_desc,

    // refill request and answer
    output                   m_refill_valid,
    input                    m_refill_ready,
    output [`CTC_SLOT_W-1:0] m_refill_slot,
    input                    s_refill_rsp_valid,
    input  [`CTC_SLOT_W-1:0] s_refill_rsp_slot,
    input  [`CTC_DESC_W-1:0] s_refill_rsp_desc,

    // lookup of the quad waiting at acceptance
    input                    lookup_valid,
    input  [`CTC_SLOT_W-1:0] lookup_slot,
    output                   lookup_hit,
    output [`CTC_DESC_W-1:0] lookup_desc,

    // commit applied this clock
    output                   update_valid,
    output [`CTC_SLOT_W-1:0] update_slot,
    output [`CTC_DESC_W-1:0] update_old_desc
);

  localparam ENTRIES = `CTC_DESC_CACHE_ENTRIES;
  localparam ENTRY_W = 4;
  localparam SLOT_W = `CTC_SLOT_W;
  localparam DESC_W = `CTC_DESC_W;

  reg     [ENTRIES-1:0] entry_valid_reg;
  reg     [ SLOT_W-1:0] entry_slot_reg     [0:ENTRIES-1];
  reg     [ DESC_W-1:0] entry_desc_reg     [0:ENTRIES-1];
  reg     [ENTRY_W-1:0] replace_ptr_reg;

  reg                   bcast_valid_reg;
  reg     [ SLOT_W-1:0] bcast_slot_reg;
  reg     [ DESC_W-1:0] bcast_desc_reg;
  reg     [ DESC_W-1:0] bcast_old_desc_reg;
  reg                   answer_valid_reg;
  reg     [ SLOT_W-1:0] answer_slot_reg;
  reg     [ DESC_W-1:0] answer_desc_reg;

  reg                   refill_valid_reg;
  reg     [ SLOT_W-1:0] refill_slot_reg;
  reg                   refill_wait_reg;

  reg     [ENTRIES-1:0] lookup_match;
  reg     [ENTRIES-1:0] bcast_match;
  reg     [ENTRIES-1:0] answer_match;
  reg     [ENTRIES-1:0] first_empty;
  reg     [ENTRIES-1:0] install_select;
  reg     [ DESC_W-1:0] array_desc;
  integer               entry;

  // broadcasts and refill answers are applied one clock after arrival
  always @(posedge clk) begin
    if (!rst_n) begin
      bcast_valid_reg  <= 1'b0;
      answer_valid_reg <= 1'b0;
    end else begin
      bcast_valid_reg  <= bcast_valid;
      answer_valid_reg <= s_refill_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (bcast_valid) begin
      bcast_slot_reg     <= bcast_slot;
      bcast_desc_reg     <= bcast_desc;
      bcast_old_desc_reg <= bcast_old_desc;
    end
    if (s_refill_rsp_valid) begin
      answer_slot_reg <= s_refill_rsp_slot;
      answer_desc_reg <= s_refill_rsp_desc;
    end
  end

  // slot compare
  always @(*) begin
    array_desc = {DESC_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      lookup_match[entry] = entry_valid_reg[entry] && (entry_slot_reg[entry] == lookup_slot);
      bcast_match[entry]  = entry_valid_reg[entry] && (entry_slot_reg[entry] == bcast_slot_reg);
      answer_match[entry] = entry_valid_reg[entry] && (entry_slot_reg[entry] == answer_slot_reg);
      if (lookup_match[entry]) begin
        array_desc = array_desc | entry_desc_reg[entry];
      end
    end
  end

  // A refill answer is forwarded to the compare in the clock it is written. A broadcast is not,
  // because a quad looked up in that clock was accepted before the commit took effect.
  wire answer_forward = answer_valid_reg && (answer_slot_reg == lookup_slot);

  assign lookup_hit  = answer_forward || (|lookup_match);
  assign lookup_desc = answer_forward ? answer_desc_reg : array_desc;

  // install target of a refill answer
  always @(*) begin
    first_empty = {ENTRIES{1'b0}};
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (!entry_valid_reg[entry]) begin
        first_empty = {ENTRIES{1'b0}};
        first_empty[entry] = 1'b1;
      end
    end
    if (|answer_match) begin
      install_select = answer_match;
    end else if (|first_empty) begin
      install_select = first_empty;
    end else begin
      install_select = {ENTRIES{1'b0}};
      install_select[replace_ptr_reg] = 1'b1;
    end
  end

  wire replace_used = answer_valid_reg && !(|answer_match) && (&entry_valid_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
      replace_ptr_reg <= {ENTRY_W{1'b0}};
    end else begin
      if (answer_valid_reg) begin
        entry_valid_reg <= entry_valid_reg | install_select;
      end
      if (replace_used) begin
        replace_ptr_reg <= replace_ptr_reg + 1'b1;
      end
    end
  end

  // entry writes, the table never sends an answer and a broadcast in one clock
  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (answer_valid_reg && install_select[entry]) begin
        entry_slot_reg[entry] <= answer_slot_reg;
        entry_desc_reg[entry] <= answer_desc_reg;
      end else if (bcast_valid_reg && bcast_match[entry]) begin
        entry_desc_reg[entry] <= bcast_desc_reg;
      end
    end
  end

  // refill request, one outstanding
  wire refill_issue = lookup_valid && !lookup_hit && !refill_valid_reg && !refill_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      refill_valid_reg <= 1'b0;
      refill_wait_reg  <= 1'b0;
    end else begin
      if (refill_issue) begin
        refill_valid_reg <= 1'b1;
      end else if (refill_valid_reg && m_refill_ready) begin
        refill_valid_reg <= 1'b0;
      end
      if (refill_valid_reg && m_refill_ready) begin
        refill_wait_reg <= 1'b1;
      end else if (s_refill_rsp_valid) begin
        refill_wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (refill_issue) begin
      refill_slot_reg <= lookup_slot;
    end
  end

  assign m_refill_valid = refill_valid_reg;
  assign m_refill_slot  = refill_slot_reg;
  assign update_valid   = bcast_valid_reg;
  assign update_slot    = bcast_slot_reg;
  assign update_old_desc = bcast_old_desc_reg;

endmodule
