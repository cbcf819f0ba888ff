module ctc_dwrr_arb_chk #(
    parameter N         = 8,
    parameter IDX_W     = 3,
    parameter WEIGHT_W  = 4,
    parameter COST_W    = 4,
    parameter QUANTUM   = 8,
    parameter MAX_COST  = 8,
    parameter DEFICIT_W = 7
) (
    input                  clk,
    input                  rst_n,
    input [         N-1:0] req,
    input [N*WEIGHT_W-1:0] weight,
    input [  N*COST_W-1:0] cost,
    input                  advance,
    input [         N-1:0] grant,
    input [     IDX_W-1:0] grant_idx,
    input                  grant_valid,
    input [ DEFICIT_W-1:0] deficit    [N]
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
  assert property (advance |-> grant_valid);

  // the highest weight seen since reset bounds what a requester can hold, even after its weight drops.
  int peak_weight[N];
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
        wait_cost[i]   <= 0;
      end else begin
        if (weight_of(weight, i) > peak_weight[i]) peak_weight[i] <= weight_of(weight, i);
        if (!req[i] || (advance && grant[i])) begin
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

      always_comb begin
        bound = 0;
        for (int j = 0; j < N; j++) begin
          if (j != g) bound += QUANTUM * peak_weight[j] + MAX_COST - 1;
        end
      end

      // costs in range
      cost_range :
      assert property (req[g] |-> (int'(cost[g*COST_W+:COST_W]) >= 1) && (int'(cost[g*COST_W+:COST_W]) <= MAX_COST));

      // deficit never exceeds one quantum plus the largest carry
      deficit_limit :
      assert property (int'(deficit[g]) <= PER_VISIT_LIMIT);

      // a continuously eligible requester is served within one round
      progress_bound :
      assert property (wait_cost[g] <= bound);
    end
  endgenerate

endmodule

bind ctc_dwrr_arb ctc_dwrr_arb_chk #(
    .N        (N),
    .IDX_W    (IDX_W),
    .WEIGHT_W (WEIGHT_W),
    .COST_W   (COST_W),
    .QUANTUM  (QUANTUM),
    .MAX_COST (MAX_COST),
    .DEFICIT_W(DEFICIT_W)
) u_ctc_dwrr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .weight     (weight),
    .cost       (cost),
    .advance    (advance),
    .grant      (grant),
    .grant_idx  (grant_idx),
    .grant_valid(grant_valid),
    .deficit    (deficit_reg)
);
