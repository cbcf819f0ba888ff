`include "ctc_defs.vh"

module ctc_mem_port_bucket #(
    parameter COST_W = 4
) (
    input                        clk,
    input                        rst_n,
    input  [ `CTC_TB_RATE_W-1:0] rate,
    input  [`CTC_TB_DEPTH_W-1:0] depth,
    input  [         COST_W-1:0] cost,
    input  [         COST_W-1:0] charged_cost,
    input  [         COST_W-1:0] held_cost,
    input                        charge,
    output                       ok
);

  localparam FRACTION_W = 8;
  localparam LEVEL_W = `CTC_TB_DEPTH_W + FRACTION_W;
  localparam [`CTC_TB_RATE_W-1:0] FULL_RATE = 9'd256;
  localparam NEED_W = COST_W + FRACTION_W + 2;

  reg [LEVEL_W-1:0] level_reg;
  reg primed_reg;
  reg transparent_reg;
  reg ok_reg;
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
  wire refill = !primed_reg || transparent_reg;
  wire [LEVEL_W-1:0] charged_level = refill ? full[LEVEL_W-1:0] : spent_level;
  wire [LEVEL_W-1:0] held_level = refill ? full[LEVEL_W-1:0] : gained_level;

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
      level_reg  <= charge ? charged_level : held_level;
    end
  end

  // token check, a clock ahead
  // the check is formed for both outcomes of this clock against the head that each leaves, and the
  // charge only selects. Each outcome compares the level register with a threshold of a few bits, so no
  // sum of the level is in front of the compare. A charge never meets a level below the head's cost, but
  // a wrapped difference would read full, as the level update does.
  wire [NEED_W-1:0] rate_need = {{(NEED_W - `CTC_TB_RATE_W) {1'b0}}, rate};
  wire [NEED_W-1:0] spent_need = {{(NEED_W - COST_W - FRACTION_W) {1'b0}}, cost, {FRACTION_W{1'b0}}} -
      rate_need;
  wire [NEED_W-1:0] charged_need = {
    {(NEED_W - COST_W - FRACTION_W - 1) {1'b0}}, {1'b0, cost} + {1'b0, charged_cost}, {FRACTION_W{1'b0}}
  } - rate_need;
  wire [NEED_W-1:0] held_need = {{(NEED_W - COST_W - FRACTION_W) {1'b0}}, held_cost, {FRACTION_W{1'b0}}} -
      rate_need;
  wire spent_reached = spent_need[NEED_W-1] ||
      ({1'b0, level_reg} >= {{(LEVEL_W + 1 - NEED_W) {1'b0}}, spent_need});
  wire charged_reached = charged_need[NEED_W-1] ||
      ({1'b0, level_reg} >= {{(LEVEL_W + 1 - NEED_W) {1'b0}}, charged_need});
  wire held_reached = held_need[NEED_W-1] ||
      ({1'b0, level_reg} >= {{(LEVEL_W + 1 - NEED_W) {1'b0}}, held_need});
  wire charged_room = (depth >= {{(`CTC_TB_DEPTH_W - COST_W) {1'b0}}, charged_cost});
  wire held_room = (depth >= {{(`CTC_TB_DEPTH_W - COST_W) {1'b0}}, held_cost});
  wire charged_ok = charged_room && (refill || !spent_reached || charged_reached);
  wire held_ok = held_room && (refill || held_reached);

  always @(posedge clk) begin
    if (!rst_n) begin
      ok_reg <= 1'b0;
    end else begin
      ok_reg <= (rate == FULL_RATE) || (charge ? charged_ok : held_ok);
    end
  end

  assign ok = ok_reg;

endmodule
