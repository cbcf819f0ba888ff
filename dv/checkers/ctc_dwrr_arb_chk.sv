module ctc_dwrr_arb_chk #(
    parameter N        = 8,
    parameter IDX_W    = 3,
    parameter WEIGHT_W = 4,
    parameter COST_W   = 4,
    parameter QUANTUM  = 8,
    parameter MAX_COST = 8,
    parameter DEBT_MAX = 0,
    parameter SIGNED_W = 9
) (
    input                               clk,
    input                               rst_n,
    input              [         N-1:0] req,
    input              [N*WEIGHT_W-1:0] weight,
    input              [  N*COST_W-1:0] cost,
    input                               advance,
    input                               charge,
    input              [         N-1:0] charge_grant,
    input              [         N-1:0] debt_ok,
    input              [         N-1:0] grant,
    input              [     IDX_W-1:0] grant_idx,
    input                               grant_valid,
    input                               grant_paid,
    input logic signed [  SIGNED_W-1:0] deficit     [N]
);

  localparam int PER_VISIT_LIMIT = QUANTUM * ((1 << WEIGHT_W) - 1) + MAX_COST - 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic int weight_of(input logic [N*WEIGHT_W-1:0] vector, input int index);
    int value;
    value = int'(vector[index*WEIGHT_W+:WEIGHT_W]);
    return (value == 0) ? 1 : value;
  endfunction

  // grant shape
  grant_onehot :
  assert property (grant_valid |-> $onehot(grant));
  grant_none :
  assert property (!grant_valid |-> grant == '0);
  grant_requested :
  assert property ((grant & ~req) == '0);
  grant_index :
  assert property (grant_valid |-> grant[grant_idx]);
  valid_any_request :
  assert property (grant_valid == |req);
  advance_granted :
  assert property (advance |-> grant_valid && grant_paid);
  paid_valid :
  assert property (grant_paid |-> grant_valid);
  charge_single :
  assert property (charge |-> $onehot(charge_grant) && !advance);
  charge_within_debt :
  assert property (charge |-> (charge_grant & ~debt_ok) == '0);
  debt_unused :
  assert property (DEBT_MAX == 0 |-> !charge && grant_paid == grant_valid);

  // the highest weight seen since reset bounds what a requester can hold, even after its weight drops.
  int peak_weight[N];
  int peak_debt[N];
  int wait_cost[N];
  int granted_cost;

  always_comb begin
    granted_cost = 0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) granted_cost = int'(cost[i*COST_W+:COST_W]);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (!rst_n) begin
        peak_weight[i] <= 1;
        peak_debt[i]   <= 0;
        wait_cost[i]   <= 0;
      end else begin
        if (weight_of(weight, i) > peak_weight[i]) peak_weight[i] <= weight_of(weight, i);
        if (-int'(deficit[i]) > peak_debt[i]) peak_debt[i] <= -int'(deficit[i]);
        if (!req[i] || (advance && grant[i]) || (charge && charge_grant[i])) begin
          wait_cost[i] <= 0;
        end else if (advance) begin
          wait_cost[i] <= wait_cost[i] + granted_cost;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < N; g++) begin : g_requester
      int bound;

      // a requester in debt is visited once more per quantum it owes before it can pay again
      always_comb begin
        bound = 0;
        for (int j = 0; j < N; j++) begin
          if (j != g) bound += QUANTUM * peak_weight[j] + MAX_COST - 1;
        end
        bound = bound * (1 + (peak_debt[g] + QUANTUM - 1) / QUANTUM);
      end

      // costs in range
      cost_range :
      assert property (req[g] |-> (int'(cost[g*COST_W+:COST_W]) >= 1) && (int'(cost[g*COST_W+:COST_W]) <= MAX_COST));

      // deficit never exceeds one quantum plus the largest carry
      deficit_limit :
      assert property (int'(deficit[g]) <= PER_VISIT_LIMIT);
      debt_limit :
      assert property (int'(deficit[g]) >= -DEBT_MAX);
      deficit_follows_weight :
      assert property (int'(deficit[g]) <= QUANTUM * weight_of($past(weight), g) + MAX_COST - 1);

      // a continuously eligible requester is served within one round
      progress_bound :
      assert property (wait_cost[g] <= bound);
    end
  endgenerate

endmodule

bind ctc_dwrr_arb ctc_dwrr_arb_chk #(
    .N       (N),
    .IDX_W   (IDX_W),
    .WEIGHT_W(WEIGHT_W),
    .COST_W  (COST_W),
    .QUANTUM (QUANTUM),
    .MAX_COST(MAX_COST),
    .DEBT_MAX(DEBT_MAX),
    .SIGNED_W(SIGNED_W)
) u_ctc_dwrr_arb_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .req         (req),
    .weight      (weight),
    .cost        (cost),
    .advance     (advance),
    .charge      (charge),
    .charge_grant(charge_grant),
    .debt_ok     (debt_ok),
    .grant       (grant),
    .grant_idx   (grant_idx),
    .grant_valid (grant_valid),
    .grant_paid  (grant_paid),
    .deficit     (deficit_reg)
);
