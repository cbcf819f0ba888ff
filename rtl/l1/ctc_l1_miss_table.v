`include "ctc_defs.vh"

module ctc_l1_miss_table (
    input clk,
    input rst_n,

    // allocation at the tag stage
    input                       alloc_valid,
    output                      free_valid,
    output [`CTC_MISS_ID_W-1:0] free_id,
    input                       epoch,

    // release when the fill has been written
    input                      release_valid,
    input [`CTC_MISS_ID_W-1:0] release_id,

    output [1:0] epoch_pending
);

  localparam ENTRIES = `CTC_L1_MISSES;
  localparam ID_W = `CTC_MISS_ID_W;

  reg [ENTRIES-1:0] busy_reg;
  reg [ENTRIES-1:0] epoch_reg;
  reg [ID_W-1:0] first_free;
  integer entry;

  // lowest free entry
  always @(*) begin
    first_free = {ID_W{1'b0}};
    for (entry = ENTRIES - 1; entry >= 0; entry = entry - 1) begin
      if (!busy_reg[entry]) begin
        first_free = entry[ID_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= {ENTRIES{1'b0}};
      epoch_reg <= {ENTRIES{1'b0}};
    end else begin
      if (alloc_valid) begin
        busy_reg[first_free]  <= 1'b1;
        epoch_reg[first_free] <= epoch;
      end
      if (release_valid) begin
        busy_reg[release_id] <= 1'b0;
      end
    end
  end

  assign free_valid = !(&busy_reg);
  assign free_id = first_free;
  assign epoch_pending[0] = |(busy_reg & ~epoch_reg);
  assign epoch_pending[1] = |(busy_reg & epoch_reg);

endmodule
