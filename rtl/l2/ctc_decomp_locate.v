`include "ctc_defs.vh"

module ctc_decomp_locate (
    input  [`CTC_DECOMP_KIND_W-1:0] kind,
    input  [                   1:0] sector,
    input  [                   3:0] code,
    input  [                  15:0] widths,
    output [                   2:0] first_beat,
    output [                   2:0] last_beat,
    output                          error
);

  localparam WIDTH_FIELD_W = 4;
  localparam GROUP_BITS_W = 6;
  localparam UNITS_W = 8;
  localparam MAX_WIDTH = 8;
  localparam MAX_CODED = 7;

  // header widths
  wire [WIDTH_FIELD_W-1:0] width_0 = widths[0+:WIDTH_FIELD_W];
  wire [WIDTH_FIELD_W-1:0] width_1 = widths[4+:WIDTH_FIELD_W];
  wire [WIDTH_FIELD_W-1:0] width_2 = widths[8+:WIDTH_FIELD_W];
  wire [WIDTH_FIELD_W-1:0] width_3 = widths[12+:WIDTH_FIELD_W];

  wire wide = (width_0 > MAX_WIDTH) || (width_1 > MAX_WIDTH) || (width_2 > MAX_WIDTH) ||
      (width_3 > MAX_WIDTH);

  wire [GROUP_BITS_W-1:0] group_bits = {2'b00, width_0} + {2'b00, width_1} + {2'b00, width_2} +
      {2'b00, width_3};

  // group multiples
  wire [UNITS_W-1:0] group_1 = {2'b00, group_bits};
  wire [UNITS_W-1:0] group_2 = {1'b0, group_bits, 1'b0};
  wire [UNITS_W-1:0] group_3 = group_1 + group_2;
  wire [UNITS_W-1:0] group_4 = {group_bits, 2'b00};

  reg [UNITS_W-1:0] start_groups;
  reg [UNITS_W-1:0] end_groups;

  always @(*) begin
    case (sector)
      2'd0: begin
        start_groups = {UNITS_W{1'b0}};
        end_groups   = group_1;
      end
      2'd1: begin
        start_groups = group_1;
        end_groups   = group_2;
      end
      2'd2: begin
        start_groups = group_2;
        end_groups   = group_3;
      end
      default: begin
        start_groups = group_3;
        end_groups   = group_4;
      end
    endcase
  end

  // Positions are counted in 16-bit units. The header is 3 units and a sector
  // of 16 groups is W units, so sector s starts in unit 3 + s*W and ends in
  // unit 2 + (s+1)*W. A beat is 16 units, and only a tile without error is
  // below unit 128.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UNITS_W-1:0] start_units = start_groups + 8'd3;
  wire [UNITS_W-1:0] end_units = end_groups + 8'd2;
  /* verilator lint_on UNUSEDSIGNAL */

  // payload size against the code, 48 + 64*W > 256*code
  wire [UNITS_W:0] need_units = {1'b0, group_bits, 2'b00} + 9'd3;
  wire [UNITS_W:0] have_units = {1'b0, code, 4'b0000};
  wire too_long = need_units > have_units;

  wire coded = (kind == `CTC_DECOMP_CODED);
  wire raw = (kind == `CTC_DECOMP_RAW);
  wire bad_code = (code == 4'd0) || (code > MAX_CODED);

  assign error      = coded && (wide || bad_code || too_long);

  assign first_beat = (coded && !error) ? start_units[6:4] : raw ? {sector, 1'b0} : 3'd0;
  assign last_beat  = (coded && !error) ? end_units[6:4] : raw ? {sector, 1'b1} : 3'd0;

endmodule
