`include "ctc_defs.vh"

module ctc_scrubber_props #(
    parameter HOLD_LIMIT = 38
) (
    input logic       clk,
    input logic       rst_n,
    input logic [8:0] cfg_scrub_rate,
    input logic       write_start,
    input logic       write_silent,
    input logic [1:0] write_slot,
    input logic [2:0] write_version,
    input logic [3:0] l1_alloc,
    input logic       l1_alloc_old,
    input logic [3:0] l1_evict,
    input logic [3:0] l2_install,
    input logic [3:0] l2_evict,
    input logic       miss_alloc,
    input logic [1:0] miss_return,
    input logic       slice_ready_free
);

  localparam SLOTS = 4;
  localparam VER_W = 3;
  localparam SLOT_W = `CTC_SLOT_W;
  localparam LINE_W = `CTC_L1_LINE_IDX_W;
  localparam GAP_CLOCKS = 3;

  localparam [1:0] WRITE_IDLE = 2'd0;
  localparam [1:0] WRITE_PENDING = 2'd1;
  localparam [1:0] WRITE_APPLIED = 2'd2;

  function automatic logic in_interval(input logic [VER_W-1:0] version,
                                       input logic [VER_W-1:0] oldest,
                                       input logic [VER_W-1:0] current);
    logic [VER_W-1:0] distance;
    logic [VER_W-1:0] span;
    distance = version - oldest;
    span = current - oldest;
    return distance <= span;
  endfunction

  // scrubber
  logic                          enable_reg;
  logic                          init_done;
  logic                          pending_valid;
  logic [            SLOT_W-1:0] pending_slot;
  logic [             VER_W-1:0] pending_version;
  logic                          commit_hold;
  logic                          commit_done;
  logic [            SLOT_W-1:0] commit_slot;
  logic [             VER_W-1:0] commit_version;
  logic                          epoch;
  logic [                   1:0] epoch_pending;
  logic                          l1_sweep_valid;
  logic [            LINE_W-1:0] l1_sweep_line;
  logic                          l1_rsp_valid_reg;
  logic                          l1_rsp_tag_valid_reg;
  logic [            SLOT_W-1:0] l1_rsp_slot_reg;
  logic [             VER_W-1:0] l1_rsp_version_reg;
  logic                          l1_inv_valid;
  logic [            LINE_W-1:0] l1_inv_line;
  logic [            SLOT_W-1:0] l1_inv_slot;
  logic [             VER_W-1:0] l1_inv_version;
  logic                          slice_sweep_valid;
  logic [`CTC_SWEEP_INDEX_W-1:0] slice_sweep_index;
  logic                          slice_ready;

  ctc_scrubber #(
      .NUM_L1     (1),
      .NUM_SLICE  (1),
      .NUM_SLOT   (SLOTS),
      .VER_W      (VER_W),
      .SWEEP_STEPS(SLOTS),
      .GAP_CLOCKS (GAP_CLOCKS)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .enable                  (enable_reg),
      .init_done               (init_done),
      .cfg_scrub_rate          (cfg_scrub_rate),
      .pending_valid           (pending_valid),
      .pending_slot            (pending_slot),
      .pending_version         (pending_version),
      .commit_hold             (commit_hold),
      .commit_done             (commit_done),
      .commit_slot             (commit_slot),
      .commit_version          (commit_version),
      .epoch                   (epoch),
      .epoch_pending           (epoch_pending),
      .m_l1_sweep_valid        (l1_sweep_valid),
      .m_l1_sweep_line         (l1_sweep_line),
      .s_l1_sweep_rsp_valid    (l1_rsp_valid_reg),
      .s_l1_sweep_rsp_tag_valid(l1_rsp_tag_valid_reg),
      .s_l1_sweep_rsp_slot     (l1_rsp_slot_reg),
      .s_l1_sweep_rsp_version  (l1_rsp_version_reg),
      .m_l1_inv_valid          (l1_inv_valid),
      .m_l1_inv_line           (l1_inv_line),
      .m_l1_inv_slot           (l1_inv_slot),
      .m_l1_inv_version        (l1_inv_version),
      .m_slice_sweep_valid     (slice_sweep_valid),
      .s_slice_sweep_ready     (slice_ready),
      .m_slice_sweep_index     (slice_sweep_index)
  );

  // reset in the first clock
  logic started = 1'b0;
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    assume (cfg_scrub_rate != 9'd0 && cfg_scrub_rate <= 9'd256);
  end

  // For the bound the slice refuses every step once, the most that its tag pipeline and
  // metadata cache leave to lookups when no install competes. For safety it refuses freely.
  logic slice_refused_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || (slice_sweep_valid && slice_ready)) slice_refused_reg <= 1'b0;
    else if (slice_sweep_valid) slice_refused_reg <= 1'b1;
  end

