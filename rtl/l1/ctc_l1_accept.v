`include "ctc_defs.vh"

module ctc_l1_accept #(
    parameter WIDTH = 8
) (
    input clk,
    input rst_n,

    // texture request
    input                    s_valid,
    output                   s_ready,
    input  [`CTC_SLOT_W-1:0] s_slot,
    input  [      WIDTH-1:0] s_data,

    // commit applied this clock
    input                   update_valid,
    input [`CTC_SLOT_W-1:0] update_slot,
    input [`CTC_DESC_W-1:0] update_old_desc,

    // quad waiting for its descriptor
    output                   m_valid,
    input                    m_ready,
    output [`CTC_SLOT_W-1:0] m_slot,
    output [      WIDTH-1:0] m_data,
    output                   m_desc_valid,
    output [`CTC_DESC_W-1:0] m_desc
);

  localparam SLOT_W = `CTC_SLOT_W;
  localparam DESC_W = `CTC_DESC_W;

  // head entry, looked up
  reg head_valid_reg;
  reg [SLOT_W-1:0] head_slot_reg;
  reg [WIDTH-1:0] head_data_reg;
  reg head_held_reg;
  reg [DESC_W-1:0] head_desc_reg;

  // entry behind it
  reg spare_valid_reg;
  reg [SLOT_W-1:0] spare_slot_reg;
  reg [WIDTH-1:0] spare_data_reg;
  reg spare_held_reg;
  reg [DESC_W-1:0] spare_desc_reg;

  reg ready_reg;

  wire push = s_valid && ready_reg;
  wire out_free = m_ready || !head_valid_reg;

  // A quad already in this stage when a commit of its slot is applied was accepted before the
  // commit took effect, so it keeps the old descriptor that the broadcast carries. A quad pushed
  // in that clock was accepted at or after it and is left to the descriptor cache.
  wire head_take = update_valid && head_valid_reg && !head_held_reg &&
      (head_slot_reg == update_slot);
  wire spare_take = update_valid && spare_valid_reg && !spare_held_reg &&
      (spare_slot_reg == update_slot);

  // control
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg  <= 1'b0;
      head_held_reg   <= 1'b0;
      spare_valid_reg <= 1'b0;
      spare_held_reg  <= 1'b0;
      ready_reg       <= 1'b0;
    end else if (out_free) begin
      head_valid_reg  <= spare_valid_reg || push;
      head_held_reg   <= spare_valid_reg && (spare_held_reg || spare_take);
      spare_valid_reg <= 1'b0;
      spare_held_reg  <= 1'b0;
      ready_reg       <= 1'b1;
    end else begin
      head_held_reg <= head_held_reg || head_take;
      if (push) begin
        spare_valid_reg <= 1'b1;
        spare_held_reg  <= 1'b0;
        ready_reg       <= 1'b0;
      end else begin
        spare_held_reg <= spare_held_reg || spare_take;
        ready_reg      <= !spare_valid_reg;
      end
    end
  end

  // held descriptors
  always @(posedge clk) begin
    if (out_free) begin
      if (spare_take) begin
        head_desc_reg <= update_old_desc;
      end else if (spare_valid_reg) begin
        head_desc_reg <= spare_desc_reg;
      end
    end else if (head_take) begin
      head_desc_reg <= update_old_desc;
    end
    if (spare_take && !out_free) begin
      spare_desc_reg <= update_old_desc;
    end
  end

  // quads
  always @(posedge clk) begin
    if (out_free && (spare_valid_reg || push)) begin
      head_slot_reg <= spare_valid_reg ? spare_slot_reg : s_slot;
      head_data_reg <= spare_valid_reg ? spare_data_reg : s_data;
    end
    if (push && !out_free) begin
      spare_slot_reg <= s_slot;
      spare_data_reg <= s_data;
    end
  end

  assign s_ready = ready_reg;
  assign m_valid = head_valid_reg;
  assign m_slot = head_slot_reg;
  assign m_data = head_data_reg;
  assign m_desc_valid = head_held_reg || head_take;
  assign m_desc = head_held_reg ? head_desc_reg : update_old_desc;

endmodule
