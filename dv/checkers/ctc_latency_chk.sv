module ctc_latency_chk (
    input       clk,
    input       rst_n,
    input       init_done,
    input       enable,
    input       pending_valid,
    input       commit_hold,
    input [1:0] check_state
);

  localparam [1:0] CHECK_HELD = 2'd2;
  localparam [2:0] CHECK_FIRST = 3'd2;
  localparam [2:0] CHECK_LAST = 3'd5;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // clocks since the version write was shown
  reg [2:0] shown_reg;

  always @(posedge clk) begin
    if (!rst_n || !pending_valid || !init_done || !enable) begin
      shown_reg <= 3'd0;
    end else if (shown_reg != 3'd7) begin
      shown_reg <= shown_reg + 3'd1;
    end
  end

  // the check of a version write takes two to five clocks
  check_not_before_two :
  assert property (pending_valid && init_done && enable && (shown_reg < CHECK_FIRST) |-> commit_hold);
  check_within_five :
  assert property (pending_valid && (shown_reg >= CHECK_LAST) && (check_state != CHECK_HELD) |->
                   !commit_hold);

endmodule

bind ctc_scrubber ctc_latency_chk u_ctc_latency_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .enable       (enable),
    .pending_valid(pending_valid),
    .commit_hold  (commit_hold),
    .check_state  (check_reg)
);