`ifdef SCRUB_SAFETY
  assign slice_ready = slice_ready_free;
`else
  assign slice_ready = slice_refused_reg;
`endif

  // descriptor table: one version write at a time, applied when the hold is low,
  // the slice shadow four clocks later and the done one clock after that
  logic [1:0] write_state_reg;
  logic [1:0] write_slot_reg;
  logic [VER_W-1:0] write_version_reg;
  logic [VER_W-1:0] write_old_reg;
  logic write_was_committed_reg;
  logic [2:0] write_timer_reg;
  logic [VER_W-1:0] table_version_reg[SLOTS];
  logic [SLOTS-1:0] committed_reg;
  logic [VER_W-1:0] shadow_reg[SLOTS];
  logic [SLOTS-1:0] shadow_enabled_reg;

  wire apply = (write_state_reg == WRITE_PENDING) && !commit_hold;
  wire silent_start = (write_state_reg == WRITE_IDLE) && write_start && write_silent && init_done;
  wire visible_start = (write_state_reg == WRITE_IDLE) && write_start && !write_silent && init_done;

  assign pending_valid = (write_state_reg == WRITE_PENDING);
  assign pending_slot = {{(SLOT_W - 2) {1'b0}}, write_slot_reg};
  assign pending_version = write_version_reg;
  assign commit_done = (write_state_reg == WRITE_APPLIED) && (write_timer_reg == 3'd4);
  assign commit_slot = pending_slot;
  assign commit_version = write_version_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_state_reg <= WRITE_IDLE;
      committed_reg <= '0;
      shadow_enabled_reg <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        table_version_reg[s] <= '0;
        shadow_reg[s] <= '0;
      end
    end else begin
      case (write_state_reg)
        WRITE_IDLE: begin
          write_slot_reg <= write_slot;
          write_timer_reg <= 3'd0;
          write_old_reg <= table_version_reg[write_slot];
          write_was_committed_reg <= committed_reg[write_slot];
          if (visible_start) begin
            write_state_reg   <= WRITE_PENDING;
            write_version_reg <= write_version;
          end else if (silent_start) begin
            write_state_reg <= WRITE_APPLIED;
            write_version_reg <= table_version_reg[write_slot];
            committed_reg[write_slot] <= 1'b1;
          end
        end
        WRITE_PENDING: begin
          if (apply) begin
            write_state_reg <= WRITE_APPLIED;
            table_version_reg[write_slot_reg] <= write_version_reg;
            committed_reg[write_slot_reg] <= 1'b1;
          end
        end
        default: begin
          write_timer_reg <= write_timer_reg + 3'd1;
          if (write_timer_reg == 3'd3) begin
            shadow_reg[write_slot_reg] <= write_version_reg;
            shadow_enabled_reg[write_slot_reg] <= 1'b1;
          end
          if (commit_done) write_state_reg <= WRITE_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) enable_reg <= 1'b0;
    else enable_reg <= init_done;
  end

  // l1 misses of each epoch
  logic [1:0] miss_pending_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_pending_reg <= 2'b00;
    end else begin
      for (int e = 0; e < 2; e++) begin
        miss_pending_reg[e] <= (miss_pending_reg[e] && !miss_return[e]) ||
            (miss_alloc && (epoch == e[0]));
      end
    end
  end

  assign epoch_pending = miss_pending_reg;

  // one abstract l1 line per slot, at the line index of the slot
  logic [SLOTS-1:0] l1_valid_reg;
  logic [VER_W-1:0] l1_version_reg[SLOTS];
  wire old_allowed = (write_state_reg == WRITE_APPLIED) && write_was_committed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l1_valid_reg <= '0;
      l1_rsp_valid_reg <= 1'b0;
    end else begin
      l1_rsp_valid_reg <= l1_sweep_valid;
      for (int s = 0; s < SLOTS; s++) begin
        if (l1_inv_valid && (l1_inv_line == s[LINE_W-1:0]) && (l1_inv_slot == s[SLOT_W-1:0]) &&
            (l1_version_reg[s] == l1_inv_version)) begin
          l1_valid_reg[s] <= 1'b0;
        end
        if (l1_evict[s]) begin
          l1_valid_reg[s] <= 1'b0;
        end
        if (l1_alloc[s] && committed_reg[s]) begin
          l1_valid_reg[s] <= 1'b1;
          l1_version_reg[s] <= (l1_alloc_old && old_allowed && (write_slot_reg == s[1:0])) ?
              write_old_reg : table_version_reg[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    l1_rsp_slot_reg <= {{(SLOT_W - LINE_W) {1'b0}}, l1_sweep_line};
    l1_rsp_tag_valid_reg <= (l1_sweep_line < SLOTS) && l1_valid_reg[l1_sweep_line[1:0]];
    l1_rsp_version_reg <= l1_version_reg[l1_sweep_line[1:0]];
  end

  // one abstract l2 line per slot, a step writing its result as late as the gap allows
  logic [SLOTS-1:0] l2_valid_reg;
  logic [VER_W-1:0] l2_version_reg[SLOTS];
  logic [GAP_CLOCKS-1:0] slice_step_reg;
  logic [1:0] slice_index_reg[GAP_CLOCKS];
  wire [1:0] slice_done_index = slice_index_reg[GAP_CLOCKS-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l2_valid_reg   <= '0;
      slice_step_reg <= '0;
    end else begin
      slice_step_reg <= {slice_step_reg[GAP_CLOCKS-2:0], slice_sweep_valid && slice_ready};
      for (int s = 0; s < SLOTS; s++) begin
        if (slice_step_reg[GAP_CLOCKS-1] && (slice_done_index == s[1:0]) &&
            (l2_version_reg[s] != shadow_reg[s])) begin
          l2_valid_reg[s] <= 1'b0;
        end
        if (l2_evict[s]) begin
          l2_valid_reg[s] <= 1'b0;
        end
        if (l2_install[s] && shadow_enabled_reg[s]) begin
          l2_valid_reg[s]   <= 1'b1;
          l2_version_reg[s] <= shadow_reg[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    slice_index_reg[0] <= slice_sweep_index[1:0];
    for (int d = 1; d < GAP_CLOCKS; d++) begin
      slice_index_reg[d] <= slice_index_reg[d-1];
    end
  end

  // clocks a write has been held with no miss of the old epoch outstanding
  logic [7:0] hold_count_reg;
  wire commit_held = pending_valid && commit_hold;
  wire old_pending = epoch ? miss_pending_reg[0] : miss_pending_reg[1];

  always_ff @(posedge clk) begin
    if (!rst_n || !commit_held) hold_count_reg <= 8'd0;
    else if (!old_pending && hold_count_reg != 8'hFF) hold_count_reg <= hold_count_reg + 8'd1;
  end

  // the write in flight was held by the scrubber
  logic held_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || (write_state_reg != WRITE_PENDING)) held_seen_reg <= 1'b0;
    else if (u_dut.full_rate) held_seen_reg <= 1'b1;
  end

  // records as the scrubber holds them
  wire write_active = (write_state_reg != WRITE_IDLE) || u_dut.commit_wait_reg ||
      u_dut.op_commit_reg;
  wire [3*VER_W:0] pending_record = u_dut.u_records.g_flops.mem_reg[write_slot_reg];
  wire pending_used = pending_record[3*VER_W];
  wire [VER_W-1:0] pending_current = pending_record[VER_W-1:0];
  wire [VER_W-1:0] pending_oldest = pending_record[2*VER_W-1:VER_W];

  always_comb begin
    if (reset_seen && rst_n) begin
`ifdef SCRUB_SAFETY
      // a write is committed only when it does not alias
      if (apply) begin
        no_alias_commit :
        assert (!pending_used || (write_version_reg == pending_current) || !in_interval(
            write_version_reg, pending_oldest, pending_current
        ));
      end

      // a held write waits until the interval is the current version alone
      if (apply && held_seen_reg) begin
        held_closed : assert (pending_used && (pending_oldest == pending_current));
      end

