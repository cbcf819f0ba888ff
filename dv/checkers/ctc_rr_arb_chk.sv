module ctc_rr_arb_chk #(
    parameter N     = 4,
    parameter IDX_W = 2
) (
    input             clk,
    input             rst_n,
    input [    N-1:0] req,
    input             advance,
    input [    N-1:0] grant,
    input [IDX_W-1:0] grant_idx,
    input             grant_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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

  // only a real grant is taken
  advance_granted :
  assert property (advance |-> grant_valid);

endmodule

bind ctc_rr_arb ctc_rr_arb_chk #(
    .N    (N),
    .IDX_W(IDX_W)
) u_ctc_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_idx  (grant_idx),
    .grant_valid(grant_valid)
);
