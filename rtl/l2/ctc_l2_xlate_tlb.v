`include "ctc_defs.vh"

module ctc_l2_xlate_tlb #(
    parameter NUM_CTX = `CTC_NUM_CTX,
    parameter WAYS    = 8,
    parameter WAY_W   = 3,
    parameter VPN_W   = 24,
    parameter PAGE_W  = 24
) (
    input                   clk,
    input                   rst_n,
    input  [`CTC_CTX_W-1:0] look_ctx,
    input  [     VPN_W-1:0] look_vpn,
    output                  look_hit,
    output [    PAGE_W-1:0] look_page,
    output [      WAYS-1:0] look_way,
    input                   inst_valid,
    input  [`CTC_CTX_W-1:0] inst_ctx,
    input  [     VPN_W-1:0] inst_vpn,
    input  [    PAGE_W-1:0] inst_page,
    output [     WAY_W-1:0] inst_way,
    input                   inval_valid,
    input  [   NUM_CTX-1:0] inval_mask
);

  localparam SETS = NUM_CTX * WAYS;
  localparam [31:0] LAST_WAY_WORD = WAYS - 1;
  localparam [WAY_W-1:0] LAST_WAY = LAST_WAY_WORD[WAY_W-1:0];

  generate
    if ((1 << WAY_W) < WAYS) begin : g_way_check
      ctc_l2_xlate_tlb_way_too_narrow u_error ();
    end
  endgenerate

  reg [SETS-1:0] valid_reg;
  reg [VPN_W-1:0] vpn_reg[0:SETS-1];
  reg [PAGE_W-1:0] page_reg[0:SETS-1];
  reg [WAY_W-1:0] victim_reg[0:NUM_CTX-1];
  integer c;
  integer w;

  // lookup in the ways of one context
  reg [WAYS-1:0] hit_way;
  reg [PAGE_W-1:0] hit_page;

  always @(*) begin
    hit_way  = {WAYS{1'b0}};
    hit_page = {PAGE_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      hit_way[w] = valid_reg[look_ctx*WAYS+w] && (vpn_reg[look_ctx*WAYS+w] == look_vpn);
      hit_page   = hit_page | ({PAGE_W{hit_way[w]}} & page_reg[look_ctx*WAYS+w]);
    end
  end

  assign look_hit  = |hit_way;
  assign look_page = hit_page;
  assign look_way  = hit_way;

  // valid bits
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SETS{1'b0}};
    end else begin
      if (inst_valid) begin
        valid_reg[inst_ctx*WAYS+victim_reg[inst_ctx]] <= 1'b1;
      end
      if (inval_valid) begin
        for (c = 0; c < NUM_CTX; c = c + 1) begin
          if (inval_mask[c]) begin
            valid_reg[c*WAYS+:WAYS] <= {WAYS{1'b0}};
          end
        end
      end
    end
  end

  // round-robin victim per context
  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        victim_reg[c] <= {WAY_W{1'b0}};
      end
    end else if (inst_valid) begin
      victim_reg[inst_ctx] <= (victim_reg[inst_ctx] == LAST_WAY) ? {WAY_W{1'b0}} :
          victim_reg[inst_ctx] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (inst_valid) begin
      vpn_reg[inst_ctx*WAYS+victim_reg[inst_ctx]]  <= inst_vpn;
      page_reg[inst_ctx*WAYS+victim_reg[inst_ctx]] <= inst_page;
    end
  end

  assign inst_way = victim_reg[inst_ctx];

endmodule
