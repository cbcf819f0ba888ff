`include "ctc_defs.vh"

module ctc_l2_xlate_props #(
    parameter NUM_CTX = 2,
    parameter ENTRIES = 4,
    parameter IW      = 2,
    parameter WAYS    = 1,
    parameter WAY_W   = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       enable,
    input logic [        NUM_CTX-1:0] cfg_xlate_enable,
    input logic [     NUM_CTX*28-1:0] cfg_xlate_base,
    input logic                       inval_valid,
    input logic [        NUM_CTX-1:0] inval_mask,
    input logic                       s_rd_valid,
    input logic [             IW-1:0] s_rd_id,
    input logic [    `CTC_ADDR_W-1:0] s_rd_addr,
    input logic [ `CTC_AXI_LEN_W-1:0] s_rd_len,
    input logic [     `CTC_CTX_W-1:0] s_rd_ctx,
    input logic                       s_rd_meta,
    input logic [        NUM_CTX-1:0] m_rd_ready,
    input logic                       s_beat_valid,
    input logic [             IW-1:0] s_beat_id,
    input logic [`CTC_AXI_DATA_W-1:0] s_beat_data,
    input logic                       s_beat_error,
    input logic                       s_beat_last,
    input logic                       free_valid,
    input logic [             IW-1:0] free_id,
    input logic [     `CTC_CTX_W-1:0] pick_ctx,
    input logic [               23:0] pick_vpn,
    input logic [               63:0] pick_level1,
    input logic [               63:0] pick_level2
);

  localparam CW = `CTC_CTX_W;
  localparam ADDR_W = `CTC_ADDR_W;
  localparam LEN_W = `CTC_AXI_LEN_W;
  localparam SLOTS = 2 * NUM_CTX;
  localparam DEPTH = 4;
  localparam COUNT_W = 3;
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_READ = 2'd1;
  localparam [1:0] SLOT_WAIT = 2'd2;

  logic                       inval_done;
  logic [        NUM_CTX-1:0] s_rd_ready;
  logic                       m_rd_valid;
  logic [             IW-1:0] m_rd_id;
  logic [         ADDR_W-1:0] m_rd_addr;
  logic [          LEN_W-1:0] m_rd_len;
  logic [             CW-1:0] m_rd_ctx;
  logic                       m_beat_valid;
  logic [             IW-1:0] m_beat_id;
  logic [`CTC_AXI_DATA_W-1:0] m_beat_data;
  logic                       m_beat_error;
  logic                       m_beat_last;
  logic                       m_fault_valid;
  logic [             IW-1:0] m_fault_id;
  logic [        ENTRIES-1:0] id_hold;
  logic                       walk_valid;
  logic [             CW-1:0] walk_ctx;
  logic                       fault_valid;
  logic [             CW-1:0] fault_ctx;
  logic [               23:0] fault_page;
  logic [                1:0] fault_kind;

  ctc_l2_xlate #(
      .NUM_CTX  (NUM_CTX),
      .ENTRIES  (ENTRIES),
      .ENTRY_W  (IW),
      .TLB_WAYS (WAYS),
      .TLB_WAY_W(WAY_W)
  ) u_xlate (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .cfg_xlate_enable(cfg_xlate_enable),
      .cfg_xlate_base  (cfg_xlate_base),
      .inval_valid     (inval_valid),
      .inval_mask      (inval_mask),
      .inval_done      (inval_done),
      .s_rd_valid      (s_rd_valid),
      .s_rd_ready      (s_rd_ready),
      .s_rd_id         (s_rd_id),
      .s_rd_addr       (s_rd_addr),
      .s_rd_len        (s_rd_len),
      .s_rd_ctx        (s_rd_ctx),
      .s_rd_meta       (s_rd_meta),
      .m_rd_valid      (m_rd_valid),
      .m_rd_ready      (m_rd_ready),
      .m_rd_id         (m_rd_id),
      .m_rd_addr       (m_rd_addr),
      .m_rd_len        (m_rd_len),
      .m_rd_ctx        (m_rd_ctx),
      .s_beat_valid    (s_beat_valid),
      .s_beat_id       (s_beat_id),
      .s_beat_data     (s_beat_data),
      .s_beat_error    (s_beat_error),
      .s_beat_last     (s_beat_last),
      .m_beat_valid    (m_beat_valid),
      .m_beat_id       (m_beat_id),
      .m_beat_data     (m_beat_data),
      .m_beat_error    (m_beat_error),
      .m_beat_last     (m_beat_last),
      .m_fault_valid   (m_fault_valid),
      .m_fault_id      (m_fault_id),
      .id_hold         (id_hold),
      .walk_valid      (walk_valid),
      .walk_ctx        (walk_ctx),
      .fault_valid     (fault_valid),
      .fault_ctx       (fault_ctx),
      .fault_page      (fault_page),
      .fault_kind      (fault_kind)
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
  end

  // one context, page and pair of table entries, chosen freely and then held
  logic [  CW-1:0] ctx_chosen;
  logic [    23:0] vpn_chosen;
  logic [    63:0] level1_chosen;
  logic [    63:0] level2_chosen;
  logic [    27:0] base_chosen;

  always_ff @(posedge clk) begin
    if (!started) begin
      ctx_chosen    <= pick_ctx;
      vpn_chosen    <= pick_vpn;
      level1_chosen <= pick_level1;
      level2_chosen <= pick_level2;
      base_chosen   <= cfg_xlate_base[pick_ctx*28+:28];
    end
  end

  always_comb begin
    if (started) assume (cfg_xlate_base[ctx_chosen*28+:28] == base_chosen);
  end

  wire [ADDR_W-1:0] level1_addr = {base_chosen, 12'h000} + {25'd0, vpn_chosen[23:12], 3'b000};
  wire [ADDR_W-1:0] level2_addr = {level1_chosen[39:12], 12'h000} + {25'd0, vpn_chosen[11:0], 3'b000};

  // The control block sends one invalidation at a time and changes a context's enable or base
  // only in the clock of an invalidation of that context.
  logic inval_pending;
  logic [NUM_CTX-1:0] enable_past;
  logic [NUM_CTX*28-1:0] base_past;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inval_pending <= 1'b0;
    end else if (inval_valid) begin
      inval_pending <= 1'b1;
    end else if (inval_done) begin
      inval_pending <= 1'b0;
    end
    enable_past <= cfg_xlate_enable;
    base_past   <= cfg_xlate_base;
  end

  always_comb begin
    if (rst_n && inval_valid) assume (!inval_pending);
    if (started) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (cfg_xlate_enable[c] != enable_past[c] ||
            cfg_xlate_base[c*28+:28] != base_past[c*28+:28]) begin
          assume (inval_valid && inval_mask[c]);
        end
      end
    end
  end

  // classes of reads at m_rd
  wire pass_read = u_xlate.pass_valid;
  wire tile_read = u_xlate.stage_issue;
  wire walk_read = u_xlate.walk_rd_valid;
  wire accept = u_xlate.accept;

  // Each ID carries at most a metadata read and then a tile read in one lifetime, and the MSHR
  // file frees it only after its reads have returned and id_hold is clear.
  logic [ENTRIES-1:0] meta_used;
  logic [ENTRIES-1:0] tile_used;
  logic [ENTRIES-1:0] held;
  logic [ADDR_W-1:0] held_addr[ENTRIES];
  logic [LEN_W-1:0] held_len[ENTRIES];
  logic [CW-1:0] held_ctx[ENTRIES];
  logic [COUNT_W-1:0] count[ENTRIES];

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (!rst_n) begin
        meta_used[i] <= 1'b0;
        tile_used[i] <= 1'b0;
        held[i] <= 1'b0;
      end else begin
        if (free_valid && free_id == IW'(i)) begin
          meta_used[i] <= 1'b0;
          tile_used[i] <= 1'b0;
        end
        if (s_rd_valid && s_rd_id == IW'(i)) begin
          if (s_rd_meta) meta_used[i] <= 1'b1;
          else tile_used[i] <= 1'b1;
        end
        if ((tile_read && u_xlate.stage_id_reg == IW'(i)) ||
            (m_fault_valid && m_fault_id == IW'(i))) begin
          held[i] <= 1'b0;
        end
        if (accept && s_rd_id == IW'(i)) held[i] <= 1'b1;
      end
      if (accept && s_rd_id == IW'(i)) begin
        held_addr[i] <= s_rd_addr;
        held_len[i]  <= s_rd_len;
        held_ctx[i]  <= s_rd_ctx;
      end
    end
  end

  always_comb begin
    if (rst_n && s_rd_valid) begin
      assume (s_rd_ready[s_rd_ctx]);
      assume (s_rd_len <= LEN_W'(1));
      assume (!tile_used[s_rd_id]);
      if (s_rd_meta) assume (!meta_used[s_rd_id]);
      else assume (s_rd_addr[7:0] == 8'h00);
      assume (!(free_valid && free_id == s_rd_id));
    end
    if (rst_n && free_valid) begin
      assume (meta_used[free_id] || tile_used[free_id]);
      assume (count[free_id] == '0 && !held[free_id] && !id_hold[free_id]);
      assume (!(m_rd_valid && m_rd_id == free_id));
    end
  end

  // Reads of one ID return in issue order, each with the beats of its length. Walk reads and the
  // reads of the chosen table entries are marked.
  logic [DEPTH-1:0] kind_walk[ENTRIES];
  logic [DEPTH-1:0] at_level1[ENTRIES];
  logic [DEPTH-1:0] at_level2[ENTRIES];
  logic [LEN_W-1:0] read_len[ENTRIES][DEPTH];
  logic [LEN_W-1:0] beats_seen[ENTRIES];

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic pop;
      logic push;
      logic [COUNT_W-1:0] count_now;
      pop  = s_beat_valid && s_beat_id == IW'(i) && s_beat_last;
      push = m_rd_valid && m_rd_id == IW'(i);
      count_now = count[i];
      if (pop) begin
        kind_walk[i] <= kind_walk[i] >> 1;
        at_level1[i] <= at_level1[i] >> 1;
        at_level2[i] <= at_level2[i] >> 1;
        for (int d = 0; d < DEPTH - 1; d++) read_len[i][d] <= read_len[i][d+1];
        count_now = count_now - COUNT_W'(1);
      end
      if (push && count_now < COUNT_W'(DEPTH)) begin
        kind_walk[i][count_now[1:0]] <= walk_read;
        at_level1[i][count_now[1:0]] <= walk_read && m_rd_addr == {level1_addr[ADDR_W-1:5], 5'd0};
        at_level2[i][count_now[1:0]] <= walk_read && m_rd_addr == {level2_addr[ADDR_W-1:5], 5'd0};
        read_len[i][count_now[1:0]] <= m_rd_len;
        count_now = count_now + COUNT_W'(1);
      end
      if (!rst_n) begin
        count[i] <= '0;
        kind_walk[i] <= '0;
      end else begin
        count[i] <= count_now;
      end
      if (!rst_n || pop) begin
        beats_seen[i] <= '0;
      end else if (s_beat_valid && s_beat_id == IW'(i)) begin
        beats_seen[i] <= beats_seen[i] + LEN_W'(1);
      end
    end
  end

  wire beat_walk = kind_walk[s_beat_id][0];

  // Memory holds the chosen level-1 entry for the chosen page in the chosen context's table and
  // the chosen level-2 entry in the table that it names.
  always_comb begin
    if (rst_n && s_beat_valid) begin
      assume (count[s_beat_id] != '0);
      assume (s_beat_last == (beats_seen[s_beat_id] == read_len[s_beat_id][0]));
      if (!s_beat_error && at_level1[s_beat_id][0]) begin
        assume (s_beat_data[level1_addr[4:3]*64+:64] == level1_chosen);
      end
      if (!s_beat_error && at_level2[s_beat_id][0]) begin
        assume (s_beat_data[level2_addr[4:3]*64+:64] == level2_chosen);
      end
    end
  end

  // walk slots
  logic [1:0] slot_state[SLOTS];
  logic [SLOTS-1:0] slot_live;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_state[s] = u_xlate.u_walk.state_reg[s];
      slot_live[s]  = slot_state[s] != SLOT_FREE && !u_xlate.u_walk.zombie_reg[s];
    end
  end

  // walk merging
  wire look_valid = u_xlate.look_valid;
  wire [CW-1:0] look_ctx = u_xlate.stage_ctx_reg;
  wire [23:0] look_vpn = u_xlate.stage_vpn;
  wire look_inval = inval_valid && inval_mask[look_ctx];
  logic walk_shared;
  logic [1:0] look_walking;

  always_comb begin
    walk_shared = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (slot_live[2*c] && slot_live[2*c+1] &&
          u_xlate.u_walk.vpn_reg[2*c] == u_xlate.u_walk.vpn_reg[2*c+1]) begin
        walk_shared = 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      look_walking[k] = slot_live[2*look_ctx+k] && u_xlate.u_walk.vpn_reg[2*look_ctx+k] == look_vpn;
    end
  end

  // waiting reads
  logic waiter_lost;
  logic state_mixed;

  always_comb begin
    waiter_lost = 1'b0;
    state_mixed = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (u_xlate.wait_reg[i] &&
          !slot_live[{u_xlate.ctx_reg[i], u_xlate.wait_slot_reg[i]}]) begin
        waiter_lost = 1'b1;
      end
      if (3'(u_xlate.go_reg[i]) + 3'(u_xlate.wait_reg[i]) + 3'(u_xlate.fail_reg[i]) > 3'd1) begin
        state_mixed = 1'b1;
      end
    end
  end

  logic [ENTRIES-1:0] wait_past;
  logic past_valid = 1'b0;
  logic wait_unresolved;
  logic state_orphan;

  always_ff @(posedge clk) begin
    wait_past  <= u_xlate.wait_reg;
    past_valid <= rst_n;
  end

  always_comb begin
    wait_unresolved = 1'b0;
    state_orphan = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (past_valid && wait_past[i] && !u_xlate.wait_reg[i] &&
          u_xlate.go_reg[i] == u_xlate.fail_reg[i]) begin
        wait_unresolved = 1'b1;
      end
      if ((u_xlate.go_reg[i] || u_xlate.wait_reg[i] || u_xlate.fail_reg[i]) && !held[i]) begin
        state_orphan = 1'b1;
      end
    end
  end

  logic [ENTRIES-1:0] released;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (!rst_n || (accept && s_rd_id == IW'(i))) released[i] <= 1'b0;
      else if (past_valid && wait_past[i] && !u_xlate.wait_reg[i] && u_xlate.go_reg[i]) begin
        released[i] <= 1'b1;
      end
    end
  end

  // id_hold
  logic hold_missing;

  always_comb begin
    hold_missing = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (kind_walk[i] != '0 && !id_hold[i]) hold_missing = 1'b1;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state[s] == SLOT_READ && !id_hold[u_xlate.u_walk.id_reg[s]]) hold_missing = 1'b1;
    end
  end

  wire [IW-1:0] tile_id = u_xlate.stage_id_reg;
  wire tile_chosen = held_ctx[tile_id] == ctx_chosen &&
      held_addr[tile_id][ADDR_W-1:16] == vpn_chosen;

  always_comb begin
    if (reset_seen && rst_n) begin
      // one walk per context and page, joined by every miss on it
      walk_unique : assert (!walk_shared);
      if (look_valid && !look_inval && look_walking != 2'b00) begin
        miss_joins :
        assert (!u_xlate.u_walk.look_start && !u_xlate.look_queue &&
                (u_xlate.look_go || u_xlate.look_fail ||
                 (u_xlate.look_wait && look_walking[u_xlate.look_slot])));
      end
    end
  end

`ifndef MERGE
  always_comb begin
    if (reset_seen && rst_n) begin
      // reads at m_rd
      read_room : assert (!m_rd_valid || count[m_rd_id] < COUNT_W'(DEPTH));
      one_source : assert (3'(pass_read) + 3'(tile_read) + 3'(walk_read) <= 3'd1);
      if (s_rd_valid && !accept) begin
        passed_through : assert (pass_read && m_rd_id == s_rd_id && m_rd_addr == s_rd_addr &&
                                 m_rd_len == s_rd_len && m_rd_ctx == s_rd_ctx);
      end

      // a held tile read leaves once, on m_rd or on m_fault
      if (accept) begin
        accept_free : assert (!held[s_rd_id]);
      end
      if (tile_read) begin
        tile_held : assert (held[tile_id] && m_rd_id == tile_id && m_rd_ctx == held_ctx[tile_id]);
      end
      if (m_fault_valid) begin
        fault_held : assert (held[m_fault_id] && !(tile_read && tile_id == m_fault_id));
      end
      if (walk_read) begin
        walk_while_held : assert (held[m_rd_id] && m_rd_ctx == held_ctx[m_rd_id]);
      end

      // a waiting read waits on a live walk of its context, and ends released or failed
      waiter_has_walk : assert (!waiter_lost);
      one_state : assert (!state_mixed);
      wait_ends : assert (!wait_unresolved);
      state_held : assert (!state_orphan);

      // walk beats stay in the unit
      if (s_beat_valid && beat_walk) begin
        walk_beat_absorbed : assert (!m_beat_valid && s_beat_last);
      end
      if (s_beat_valid && !beat_walk) begin
        other_beat_passed : assert (m_beat_valid && m_beat_id == s_beat_id &&
                                    m_beat_last == s_beat_last);
      end

      // an ID with a walk read queued or in flight is held
      hold_covers_walks : assert (!hold_missing);

      // a translated tile read of the chosen page leaves with the page the table gives
      if (tile_read && tile_chosen && cfg_xlate_enable[ctx_chosen]) begin
        tile_page :
        assert (level1_chosen[0] && level2_chosen[0] &&
                m_rd_addr == {level2_chosen[39:16], held_addr[tile_id][15:0]} &&
                m_rd_len == held_len[tile_id]);
      end
      if (tile_read && !cfg_xlate_enable[held_ctx[tile_id]]) begin
        tile_untranslated : assert (m_rd_addr == held_addr[tile_id]);
      end
    end
  end
`endif

  // traces that the bounded check must reach
  always_comb begin
    if (reset_seen && rst_n) begin
      released_page_left : cover (tile_read && tile_chosen && cfg_xlate_enable[ctx_chosen] &&
                                  released[tile_id]);
      miss_joined : cover (look_valid && !look_inval && look_walking != 2'b00 && u_xlate.look_wait);
      waits_for_slot : cover (u_xlate.look_queue);
      level2_answer : cover (s_beat_valid && beat_walk && at_level2[s_beat_id][0] && !s_beat_error);
      beat_ahead_of_walk : cover (s_beat_valid && !beat_walk && kind_walk[s_beat_id] != '0);
      waiter_failed : cover (m_fault_valid);
      waiter_discarded : cover ((u_xlate.discard_here & u_xlate.wait_reg) != '0);
      queued_read_walks : cover (u_xlate.u_walk.look_start && u_xlate.stage_prio);
      entry_replaced : cover (u_xlate.inst_valid &&
                              u_xlate.u_tlb.valid_reg[{u_xlate.inst_ctx, u_xlate.tlb_victim}]);
    end
  end

endmodule
