`include "ctc_defs.vh"

module ctc_mem_port_bucket #(
    parameter COST_W = 4
) (
    input                        clk,
    input                        rst_n,
    input  [ `CTC_TB_RATE_W-1:0] rate,
    input  [`CTC_TB_DEPTH_W-1:0] depth,
    input  [         COST_W-1:0] cost,
    input                        charge,
    output                       ok
);

  localparam FRACTION_W = 8;
  localparam LEVEL_W = `CTC_TB_DEPTH_W + FRACTION_W;
  localparam [`CTC_TB_RATE_W-1:0] FULL_RATE = 9'd256;

  reg [LEVEL_W-1:0] level_reg;
  reg primed_reg;
  reg transparent_reg;
  wire [LEVEL_W:0] full = {1'b0, depth, {FRACTION_W{1'b0}}};
  wire [LEVEL_W:0] rate_wide = {{(LEVEL_W + 1 - `CTC_TB_RATE_W) {1'b0}}, rate};
  wire [LEVEL_W:0] cost_wide = {
    {(LEVEL_W + 1 - COST_W - FRACTION_W) {1'b0}}, cost, {FRACTION_W{1'b0}}
  };

  // both outcomes are formed before the grant is known, the charge only selects
  wire [LEVEL_W:0] gained = {1'b0, level_reg} + rate_wide;
  wire [LEVEL_W:0] spent = gained - cost_wide;
  wire [LEVEL_W-1:0] gained_level = (gained > full) ? full[LEVEL_W-1:0] : gained[LEVEL_W-1:0];
  wire [LEVEL_W-1:0] spent_level = (spent > full) ? full[LEVEL_W-1:0] : spent[LEVEL_W-1:0];

  // the level reads empty in the first clock after reset and is loaded full in the next, because the
  // depth is a configuration input that is itself only valid once reset has been seen.
  // a full rate is registered to keep the rate input off the issue path, so a TB_RATE write reaches the
  // bucket a clock later
  always @(posedge clk) begin
    if (!rst_n) begin
      transparent_reg <= 1'b0;
    end else begin
      transparent_reg <= (rate == FULL_RATE);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg  <= {LEVEL_W{1'b0}};
      primed_reg <= 1'b0;
    end else begin
      primed_reg <= 1'b1;
      if (!primed_reg || transparent_reg) begin
        level_reg <= full[LEVEL_W-1:0];
      end else if (charge) begin
        level_reg <= spent_level;
      end else begin
        level_reg <= gained_level;
      end
    end
  end

  assign ok = transparent_reg || (level_reg[LEVEL_W-1:FRACTION_W] >= {{(`CTC_TB_DEPTH_W - COST_W) {1'b0}}, cost});

endmodule
