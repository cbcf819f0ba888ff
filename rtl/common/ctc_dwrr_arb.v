module ctc_dwrr_arb #(
    parameter N         = 8,
    parameter IDX_W     = 3,
    parameter WEIGHT_W  = 4,
    parameter COST_W    = 4,
    parameter QUANTUM   = 8,
    parameter MAX_COST  = 8,
    parameter DEFICIT_W = 7,
    parameter DEBT_MAX  = 0,
    parameter DEBT_W    = 1
) (
    input                       clk,
    input                       rst_n,
    input      [         N-1:0] req,
    input      [N*WEIGHT_W-1:0] weight,
    input      [  N*COST_W-1:0] cost,
    input                       advance,
    input                       charge,
    input      [         N-1:0] charge_grant,
    input      [  N*DEBT_W-1:0] debt_limit,
    output reg [         N-1:0] grant,
    output reg [     IDX_W-1:0] grant_idx,
    output                      grant_valid,
    output                      grant_paid,
    output reg [         N-1:0] debt_ok
);

  localparam SIGNED_W = ((DEFICIT_W > DEBT_W) ? DEFICIT_W : DEBT_W) + 2;
  localparam [31:0] LARGEST_DEFICIT = QUANTUM * ((1 << WEIGHT_W) - 1) + MAX_COST - 1;
  localparam signed [SIGNED_W-1:0] QUANTUM_S = QUANTUM;
  localparam signed [SIGNED_W-1:0] MAX_COST_S = MAX_COST;
  localparam signed [SIGNED_W-1:0] ZERO_S = 0;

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
    if (DEBT_MAX >= (1 << DEBT_W)) begin : g_debt_check
      ctc_dwrr_arb_debt_too_narrow u_error ();
    end
  endgenerate

  reg [IDX_W-1:0] pointer_reg;
  reg signed [SIGNED_W-1:0] deficit_reg[0:N-1];

  reg [N-1:0] afford;
  reg [N-1:0] arrive_afford;
  reg signed [SIGNED_W-1:0] credit[0:N-1];
  reg signed [SIGNED_W-1:0] cost_value[0:N-1];
  reg signed [SIGNED_W-1:0] stay_value[0:N-1];
  reg signed [SIGNED_W-1:0] arrive_value[0:N-1];
  reg signed [SIGNED_W-1:0] repaid_value[0:N-1];
  reg signed [SIGNED_W-1:0] charged_stay[0:N-1];
  reg signed [SIGNED_W-1:0] charged_arrive[0:N-1];
  reg signed [SIGNED_W-1:0] charged_repaid[0:N-1];
  reg signed [SIGNED_W-1:0] ceiling[0:N-1];
  reg signed [SIGNED_W-1:0] deficit[0:N-1];
  reg [WEIGHT_W-1:0] weight_one;
  reg signed [SIGNED_W-1:0] quantum;
  reg signed [SIGNED_W-1:0] limit_one;
  reg signed [SIGNED_W-1:0] refilled;
  reg signed [SIGNED_W-1:0] register_room;
  reg signed [SIGNED_W-1:0] ceiling_room;
  reg [N-1:0] pointer_onehot;
  reg [N-1:0] upper_mask;
  reg [N-1:0] lower_mask;
  reg [N-1:0] skipped;
  reg [N-1:0] upper_req;
  reg [N-1:0] pick_req;
  reg [N-1:0] next_grant;
  reg [IDX_W-1:0] next_idx;
  reg stay;
  integer i;

  // per requester credit
  // A credit carried past a weight decrease is cut to the new weight's quantum plus the largest
  // carry from the clock the new weight arrives, so the other requesters' bound follows it at once.
  // a requester gets a new quantum on arrival only when its deficit is below the largest cost, so one
  // that was left mid-visit (blocked, out of tokens) resumes with the credit it had and never hoards.
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      weight_one = weight[i*WEIGHT_W+:WEIGHT_W];
      if (weight_one == {WEIGHT_W{1'b0}}) begin
        weight_one = {{(WEIGHT_W - 1) {1'b0}}, 1'b1};
      end
      quantum = {SIGNED_W{1'b0}};
      quantum[WEIGHT_W-1:0] = weight_one;
      quantum = quantum * QUANTUM_S;
      cost_value[i] = {SIGNED_W{1'b0}};
      cost_value[i][COST_W-1:0] = cost[i*COST_W+:COST_W];
      limit_one = {SIGNED_W{1'b0}};
      limit_one[DEBT_W-1:0] = debt_limit[i*DEBT_W+:DEBT_W];
      ceiling[i] = quantum + MAX_COST_S - 1;
      deficit[i] = (deficit_reg[i] > ceiling[i]) ? ceiling[i] : deficit_reg[i];
      refilled = deficit[i] + quantum;
      credit[i] = (deficit[i] >= MAX_COST_S) ? deficit[i] : refilled;
      stay_value[i] = deficit[i] - cost_value[i];
      arrive_value[i] = credit[i] - cost_value[i];
      repaid_value[i] = (refilled > ZERO_S) ? ZERO_S : refilled;
      charged_stay[i] = stay_value[i] - cost_value[i];
      charged_arrive[i] = arrive_value[i] - cost_value[i];
      charged_repaid[i] = repaid_value[i] - cost_value[i];

      // the tests compare the register and the ceiling apart, so the clamp is not in front of the
      // grant. The ceiling is never below MAX_COST, so a register below MAX_COST is the clamped value.
      afford[i] = (deficit_reg[i] >= cost_value[i]) && (ceiling[i] >= cost_value[i]);
      if (deficit_reg[i] >= MAX_COST_S) begin
        arrive_afford[i] = afford[i];
      end else begin
        arrive_afford[i] = (deficit_reg[i] + quantum >= cost_value[i]);
      end
      // the debt test adds to the register and to the ceiling apart and selects after the sums, which
      // wraps exactly as the sum of the clamped value does
      register_room = deficit_reg[i] - cost_value[i] + limit_one;
      ceiling_room = ceiling[i] - cost_value[i] + limit_one;
      debt_ok[i] = ((deficit_reg[i] > ceiling[i]) ? ceiling_room : register_room) >= ZERO_S;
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
    next_idx  = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_idx = grant_idx | i[IDX_W-1:0];
      end
      if (next_grant[i]) begin
        next_idx = next_idx | i[IDX_W-1:0];
      end
    end
  end

  // requesters passed over on the way to the next one, circularly after the pointer
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      lower_mask[i] = (i[IDX_W-1:0] < next_idx);
    end
    if (next_idx > pointer_reg) begin
      skipped = upper_mask & lower_mask;
    end else begin
      skipped = upper_mask | lower_mask;
    end
  end

  assign grant_valid = |req;

  // an arrival that cannot pay for its head even with a new quantum is a visit without a grant. It
  // only repays debt left by charges from outside the round.
  wire arrival = grant_valid && !stay;
  wire repay_visit = arrival && !(|(next_grant & arrive_afford));
  wire moved = (advance && arrival) || repay_visit;

  assign grant_paid = grant_valid && !repay_visit;

  // pointer and deficits
  // a requester that is passed over while idle gets its quantum toward any debt, never beyond zero.
  reg signed [SIGNED_W-1:0] deficit_next[0:N-1];

  // a charge is formed ahead on every outcome and only selected
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      if (charge && charge_grant[i]) begin
        deficit_next[i] = stay_value[i];
        if (grant[i] && advance) begin
          deficit_next[i] = stay ? charged_stay[i] : charged_arrive[i];
        end else if (grant[i] && repay_visit) begin
          deficit_next[i] = arrive_value[i];
        end else if (moved && skipped[i] && (deficit_reg[i] < ZERO_S)) begin
          deficit_next[i] = charged_repaid[i];
        end
      end else begin
        deficit_next[i] = deficit[i];
        if (grant[i] && advance) begin
          deficit_next[i] = stay ? stay_value[i] : arrive_value[i];
        end else if (grant[i] && repay_visit) begin
          deficit_next[i] = credit[i];
        end else if (moved && skipped[i] && (deficit_reg[i] < ZERO_S)) begin
          deficit_next[i] = repaid_value[i];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg <= {IDX_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        deficit_reg[i] <= {SIGNED_W{1'b0}};
      end
    end else begin
      if (moved) begin
        pointer_reg <= grant_idx;
      end
      for (i = 0; i < N; i = i + 1) begin
        deficit_reg[i] <= deficit_next[i];
      end
    end
  end

endmodule
