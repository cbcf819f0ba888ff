`include "ctc_defs.vh"

module ctc_scrubber #(
    parameter NUM_L1      = `CTC_NUM_L1,
    parameter NUM_SLICE   = `CTC_NUM_SLICE,
    parameter NUM_SLOT    = `CTC_NUM_SLOT,
    parameter VER_W       = `CTC_VER_W,
    parameter SWEEP_STEPS = `CTC_SWEEP_STEPS,
    parameter GAP_CLOCKS  = 8
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          enable,
    output wire                          init_done,
    input  wire [                   8:0] cfg_scrub_rate,
    // version write about to commit
    input  wire                          pending_valid,
    input  wire [       `CTC_SLOT_W-1:0] pending_slot,
    input  wire [             VER_W-1:0] pending_version,
    output wire                          commit_hold,
    // version write acknowledged
    input  wire                          commit_done,
    /* verilator lint_off UNUSEDSIGNAL */
    // slot bits above NUM_SLOT are unused at reduced sizes
    input  wire [       `CTC_SLOT_W-1:0] commit_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             VER_W-1:0] commit_version,
    // l1 miss epoch
    output wire                          epoch,
    input  wire [          NUM_L1*2-1:0] epoch_pending,
    // l1 sweep
    output wire [            NUM_L1-1:0] m_l1_sweep_valid,
    output wire [`CTC_L1_LINE_IDX_W-1:0] m_l1_sweep_line,
    input  wire [            NUM_L1-1:0] s_l1_sweep_rsp_valid,
    input  wire [            NUM_L1-1:0] s_l1_sweep_rsp_tag_valid,
    input  wire [NUM_L1*`CTC_SLOT_W-1:0] s_l1_sweep_rsp_slot,
    input  wire [      NUM_L1*VER_W-1:0] s_l1_sweep_rsp_version,
    output wire [            NUM_L1-1:0] m_l1_inv_valid,
    output wire [`CTC_L1_LINE_IDX_W-1:0] m_l1_inv_line,
    output wire [       `CTC_SLOT_W-1:0] m_l1_inv_slot,
    output wire [             VER_W-1:0] m_l1_inv_version,
    // slice sweep
    output wire [         NUM_SLICE-1:0] m_slice_sweep_valid,
    input  wire [         NUM_SLICE-1:0] s_slice_sweep_ready,
    output wire [`CTC_SWEEP_INDEX_W-1:0] m_slice_sweep_index
);

  localparam SLOT_W = `CTC_SLOT_W;
  localparam LINE_W = `CTC_L1_LINE_IDX_W;
  localparam INDEX_W = `CTC_SWEEP_INDEX_W;
  localparam SLOT_IDX_W = (NUM_SLOT > 1) ? $clog2(NUM_SLOT) : 1;
  localparam L1_IDX_W = (NUM_L1 > 1) ? $clog2(NUM_L1) : 1;
  localparam RECORD_W = 3 * VER_W + 1;
  localparam GAP_W = (GAP_CLOCKS > 2) ? $clog2(GAP_CLOCKS) : 1;
  localparam [31:0] GAP_LAST_WORD = GAP_CLOCKS - 1;
  localparam [GAP_W-1:0] GAP_LAST = GAP_LAST_WORD[GAP_W-1:0];
  localparam CREDIT_W = 10;
  localparam [CREDIT_W-1:0] STEP_COST = 10'd256;
  localparam [31:0] LAST_SLOT_WORD = NUM_SLOT - 1;
  localparam [SLOT_IDX_W-1:0] LAST_SLOT = LAST_SLOT_WORD[SLOT_IDX_W-1:0];
  localparam [31:0] LAST_STEP_WORD = SWEEP_STEPS - 1;
  localparam [INDEX_W-1:0] LAST_STEP = LAST_STEP_WORD[INDEX_W-1:0];
  localparam [31:0] L1_COUNT_WORD = NUM_L1;
  localparam L1_NUMBER_W = INDEX_W - LINE_W;

  // record fields
  localparam CURRENT_LSB = 0;
  localparam OLDEST_LSB = VER_W;
  localparam SNAPSHOT_LSB = 2 * VER_W;
  localparam USED_BIT = 3 * VER_W;

  // pass phases
  localparam [1:0] PHASE_WALK = 2'd0;
  localparam [1:0] PHASE_SWEEP = 2'd1;
  localparam [1:0] PHASE_GAP = 2'd2;

  // version write check
  localparam [1:0] CHECK_IDLE = 2'd0;
  localparam [1:0] CHECK_READ = 2'd1;
  localparam [1:0] CHECK_HELD = 2'd2;
  localparam [1:0] CHECK_CLEAR = 2'd3;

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

  function aliases;
    input [VER_W-1:0] version;
    input [VER_W-1:0] oldest;
    input [VER_W-1:0] current;
    begin
      aliases = (version != current) && in_interval(version, oldest, current);
    end
  endfunction

  function [L1_IDX_W-1:0] l1_sweep_index;
    input [NUM_L1-1:0] onehot;
    integer k;
    begin
      l1_sweep_index = {L1_IDX_W{1'b0}};
      for (k = 0; k < NUM_L1; k = k + 1) begin
        if (onehot[k]) begin
          l1_sweep_index = k[L1_IDX_W-1:0];
        end
      end
    end
  endfunction

  // record clearing walk
  wire                  init_busy;
  wire [SLOT_IDX_W-1:0] init_slot;

  ctc_init_walk #(
      .ADDR_W(SLOT_IDX_W),
      .LAST  (LAST_SLOT)
  ) u_init_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (init_busy),
      .done (init_done),
      .addr (init_slot)
  );

  // pass state
  reg [1:0] phase_reg;
  reg [INDEX_W-1:0] index_reg;
  reg [GAP_W-1:0] gap_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [NUM_SLICE-1:0] slice_offer_reg;
  reg [INDEX_W-1:0] slice_index_reg;
  reg [NUM_L1-1:0] l1_sweep_reg;
  reg [LINE_W-1:0] l1_line_reg;

  // version write state
  reg [1:0] check_reg;
  reg [SLOT_IDX_W-1:0] held_slot_reg;
  reg [VER_W-1:0] held_oldest_reg;
  reg [VER_W-1:0] held_current_reg;
  reg epoch_reg;
  reg [1:0] settle_reg;
  reg old_pending_reg;

  // commit waiting for the record port
  reg commit_wait_reg;
  reg [SLOT_IDX_W-1:0] commit_slot_reg;
  reg [VER_W-1:0] commit_version_reg;

  // operation in its record stage
  reg op_walk_reg;
  reg op_commit_reg;
  reg op_check_reg;
  reg op_sweep_reg;
  reg [SLOT_IDX_W-1:0] op_slot_reg;
  reg [VER_W-1:0] op_version_reg;
  reg op_tag_valid_reg;
  reg [SLOT_W-1:0] op_full_slot_reg;
  reg [L1_IDX_W-1:0] op_l1_reg;
  reg [LINE_W-1:0] op_line_reg;

  // l1 answer expected this clock
  reg answer_due_reg;
  reg [L1_IDX_W-1:0] answer_l1_reg;
  reg [LINE_W-1:0] answer_line_reg;

  // last record written, for a read of the same slot one clock later
  reg last_valid_reg;
  reg [SLOT_IDX_W-1:0] last_slot_reg;
  reg [RECORD_W-1:0] last_record_reg;

  // invalidate toward the l1s
  reg [NUM_L1-1:0] inv_valid_reg;
  reg [LINE_W-1:0] inv_line_reg;
  reg [SLOT_W-1:0] inv_slot_reg;
  reg [VER_W-1:0] inv_version_reg;

  wire [RECORD_W-1:0] ram_rdata;

  // step credit, one step per clock while a write is held
  wire running = init_done && enable;
  wire full_rate = (check_reg == CHECK_HELD);
  wire credit_full = (credit_reg >= STEP_COST);
  wire step_allowed = running && (full_rate || credit_full);

  // record port: l1 answer, then commit, then write check, then walk
  wire check_wanted = running && pending_valid && (check_reg == CHECK_IDLE);
  wire commit_go = commit_wait_reg && !answer_due_reg;
  wire check_go = check_wanted && !answer_due_reg && !commit_wait_reg;
  wire op_waiting = commit_wait_reg || check_wanted;
  wire walk_go = (phase_reg == PHASE_WALK) && step_allowed && !op_waiting && !answer_due_reg;

  // a sweep step is offered again until every slice has taken it
  wire [NUM_SLICE-1:0] slice_left = slice_offer_reg & ~s_slice_sweep_ready;
  wire slices_done = (slice_left == {NUM_SLICE{1'b0}});
  wire sweep_go = (phase_reg == PHASE_SWEEP) && slices_done && step_allowed && !op_waiting;
  wire walk_last = (index_reg[SLOT_IDX_W-1:0] == LAST_SLOT);
  wire sweep_last = (index_reg == LAST_STEP);
  wire step_taken = walk_go || sweep_go;

  wire [L1_NUMBER_W-1:0] sweep_l1_number = index_reg[INDEX_W-1:LINE_W];
  wire [L1_IDX_W-1:0] sweep_l1 = index_reg[LINE_W+:L1_IDX_W];
  wire sweep_l1_valid = ({{(32 - L1_NUMBER_W) {1'b0}}, sweep_l1_number} < L1_COUNT_WORD);

  // selected l1 answer
  wire answer_valid = answer_due_reg && s_l1_sweep_rsp_valid[answer_l1_reg];
  wire answer_tag_valid = answer_valid && s_l1_sweep_rsp_tag_valid[answer_l1_reg];
  wire [SLOT_W-1:0] answer_slot = s_l1_sweep_rsp_slot[answer_l1_reg*SLOT_W+:SLOT_W];
  wire [VER_W-1:0] answer_version = s_l1_sweep_rsp_version[answer_l1_reg*VER_W+:VER_W];

  reg [SLOT_IDX_W-1:0] read_slot;
  always @(*) begin
    if (answer_due_reg) begin
      read_slot = answer_slot[SLOT_IDX_W-1:0];
    end else if (commit_wait_reg) begin
      read_slot = commit_slot_reg;
    end else if (check_wanted) begin
      read_slot = pending_slot[SLOT_IDX_W-1:0];
    end else begin
      read_slot = index_reg[SLOT_IDX_W-1:0];
    end
  end

  wire read_enable = answer_due_reg || commit_go || check_go || walk_go;

  // record of the operation, with the write of the previous clock forwarded
  wire forward = last_valid_reg && (last_slot_reg == op_slot_reg);
  wire [RECORD_W-1:0] record = forward ? last_record_reg : ram_rdata;
  wire record_used = record[USED_BIT];
  wire [VER_W-1:0] record_current = record[CURRENT_LSB+:VER_W];
  wire [VER_W-1:0] record_oldest = record[OLDEST_LSB+:VER_W];
  wire [VER_W-1:0] record_snapshot = record[SNAPSHOT_LSB+:VER_W];

  // walk moves the snapshot to the oldest and the current to the snapshot
  wire [RECORD_W-1:0] walk_record = {record_used, record_current, record_snapshot, record_current};

  // before the first commit after reset no line of the slot can be resident
  wire [RECORD_W-1:0] commit_record = record_used ?
      {1'b1, record_snapshot, record_oldest, op_version_reg} :
      {1'b1, op_version_reg, op_version_reg, op_version_reg};

  wire check_aliases = record_used && aliases(op_version_reg, record_oldest, record_current);
  wire sweep_stale = op_tag_valid_reg && (op_version_reg != record_current);

  wire write_enable = init_busy || op_walk_reg || op_commit_reg;
  wire [SLOT_IDX_W-1:0] write_slot = init_busy ? init_slot : op_slot_reg;
  wire [RECORD_W-1:0] write_record = init_busy ? {RECORD_W{1'b0}} :
      op_commit_reg ? commit_record : walk_record;

  ctc_ram_1r1w #(
      .WIDTH (RECORD_W),
      .DEPTH (NUM_SLOT),
      .ADDR_W(SLOT_IDX_W)
  ) u_records (
      .clk  (clk),
      .we   (write_enable),
      .waddr(write_slot),
      .wdata(write_record),
      .re   (read_enable),
      .raddr(read_slot),
      .rdata(ram_rdata)
  );

  // pass sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg       <= PHASE_WALK;
      index_reg       <= {INDEX_W{1'b0}};
      gap_reg         <= {GAP_W{1'b0}};
      credit_reg      <= {CREDIT_W{1'b0}};
      slice_offer_reg <= {NUM_SLICE{1'b0}};
      l1_sweep_reg    <= {NUM_L1{1'b0}};
    end else begin
      if (step_taken && !full_rate) begin
        credit_reg <= credit_reg - STEP_COST + {1'b0, cfg_scrub_rate};
      end else if (running && !credit_full) begin
        credit_reg <= credit_reg + {1'b0, cfg_scrub_rate};
      end

      slice_offer_reg <= sweep_go ? {NUM_SLICE{1'b1}} : slice_left;
      l1_sweep_reg    <= {NUM_L1{1'b0}};
      if (sweep_go && sweep_l1_valid) begin
        l1_sweep_reg[sweep_l1] <= 1'b1;
      end

      case (phase_reg)
        PHASE_WALK: begin
          if (walk_go) begin
            index_reg <= walk_last ? {INDEX_W{1'b0}} : index_reg + 1'b1;
            if (walk_last) begin
              phase_reg <= PHASE_SWEEP;
            end
          end
        end
        PHASE_SWEEP: begin
          if (sweep_go) begin
            index_reg <= index_reg + 1'b1;
            if (sweep_last) begin
              phase_reg <= PHASE_GAP;
              gap_reg   <= {GAP_W{1'b0}};
            end
          end
        end
        default: begin
          // the gap counts from the clock the last step was taken by every slice
          if (slices_done) begin
            gap_reg <= gap_reg + 1'b1;
            if (gap_reg == GAP_LAST) begin
              phase_reg <= PHASE_WALK;
              index_reg <= {INDEX_W{1'b0}};
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (sweep_go) begin
      slice_index_reg <= index_reg;
      l1_line_reg     <= index_reg[LINE_W-1:0];
    end
  end

  // record pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      op_walk_reg     <= 1'b0;
      op_commit_reg   <= 1'b0;
      op_check_reg    <= 1'b0;
      op_sweep_reg    <= 1'b0;
      answer_due_reg  <= 1'b0;
      last_valid_reg  <= 1'b0;
      commit_wait_reg <= 1'b0;
    end else begin
      op_walk_reg    <= walk_go;
      op_commit_reg  <= commit_go;
      op_check_reg   <= check_go;
      op_sweep_reg   <= answer_due_reg;
      answer_due_reg <= |l1_sweep_reg;
      last_valid_reg <= write_enable;

      if (commit_done) begin
        commit_wait_reg <= 1'b1;
      end else if (commit_go) begin
        commit_wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_enable) begin
      op_slot_reg <= read_slot;
    end
    if (answer_due_reg) begin
      op_version_reg <= answer_version;
    end else if (commit_go) begin
      op_version_reg <= commit_version_reg;
    end else if (check_go) begin
      op_version_reg <= pending_version;
    end
    op_tag_valid_reg <= answer_tag_valid;
    op_full_slot_reg <= answer_slot;
    op_l1_reg        <= answer_l1_reg;
    op_line_reg      <= answer_line_reg;

    if (|l1_sweep_reg) begin
      answer_l1_reg   <= l1_sweep_index(l1_sweep_reg);
      answer_line_reg <= l1_line_reg;
    end

    if (write_enable) begin
      last_slot_reg   <= write_slot;
      last_record_reg <= write_record;
    end

    if (commit_done) begin
      commit_slot_reg    <= commit_slot[SLOT_IDX_W-1:0];
      commit_version_reg <= commit_version;
    end
  end


  // l1 invalidate of a line whose version differs from the current one
  always @(posedge clk) begin
    if (!rst_n) begin
      inv_valid_reg <= {NUM_L1{1'b0}};
    end else begin
      inv_valid_reg <= {NUM_L1{1'b0}};
      if (op_sweep_reg && sweep_stale) begin
        inv_valid_reg[op_l1_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (op_sweep_reg) begin
      inv_line_reg    <= op_line_reg;
      inv_slot_reg    <= op_full_slot_reg;
      inv_version_reg <= op_version_reg;
    end
  end

  // version write check and hold
  // the interval must shrink to the current version alone, not merely drop the held one
  wire held_closed = (held_oldest_reg == held_current_reg);
  wire release_ready = (settle_reg == 2'd2) && !old_pending_reg && held_closed;

  reg [NUM_L1-1:0] old_epoch_pending;
  integer l1_index;
  always @(*) begin
    for (l1_index = 0; l1_index < NUM_L1; l1_index = l1_index + 1) begin
      old_epoch_pending[l1_index] = epoch_reg ? epoch_pending[l1_index*2] :
          epoch_pending[l1_index*2+1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_reg       <= CHECK_IDLE;
      epoch_reg       <= 1'b0;
      settle_reg      <= 2'd0;
      old_pending_reg <= 1'b0;
    end else begin
      old_pending_reg <= |old_epoch_pending;
      if (settle_reg != 2'd2) begin
        settle_reg <= settle_reg + 2'd1;
      end

      case (check_reg)
        CHECK_IDLE: begin
          if (check_go) begin
            check_reg <= CHECK_READ;
          end
        end
        CHECK_READ: begin
          if (op_check_reg) begin
            check_reg <= check_aliases ? CHECK_HELD : CHECK_CLEAR;
            if (check_aliases) begin
              epoch_reg  <= !epoch_reg;
              settle_reg <= 2'd0;
            end
          end
        end
        CHECK_HELD: begin
          if (release_ready) begin
            check_reg <= CHECK_CLEAR;
          end
        end
        default: begin
          if (!pending_valid) begin
            check_reg <= CHECK_IDLE;
          end
        end
      endcase
    end
  end

  // the held copy follows the walk of its slot, nothing else changes it while held
  always @(posedge clk) begin
    if (op_check_reg) begin
      held_slot_reg    <= op_slot_reg;
      held_oldest_reg  <= record_oldest;
      held_current_reg <= record_current;
    end else if (op_walk_reg && (op_slot_reg == held_slot_reg)) begin
      held_oldest_reg <= record_snapshot;
    end
  end

  assign commit_hold         = pending_valid && (check_reg != CHECK_CLEAR);
  assign epoch               = epoch_reg;
  assign m_l1_sweep_valid    = l1_sweep_reg;
  assign m_l1_sweep_line     = l1_line_reg;
  assign m_l1_inv_valid      = inv_valid_reg;
  assign m_l1_inv_line       = inv_line_reg;
  assign m_l1_inv_slot       = inv_slot_reg;
  assign m_l1_inv_version    = inv_version_reg;
  assign m_slice_sweep_valid = slice_offer_reg;
  assign m_slice_sweep_index = slice_index_reg;

endmodule
