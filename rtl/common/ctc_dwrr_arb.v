module ctc_dwrr_arb #(
    parameter N         = 8,
    parameter IDX_W     = 3,
    parameter WEIGHT_W  = 4,
    parameter COST_W    = 4,
    parameter QUANTUM   = 8,
    parameter MAX_COST  = 8,
    parameter DEFICIT_W = 7
) (
    input                       clk,
    input                       rst_n,
    input      [         N-1:0] req,
    input      [N*WEIGHT_W-1:0] weight,
    input      [  N*COST_W-1:0] cost,
    input                       advance,
    output reg [         N-1:0] grant,
    output reg [     IDX_W-1:0] grant_idx,
    output                      grant_valid
);

  localparam [31:0] LARGEST_DEFICIT = QUANTUM * ((1 << WEIGHT_W) - 1) + MAX_COST - 1;
  localparam [31:0] QUANTUM_WORD = QUANTUM;
  localparam [31:0] MAX_COST_WORD = MAX_COST;
  localparam [DEFICIT_W-1:0] QUANTUM_D = QUANTUM_WORD[DEFICIT_W-1:0];
  localparam [DEFICIT_W-1:0] MAX_COST_D = MAX_COST_WORD[DEFICIT_W-1:0];

  // elaboration checks
  generate
    if ((1 << IDX_W) < N) begin : g_idx_check
      ctc_dwrr_arb_index_too_narrow u_error ();
    end
    if (QUANTUM < MAX_COST) begin : g_quantum_check
      ctc_dwrr_arb_quantum_below_cost u_error ();
    end
    if (MAX_COST >= (1 << COST_W)) begin : g_cost_check
      ctc_dwrr_arb_cost_too_narrow u_error ();
    end
    if (LARGEST_DEFICIT >= (1 << DEFICIT_W)) begin : g_deficit_check
      ctc_dwrr_arb_deficit_too_narrow u_error ();
    end
  endgenerate

  reg [IDX_W-1:0] pointer_reg;
  reg [DEFICIT_W-1:0] deficit_reg[0:N-1];

  reg [N-1:0] afford;
  reg [DEFICIT_W-1:0] stay_value[0:N-1];
  reg [DEFICIT_W-1:0] arrive_value[0:N-1];
  reg [WEIGHT_W-1:0] weight_one;
  reg [DEFICIT_W-1:0] weight_wide;
  reg [DEFICIT_W-1:0] cost_one;
  reg [DEFICIT_W-1:0] credit;
  reg [N-1:0] pointer_onehot;
  reg [N-1:0] upper_mask;
  reg [N-1:0] upper_req;
  reg [N-1:0] pick_req;
  reg [N-1:0] next_grant;
  reg stay;
  integer i;

  // per requester credit
  // a requester gets a new quantum on arrival only when its deficit is below the largest cost, so one
  // that was left mid-visit (blocked, out of tokens) resumes with the credit it had and never hoards.
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      weight_one = weight[i*WEIGHT_W+:WEIGHT_W];
      if (weight_one == {WEIGHT_W{1'b0}}) begin
        weight_one = {{(WEIGHT_W - 1) {1'b0}}, 1'b1};
      end
      weight_wide = {DEFICIT_W{1'b0}};
      weight_wide[WEIGHT_W-1:0] = weight_one;
      cost_one = {DEFICIT_W{1'b0}};
      cost_one[COST_W-1:0] = cost[i*COST_W+:COST_W];
      credit = (deficit_reg[i] >= MAX_COST_D) ? deficit_reg[i] : deficit_reg[i] + weight_wide * QUANTUM_D;
      afford[i] = (deficit_reg[i] >= cost_one);
      stay_value[i] = deficit_reg[i] - cost_one;
      arrive_value[i] = credit - cost_one;
    end
  end

  // stay on the pointer while it can pay, else visit the next requester
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      pointer_onehot[i] = (i[IDX_W-1:0] == pointer_reg);
      upper_mask[i] = (i[IDX_W-1:0] > pointer_reg);
    end
    stay = |(pointer_onehot & req & afford);
    upper_req = req & upper_mask;
    pick_req = (|upper_req) ? upper_req : req;
    next_grant = pick_req & (~pick_req + 1'b1);
    grant = stay ? pointer_onehot : next_grant;
  end

  always @(*) begin
    grant_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_idx = grant_idx | i[IDX_W-1:0];
      end
    end
  end

  assign grant_valid = |req;

  // pointer and deficits
  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg <= {IDX_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        deficit_reg[i] <= {DEFICIT_W{1'b0}};
      end
    end else if (advance && grant_valid) begin
      pointer_reg <= grant_idx;
      for (i = 0; i < N; i = i + 1) begin
        if (grant[i]) begin
          deficit_reg[i] <= stay ? stay_value[i] : arrive_value[i];
        end
      end
    end
  end

endmodule
