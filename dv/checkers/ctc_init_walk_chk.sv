module ctc_init_walk_chk #(
    parameter ADDR_W = 7,
    parameter [ADDR_W-1:0] LAST = {ADDR_W{1'b1}}
) (
    input              clk,
    input              rst_n,
    input              busy,
    input              done,
    input [ADDR_W-1:0] addr
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // walk order
  starts_at_zero :
  assert property (!$past(rst_n) |-> busy && addr == '0);
  steps_by_one :
  assert property (busy && addr != LAST |=> busy && addr == $past(addr) + 1'b1);
  ends_after_last :
  assert property (busy && addr == LAST |=> done);
  busy_is_not_done :
  assert property (busy == !done);
  done_holds :
  assert property (done |=> done);

  walk_ended :
  cover property (busy ##1 done);

endmodule

bind ctc_init_walk ctc_init_walk_chk #(
    .ADDR_W(ADDR_W),
    .LAST  (LAST)
) u_ctc_init_walk_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .busy (busy),
    .done (done),
    .addr (addr)
);
