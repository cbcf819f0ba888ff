`include "ctc_defs.vh"

module ctc_scrubber_chk #(
    parameter NUM_L1      = `CTC_NUM_L1,
    parameter NUM_SLICE   = `CTC_NUM_SLICE,
    parameter VER_W       = `CTC_VER_W,
    parameter SLOT_IDX_W  = 10,
    parameter SWEEP_STEPS = `CTC_SWEEP_STEPS,
    parameter PASS_BOUND  = 5128,
    parameter HOLD_BOUND  = 10264
) (
    input                          clk,
    input                          rst_n,
    input                          init_done,
    input                          enable,
    input                          pending_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // slot bits above NUM_SLOT are unused at reduced sizes
    input [       `CTC_SLOT_W-1:0] pending_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input [             VER_W-1:0] pending_version,
    input                          commit_hold,
    input                          commit_done,
    input                          epoch,
    input [          NUM_L1*2-1:0] epoch_pending,
    input [            NUM_L1-1:0] m_l1_sweep_valid,
    input [            NUM_L1-1:0] s_l1_sweep_rsp_valid,
    input [            NUM_L1-1:0] s_l1_sweep_rsp_tag_valid,
    input [NUM_L1*`CTC_SLOT_W-1:0] s_l1_sweep_rsp_slot,
    input [      NUM_L1*VER_W-1:0] s_l1_sweep_rsp_version,
    input [            NUM_L1-1:0] m_l1_inv_valid,
    input [       `CTC_SLOT_W-1:0] m_l1_inv_slot,
    input [             VER_W-1:0] m_l1_inv_version,
    input [         NUM_SLICE-1:0] m_slice_sweep_valid,
    input [         NUM_SLICE-1:0] s_slice_sweep_ready,
    input [`CTC_SWEEP_INDEX_W-1:0] m_slice_sweep_index,
    input [                   1:0] check_state,
    input [                   1:0] phase,
    input [`CTC_SWEEP_INDEX_W-1:0] index,
    input                          walk_go,
    input                          op_walk,
    input                          op_check,
    input                          full_rate,
    input                          commit_wait,
    input                          op_commit,
    input                          op_sweep,
    input                          op_tag_valid,
    input [        SLOT_IDX_W-1:0] op_slot,
    input [             VER_W-1:0] op_version,
    input                          record_used,
    input [             VER_W-1:0] record_current,
    input [             VER_W-1:0] record_oldest,
    input [             VER_W-1:0] held_oldest,
    input [             VER_W-1:0] held_current
);

  localparam SLOT_W = `CTC_SLOT_W;
  localparam [1:0] CHECK_HELD = 2'd2;
  localparam [1:0] CHECK_CLEAR = 2'd3;
  localparam [1:0] PHASE_WALK = 2'd0;
  localparam [1:0] PHASE_SWEEP = 2'd1;
  localparam [1:0] PHASE_GAP = 2'd2;
  localparam [1:0] CHECK_IDLE = 2'd0;
  localparam [1:0] CHECK_READ = 2'd1;
  localparam [31:0] STEP_COUNT_WORD = SWEEP_STEPS;
  localparam [`CTC_SWEEP_INDEX_W-1:0] STEP_END = STEP_COUNT_WORD[`CTC_SWEEP_INDEX_W-1:0];

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function in_interval;
    input [VER_W-1:0] version;
    input [VER_W-1:0] oldest;
    input [VER_W-1:0] current;
    reg [VER_W-1:0] distance;
    reg [VER_W-1:0] span;
    begin
      distance = version - oldest;
      span = current - oldest;
      in_interval = distance <= span;
    end
  endfunction

  wire commit_held = pending_valid && commit_hold;
  wire held_aliases = (pending_version != held_current) && in_interval(
      pending_version, held_oldest, held_current
  );
  wire held_closed = (held_oldest == held_current);

  // A slice refuses a step in at most one clock in which it does not install, so every later
  // clock of a refused step is an install clock and is left out of the pass and hold counts.
  wire slice_stalled = |(m_slice_sweep_valid & ~s_slice_sweep_ready);
  reg slice_stalled_last_reg;
  wire install_stall = slice_stalled && slice_stalled_last_reg;

  reg [NUM_L1-1:0] old_pending;
  integer k;
  always @(*) begin
    for (k = 0; k < NUM_L1; k = k + 1) begin
      old_pending[k] = epoch ? epoch_pending[k*2] : epoch_pending[k*2+1];
    end
  end

  // checker state
  reg [1:0] out_of_reset_reg;
  reg [15:0] hold_count_reg;
  reg [15:0] pass_count_reg;
  reg pass_full_reg;
  reg [1:0] phase_last_reg;
  reg [3:0] slice_age_reg;
  reg progress_valid_reg;
  reg [SLOT_IDX_W-1:0] progress_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_reg       <= 2'b00;
      hold_count_reg         <= 16'd0;
      pass_count_reg         <= 16'd0;
      pass_full_reg          <= 1'b0;
      phase_last_reg         <= PHASE_WALK;
      slice_age_reg          <= 4'd15;
      progress_valid_reg     <= 1'b0;
      slice_stalled_last_reg <= 1'b0;
    end else begin
      out_of_reset_reg <= {out_of_reset_reg[0], 1'b1};
      slice_stalled_last_reg <= slice_stalled;

      if (!commit_held) begin
        hold_count_reg <= 16'd0;
      end else if ((old_pending == {NUM_L1{1'b0}}) && !install_stall) begin
        hold_count_reg <= hold_count_reg + 16'd1;
      end

      // a pass runs from the clock its walk phase begins
      phase_last_reg <= phase;
      if ((phase == PHASE_WALK) && (phase_last_reg != PHASE_WALK)) begin
        pass_count_reg <= 16'd1;
        pass_full_reg  <= full_rate;
      end else begin
        if ((pass_count_reg != 16'hFFFF) && !install_stall) begin
          pass_count_reg <= pass_count_reg + 16'd1;
        end
        pass_full_reg <= pass_full_reg && full_rate;
      end

      if (|(m_slice_sweep_valid & s_slice_sweep_ready)) begin
        slice_age_reg <= 4'd0;
      end else if (slice_age_reg != 4'd15) begin
        slice_age_reg <= slice_age_reg + 4'd1;
      end

      if (pending_valid) begin
        progress_valid_reg <= 1'b1;
        progress_slot_reg  <= pending_slot[SLOT_IDX_W-1:0];
      end else if (op_commit) begin
        progress_valid_reg <= 1'b0;
      end
    end
  end

  // sweep handshakes
  genvar p;
  generate
    for (p = 0; p < NUM_SLICE; p = p + 1) begin : g_slice
      slice_valid_held :
      assert property (m_slice_sweep_valid[p] && !s_slice_sweep_ready[p] |=>
                       m_slice_sweep_valid[p]);
    end
  endgenerate

  slice_index_stable :
  assert property ((|(m_slice_sweep_valid & ~s_slice_sweep_ready)) |=> $stable(
      m_slice_sweep_index
  ));
  l1_sweep_one :
  assert property ($onehot0(m_l1_sweep_valid));
  l1_answer_next_clock :
  assert property (out_of_reset_reg[0] |-> s_l1_sweep_rsp_valid == $past(m_l1_sweep_valid));
  l1_inv_one :
  assert property ($onehot0(m_l1_inv_valid));

  generate
    for (p = 0; p < NUM_L1; p = p + 1) begin : g_l1
      l1_inv_matches_answer :
      assert property (m_l1_inv_valid[p] && out_of_reset_reg[1] |-> $past(
          s_l1_sweep_rsp_valid[p] && s_l1_sweep_rsp_tag_valid[p], 2
      ) && ($past(
          s_l1_sweep_rsp_slot[p*SLOT_W+:SLOT_W], 2
      ) == m_l1_inv_slot) && ($past(
          s_l1_sweep_rsp_version[p*VER_W+:VER_W], 2
      ) == m_l1_inv_version));
    end
  endgenerate

  // pass and record port invariants, the concurrent forms of the formal helpers
  phase_known :
  assert property (phase != 2'd3);
  gap_index :
  assert property (phase == PHASE_GAP |-> index == STEP_END);
  one_operation :
  assert property ($onehot0({op_walk, op_commit, op_check, op_sweep}));
  walk_in_order :
  assert property (op_walk |-> ((phase == PHASE_WALK) && (index != '0) &&
                                (op_slot == SLOT_IDX_W'(index - 1'b1))) ||
                       ((phase == PHASE_SWEEP) && (index == '0) && (op_slot == '1)));
  walk_drained :
  assert property (phase == PHASE_WALK |-> (m_slice_sweep_valid == '0) &&
                   (m_l1_sweep_valid == '0) && (s_l1_sweep_rsp_valid == '0) && !op_sweep);
  offer_latest :
  assert property ((m_slice_sweep_valid != '0) |-> (m_slice_sweep_index == index - 1'b1) &&
                   (phase != PHASE_WALK));
  check_reading :
  assert property (check_state == CHECK_READ |-> pending_valid && op_check &&
                   (op_slot == pending_slot[SLOT_IDX_W-1:0]) && (op_version == pending_version));
  // two l1 answers and one waiting commit record can go ahead of the check
  check_waits_three :
  assert property ((pending_valid && (check_state == CHECK_IDLE) && init_done && enable) [* 4] |=>
                   check_state != CHECK_IDLE);
  no_commit_in_check :
  assert property (pending_valid && (check_state != CHECK_IDLE) |-> !commit_wait && !op_commit);

  // nothing swept or held before the records are cleared
  init_quiet :
  assert property (!init_done |-> (m_slice_sweep_valid == '0) && (m_l1_sweep_valid == '0));

  // a walk step comes at least 8 clocks after the last slice step was taken
  walk_after_gap :
  assert property (walk_go |-> slice_age_reg >= 4'd7);

  // a write is committed only once checked and found clear
  commit_only_clear :
  assert property (pending_valid && !commit_hold |-> check_state == CHECK_CLEAR);
  release_when_closed :
  assert property (out_of_reset_reg[0] && $past(
      check_state == CHECK_HELD
  ) && (check_state == CHECK_CLEAR) |-> $past(
      held_closed && (old_pending == {NUM_L1{1'b0}})
  ));
  held_only_aliasing :
  assert property (out_of_reset_reg[0] && $rose(check_state == CHECK_HELD) |-> held_aliases);
  epoch_flips_on_hold :
  assert property (out_of_reset_reg[0] && $changed(epoch) |-> check_state == CHECK_HELD);
  commit_single :
  assert property (commit_done |-> !commit_wait);

  // The l1s apply a commit in the clock after done and look it up from the clock after that.
  // The commit record is written no earlier, and a read in its write clock is forwarded.
  commit_not_before_l1 :
  assert property (commit_done |-> !op_commit);
  commit_not_before_l1_lookup :
  assert property (commit_done |=> !op_commit);

  // resident l1 versions lie between the oldest and the current version
  resident_in_interval :
  assert property (op_sweep && op_tag_valid &&
                   !(progress_valid_reg && (progress_slot_reg == op_slot)) |->
                   record_used && in_interval(
      op_version, record_oldest, record_current
  ));

  // Every slice takes each index of a pass once and in order before the next walk, so the
  // oldest version moves only behind a complete sweep of the L2 lines.
  wire pass_begins = (phase == PHASE_WALK) && (phase_last_reg != PHASE_WALK);

  generate
    for (p = 0; p < NUM_SLICE; p = p + 1) begin : g_pass
      reg [15:0] steps_taken_reg;
      wire step_take = m_slice_sweep_valid[p] && s_slice_sweep_ready[p];

      always @(posedge clk) begin
        if (!rst_n || pass_begins) begin
          steps_taken_reg <= 16'd0;
        end else if (step_take) begin
          steps_taken_reg <= steps_taken_reg + 16'd1;
        end
      end

      sweep_step_in_order :
      assert property (step_take |-> 16'(m_slice_sweep_index) == steps_taken_reg);
      sweep_pass_complete :
      assert property (pass_begins |-> steps_taken_reg == SWEEP_STEPS[15:0]);
    end
  endgenerate

  // bounds at full rate
  pass_bound :
  assert property (pass_full_reg |-> pass_count_reg <= PASS_BOUND[15:0]);
  hold_bound :
  assert property (hold_count_reg <= HOLD_BOUND[15:0]);


  // cover points
  write_held :
  cover property ($rose(check_state == CHECK_HELD));
  held_write_released :
  cover property ($past(check_state == CHECK_HELD) && (check_state == CHECK_CLEAR));
  l1_line_invalidated :
  cover property (|m_l1_inv_valid);
  reset_in_pass :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && $past(
      rst_n
  ) && $past(
      |m_slice_sweep_valid
  ));
  reset_while_held :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && $past(rst_n) && $past(commit_held));

endmodule

bind ctc_scrubber ctc_scrubber_chk #(
    .NUM_L1     (NUM_L1),
    .NUM_SLICE  (NUM_SLICE),
    .VER_W      (VER_W),
    .SLOT_IDX_W (SLOT_IDX_W),
    .SWEEP_STEPS(SWEEP_STEPS)
) u_ctc_scrubber_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .init_done               (init_done),
    .enable                  (enable),
    .pending_valid           (pending_valid),
    .pending_slot            (pending_slot),
    .pending_version         (pending_version),
    .commit_hold             (commit_hold),
    .commit_done             (commit_done),
    .epoch                   (epoch),
    .epoch_pending           (epoch_pending),
    .m_l1_sweep_valid        (m_l1_sweep_valid),
    .s_l1_sweep_rsp_valid    (s_l1_sweep_rsp_valid),
    .s_l1_sweep_rsp_tag_valid(s_l1_sweep_rsp_tag_valid),
    .s_l1_sweep_rsp_slot     (s_l1_sweep_rsp_slot),
    .s_l1_sweep_rsp_version  (s_l1_sweep_rsp_version),
    .m_l1_inv_valid          (m_l1_inv_valid),
    .m_l1_inv_slot           (m_l1_inv_slot),
    .m_l1_inv_version        (m_l1_inv_version),
    .m_slice_sweep_valid     (m_slice_sweep_valid),
    .s_slice_sweep_ready     (s_slice_sweep_ready),
    .m_slice_sweep_index     (m_slice_sweep_index),
    .check_state             (check_reg),
    .phase                   (phase_reg),
    .index                   (index_reg),
    .walk_go                 (walk_go),
    .op_walk                 (op_walk_reg),
    .op_check                (op_check_reg),
    .full_rate               (full_rate),
    .commit_wait             (commit_wait_reg),
    .op_commit               (op_commit_reg),
    .op_sweep                (op_sweep_reg),
    .op_tag_valid            (op_tag_valid_reg),
    .op_slot                 (op_slot_reg),
    .op_version              (op_version_reg),
    .record_used             (record_used),
    .record_current          (record_current),
    .record_oldest           (record_oldest),
    .held_oldest             (held_oldest_reg),
    .held_current            (held_current_reg)
);
