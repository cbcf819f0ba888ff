`include "ctc_defs.vh"

module ctc_scrubber_props #(
    parameter HOLD_LIMIT = 28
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
    input logic [1:0] miss_return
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
      .s_slice_sweep_ready     (1'b1),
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
      slice_step_reg <= {slice_step_reg[GAP_CLOCKS-2:0], slice_sweep_valid};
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