`else
      // a held write is released within the bound once the old misses are back
      held_released : assert (hold_count_reg <= HOLD_LIMIT[7:0]);
`endif
    end
  end

  genvar slot;

`ifdef SCRUB_SAFETY
  // helper invariants for the induction
  wire [1:0] check_state = u_dut.check_reg;
  wire [1:0] held_slot = u_dut.held_slot_reg;
  wire [3*VER_W:0] held_record = u_dut.u_records.g_flops.mem_reg[held_slot];
  wire [3*VER_W:0] op_record = u_dut.u_records.g_flops.mem_reg[u_dut.op_slot_reg];
  wire op_reads = u_dut.op_walk_reg || u_dut.op_commit_reg || u_dut.op_check_reg;

  always_comb begin
    if (reset_seen && rst_n) begin
      one_operation :
      assert ((2'(u_dut.op_walk_reg) + 2'(u_dut.op_commit_reg) + 2'(u_dut.op_check_reg) +
               2'(u_dut.op_sweep_reg)) <= 2'd1);
      if (op_reads) begin
        record_forwarded : assert (u_dut.record == op_record);
      end
      if (!u_dut.init_done) begin
        quiet_in_init :
        assert ((write_state_reg == WRITE_IDLE) && (check_state == 2'd0) &&
                !u_dut.commit_wait_reg && !u_dut.op_commit_reg && !u_dut.op_check_reg);
      end
      if (write_state_reg == WRITE_APPLIED) begin
        applied_is_table : assert (write_version_reg == table_version_reg[write_slot_reg]);
      end
      if (u_dut.commit_wait_reg) begin
        waiting_is_table :
        assert (u_dut.commit_version_reg == table_version_reg[u_dut.commit_slot_reg]);
      end
      if (u_dut.op_commit_reg) begin
        committing_is_table :
        assert (u_dut.op_version_reg == table_version_reg[u_dut.op_slot_reg]);
      end
      if (check_state != 2'd0 && pending_valid) begin
        no_commit_in_check : assert (!u_dut.commit_wait_reg && !u_dut.op_commit_reg);
      end
      if (check_state == 2'd1) begin
        check_reading :
        assert (pending_valid && u_dut.op_check_reg && (u_dut.op_slot_reg == write_slot_reg) &&
                (u_dut.op_version_reg == write_version_reg));
      end
      if (check_state == 2'd2) begin
        held_copy :
        assert (pending_valid && (held_slot == write_slot_reg) && held_record[3*VER_W] &&
                (u_dut.held_oldest_reg == held_record[2*VER_W-1:VER_W]) &&
                (u_dut.held_current_reg == held_record[VER_W-1:0]));
      end
      if (check_state == 2'd3 && pending_valid) begin
        clear_does_not_alias :
        assert (!pending_used || (write_version_reg == pending_current) || !in_interval(
            write_version_reg, pending_oldest, pending_current
        ));
      end
      if (held_seen_reg && pending_valid) begin
        held_seen_state :
        assert ((check_state[1] == 1'b1) && pending_used &&
                ((check_state == 2'd2) || (pending_oldest == pending_current)));
      end
    end
  end

  // Residency helpers. A line is processed when the sweep of the current pass has compared it
  // and the walk has not yet moved the slot, and a processed line lies between s and c.
  wire [1:0] phase = u_dut.phase_reg;
  wire [`CTC_SWEEP_INDEX_W-1:0] index = u_dut.index_reg;
  wire [1:0] l1_request_line = u_dut.l1_line_reg[1:0];
  wire [1:0] l1_answer_line = u_dut.answer_line_reg[1:0];
  wire [1:0] l1_compare_line = u_dut.op_line_reg[1:0];
  wire [1:0] l1_clear_line = u_dut.inv_line_reg[1:0];

  always_comb begin
    if (reset_seen && rst_n) begin
      phase_known : assert (phase != 2'd3);
      if (u_dut.op_walk_reg) begin
        walk_in_order :
        assert (((phase == 2'd0) && (index != '0) && (u_dut.op_slot_reg == index[1:0] - 2'd1)) ||
                ((phase == 2'd1) && (index == '0) && (u_dut.op_slot_reg == 2'd3)));
      end
      if (phase == 2'd0) begin
        walk_drained :
        assert (!slice_sweep_valid && !slice_step_reg[0] && !slice_step_reg[1] &&
                !u_dut.l1_sweep_reg[0] && !u_dut.answer_due_reg && !u_dut.op_sweep_reg);
        if (u_dut.inv_valid_reg[0] || slice_step_reg[2]) begin
          walk_last_clear : assert ((index == '0) && !u_dut.op_walk_reg);
        end
      end
      if ((phase == 2'd1) && (index == '0)) begin
        sweep_starts_drained :
        assert (!slice_step_reg[0] && !slice_step_reg[1] && !slice_step_reg[2] &&
                !u_dut.answer_due_reg && !u_dut.op_sweep_reg && !u_dut.inv_valid_reg[0]);
      end
      if (phase == 2'd2) begin
        gap_count : assert (u_dut.gap_reg <= 2'd2);
        if (u_dut.gap_reg != 2'd0) begin
          gap_no_request : assert (!slice_sweep_valid && !u_dut.l1_sweep_reg[0]);
        end
        if (u_dut.gap_reg == 2'd2) begin
          gap_late : assert (!u_dut.answer_due_reg && !slice_step_reg[0]);
        end
      end
      if (slice_sweep_valid) begin
        offer_latest :
        assert ((index != '0) && (slice_sweep_index == index - 1'b1) && (phase != 2'd0));
      end
      if (u_dut.l1_sweep_reg[0]) begin
        request_latest :
        assert ((index != '0) && ({9'd0, l1_request_line} == index - 1'b1) && (phase != 2'd0));
      end
      write_state_known : assert (write_state_reg != 2'd3);
      if (phase == 2'd2) begin
        gap_index : assert (index == 11'd4);
      end else begin
        pass_index : assert (index < 11'd4);
      end
      if (!u_dut.init_done) begin
        lines_clear_in_init :
        assert ((l1_valid_reg == '0) && (l2_valid_reg == '0) && (committed_reg == '0) &&
                (shadow_enabled_reg == '0));
      end
      if (u_dut.l1_sweep_reg[0]) begin
        l1_request_lines : assert (u_dut.l1_line_reg[LINE_W-1:2] == '0);
      end
      if (u_dut.answer_due_reg) begin
        l1_answer_lines : assert (u_dut.answer_line_reg[LINE_W-1:2] == '0);
      end
      if (u_dut.op_sweep_reg) begin
        l1_compare_lines : assert (u_dut.op_line_reg[LINE_W-1:2] == '0);
      end
      if (u_dut.inv_valid_reg[0]) begin
        l1_clear_lines : assert (u_dut.inv_line_reg[LINE_W-1:2] == '0);
      end
      if (u_dut.answer_due_reg) begin
        answer_slot : assert (l1_rsp_slot_reg == {{(SLOT_W - 2) {1'b0}}, l1_answer_line});
      end
      if (u_dut.op_sweep_reg) begin
        compare_slot :
        assert ((u_dut.op_slot_reg == l1_compare_line) &&
                (u_dut.op_full_slot_reg == {{(SLOT_W - 2) {1'b0}}, l1_compare_line}));
      end
      if (u_dut.inv_valid_reg) begin
        clear_slot : assert (l1_inv_slot == {{(SLOT_W - 2) {1'b0}}, l1_clear_line});
      end
      if (write_state_reg == WRITE_PENDING) begin
        pending_copies :
        assert ((write_timer_reg == 3'd0) &&
                (write_was_committed_reg == committed_reg[write_slot_reg]) &&
                (write_old_reg == table_version_reg[write_slot_reg]));
      end
      if (write_state_reg == WRITE_APPLIED) begin
        applied_committed : assert (committed_reg[write_slot_reg] && (write_timer_reg <= 3'd4));
        if (write_timer_reg == 3'd4) begin
          applied_shadow :
          assert (shadow_enabled_reg[write_slot_reg] &&
                  (shadow_reg[write_slot_reg] == write_version_reg));
        end else begin
          applied_shadow_old :
          assert ((shadow_enabled_reg[write_slot_reg] == write_was_committed_reg) &&
                  (!write_was_committed_reg || (shadow_reg[write_slot_reg] == write_old_reg)));
        end
        if (!write_was_committed_reg) begin
          applied_first :
          assert (!u_dut.u_records.g_flops.mem_reg[write_slot_reg][3*VER_W]);
        end
      end
      if (u_dut.commit_wait_reg) begin
        waiting_shadow :
        assert (shadow_enabled_reg[u_dut.commit_slot_reg] && committed_reg[u_dut.commit_slot_reg] &&
                (shadow_reg[u_dut.commit_slot_reg] == u_dut.commit_version_reg));
      end
      if (u_dut.op_commit_reg) begin
        committing_shadow :
        assert (shadow_enabled_reg[u_dut.op_slot_reg] && committed_reg[u_dut.op_slot_reg] &&
                (shadow_reg[u_dut.op_slot_reg] == u_dut.op_version_reg));
      end
      if (u_dut.commit_wait_reg && (write_state_reg == WRITE_APPLIED)) begin
        commit_before_next :
        assert (!u_dut.l1_sweep_reg[0] && ((write_timer_reg == 3'd0) ||
                                           ((write_timer_reg == 3'd1) && !u_dut.answer_due_reg)));
      end
      if (write_state_reg == WRITE_APPLIED && write_was_committed_reg &&
          (write_old_reg != table_version_reg[write_slot_reg])) begin
        old_is_record :
        assert (u_dut.u_records.g_flops.mem_reg[write_slot_reg][3*VER_W] &&
                (u_dut.u_records.g_flops.mem_reg[write_slot_reg][VER_W-1:0] == write_old_reg));
      end
    end
  end

  generate
    for (slot = 0; slot < SLOTS; slot++) begin : g_slot_helper
      wire [3*VER_W:0] record = u_dut.u_records.g_flops.mem_reg[slot];
      wire used = record[3*VER_W];
      wire [VER_W-1:0] current = record[VER_W-1:0];
      wire [VER_W-1:0] oldest = record[2*VER_W-1:VER_W];
      wire [VER_W-1:0] snapshot = record[3*VER_W-1:2*VER_W];

      always_comb begin
        if (reset_seen && rst_n && !u_dut.init_done && (slot < u_dut.init_slot)) begin
          cleared_in_init : assert (record == '0);
        end
        if (reset_seen && rst_n && u_dut.init_done && used) begin
          snapshot_inside : assert (in_interval(snapshot, oldest, current));
          table_does_not_alias :
          assert ((table_version_reg[slot] == current) || !in_interval(
              table_version_reg[slot], oldest, current
          ));
        end
      end

      // the commit of this slot has not yet reached its record
      wire in_flight = ((write_state_reg == WRITE_APPLIED) && (write_slot_reg == slot)) ||
          (u_dut.commit_wait_reg && (u_dut.commit_slot_reg == slot)) ||
          (u_dut.op_commit_reg && (u_dut.op_slot_reg == slot));
      wire walking = u_dut.op_walk_reg && (u_dut.op_slot_reg == slot);
      wire l1_request = u_dut.l1_sweep_reg[0] && (l1_request_line == slot);
      wire l1_answer = u_dut.answer_due_reg && (l1_answer_line == slot);
      wire l1_compare = u_dut.op_sweep_reg && (l1_compare_line == slot);
      wire l1_clear = u_dut.inv_valid_reg[0] && (l1_clear_line == slot);
      wire l1_busy = l1_request || l1_answer || l1_compare || l1_clear;
      wire l2_busy = (slice_sweep_valid && (slice_sweep_index[1:0] == slot)) ||
          (slice_step_reg[0] && (slice_index_reg[0] == slot)) ||
          (slice_step_reg[1] && (slice_index_reg[1] == slot)) ||
          (slice_step_reg[2] && (slice_index_reg[2] == slot));
      wire passed = walking || ((phase == 2'd1) && (slot < index)) || (phase == 2'd2) ||
          ((phase == 2'd0) && (slot >= index));
      wire [VER_W-1:0] l1_version = l1_version_reg[slot];
      wire [VER_W-1:0] l2_version = l2_version_reg[slot];
      wire l1_new = in_flight && (l1_version == table_version_reg[slot]);
      wire l2_new = in_flight && (l2_version == table_version_reg[slot]);

      always_comb begin
        if (reset_seen && rst_n && u_dut.init_done) begin
          if (!in_flight) begin
            table_is_record :
            assert ((committed_reg[slot] == used) && (!used || (table_version_reg[slot] == current)));
            shadow_is_table :
            assert ((shadow_enabled_reg[slot] == committed_reg[slot]) &&
                    (!committed_reg[slot] || (shadow_reg[slot] == table_version_reg[slot])));
          end
          if (shadow_enabled_reg[slot]) begin
            shadow_known :
            assert ((used && (shadow_reg[slot] == current)) ||
                    (in_flight && (shadow_reg[slot] == table_version_reg[slot])));
          end
          if (l1_valid_reg[slot]) begin
            l1_resident : assert ((used && in_interval(l1_version, oldest, current)) || l1_new);
          end
          if (l2_valid_reg[slot]) begin
            l2_resident : assert ((used && in_interval(l2_version, oldest, current)) || l2_new);
          end
          if (l1_valid_reg[slot] && passed && !l1_busy) begin
            l1_swept : assert ((used && in_interval(l1_version, snapshot, current)) || l1_new);
          end
          if (l2_valid_reg[slot] && passed && !l2_busy) begin
            l2_swept : assert ((used && in_interval(l2_version, snapshot, current)) || l2_new);
          end
          if (l1_busy || l2_busy) begin
            busy_not_walked :
            assert (!walking && ((phase == 2'd2) || ((phase == 2'd1) && (slot < index)) ||
                                 ((phase == 2'd0) && (slot >= index))));
          end
          if (l1_valid_reg[slot] && !((used && in_interval(l1_version, snapshot, current)) || l1_new)) begin
            if (l1_answer) begin
              answer_has_line : assert (l1_rsp_tag_valid_reg && (l1_rsp_version_reg == l1_version));
            end
            if (l1_compare) begin
              compare_has_line :
              assert (u_dut.op_tag_valid_reg && (u_dut.op_version_reg == l1_version));
            end
            if (l1_clear) begin
              clear_has_line : assert (l1_inv_version == l1_version);
            end
          end
        end
      end
    end
  endgenerate
`endif

  generate
    for (slot = 0; slot < SLOTS; slot++) begin : g_slot
      wire [3*VER_W:0] record = u_dut.u_records.g_flops.mem_reg[slot];
      wire used = record[3*VER_W];
      wire [VER_W-1:0] current = record[VER_W-1:0];
      wire [VER_W-1:0] oldest = record[2*VER_W-1:VER_W];

`ifdef SCRUB_SAFETY
      always_comb begin
        if (reset_seen && rst_n && init_done && !write_active) begin
          if (l1_valid_reg[slot]) begin
            l1_in_interval : assert (used && in_interval(l1_version_reg[slot], oldest, current));
          end
          if (l2_valid_reg[slot]) begin
            l2_in_interval : assert (used && in_interval(l2_version_reg[slot], oldest, current));
          end
        end
      end
`endif
    end
  endgenerate

endmodule
