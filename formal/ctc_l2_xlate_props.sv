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

  // One context and page are chosen freely and then held. The table base and the two table
  // entries of that page are chosen again at every invalidation of the context, which covers a
  // remapping announced by the invalidation.
  logic [  CW-1:0] ctx_chosen;
  logic [    23:0] vpn_chosen;
  logic [    63:0] level1_chosen;
  logic [    63:0] level2_chosen;
  logic [    27:0] base_chosen;
  wire             inval_chosen = inval_valid && inval_mask[ctx_chosen];

  always_ff @(posedge clk) begin
    if (!started) begin
      ctx_chosen    <= pick_ctx;
      vpn_chosen    <= pick_vpn;
      level1_chosen <= pick_level1;
      level2_chosen <= pick_level2;
      base_chosen   <= cfg_xlate_base[pick_ctx*28+:28];
    end else if (inval_chosen) begin
      level1_chosen <= pick_level1;
      level2_chosen <= pick_level2;
      base_chosen   <= cfg_xlate_base[ctx_chosen*28+:28];
    end
  end

  always_comb begin
    if (started && !inval_chosen) assume (cfg_xlate_base[ctx_chosen*28+:28] == base_chosen);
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
  wire tile_pass = pass_read && !s_rd_meta;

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

  // Reads of one ID return in issue order, each with the beats of its length. Walk reads, tile
  // reads and the reads of the chosen table entries are marked. An invalidation of the chosen
  // context clears the table marks, so the answer of a read sent before it is free.
  logic [DEPTH-1:0] kind_walk[ENTRIES];
  logic [DEPTH-1:0] kind_tile[ENTRIES];
  logic [DEPTH-1:0] at_level1[ENTRIES];
  logic [DEPTH-1:0] at_level2[ENTRIES];
  logic [LEN_W-1:0] read_len[ENTRIES][DEPTH];
  logic [LEN_W-1:0] beats_seen[ENTRIES];
  logic [ENTRIES-1:0] tile_sent;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic pop;
      logic push;
      logic [COUNT_W-1:0] count_now;
      logic [DEPTH-1:0] walk_now;
      logic [DEPTH-1:0] tile_now;
      logic [DEPTH-1:0] level1_now;
      logic [DEPTH-1:0] level2_now;
      pop = s_beat_valid && s_beat_id == IW'(i) && s_beat_last;
      push = m_rd_valid && m_rd_id == IW'(i);
      count_now = count[i];
      walk_now = kind_walk[i];
      tile_now = kind_tile[i];
      level1_now = at_level1[i];
      level2_now = at_level2[i];
      if (pop) begin
        walk_now = walk_now >> 1;
        tile_now = tile_now >> 1;
        level1_now = level1_now >> 1;
        level2_now = level2_now >> 1;
        for (int d = 0; d < DEPTH - 1; d++) read_len[i][d] <= read_len[i][d+1];
        count_now = count_now - COUNT_W'(1);
      end
      if (push && count_now < COUNT_W'(DEPTH)) begin
        walk_now[count_now[1:0]] = walk_read;
        tile_now[count_now[1:0]] = tile_read || tile_pass;
        level1_now[count_now[1:0]] = walk_read && m_rd_addr == {level1_addr[ADDR_W-1:5], 5'd0};
        level2_now[count_now[1:0]] = walk_read && m_rd_addr == {level2_addr[ADDR_W-1:5], 5'd0};
        read_len[i][count_now[1:0]] <= m_rd_len;
        count_now = count_now + COUNT_W'(1);
      end
      if (inval_chosen) begin
        level1_now = '0;
        level2_now = '0;
      end
      if (!rst_n) begin
        count[i] <= '0;
        kind_walk[i] <= '0;
        kind_tile[i] <= '0;
        at_level1[i] <= '0;
        at_level2[i] <= '0;
        tile_sent[i] <= 1'b0;
      end else begin
        count[i] <= count_now;
        kind_walk[i] <= walk_now;
        kind_tile[i] <= tile_now;
        at_level1[i] <= level1_now;
        at_level2[i] <= level2_now;
        if (free_valid && free_id == IW'(i)) tile_sent[i] <= 1'b0;
        if (tile_read && u_xlate.stage_id_reg == IW'(i)) tile_sent[i] <= 1'b1;
        if (tile_pass && s_rd_id == IW'(i)) tile_sent[i] <= 1'b1;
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

  // slot queue, with the place of every queued read
  wire push_queue = u_xlate.look_queue;
  wire pop_queue = u_xlate.pop_valid;
  wire [CW-1:0] pop_ctx = u_xlate.pop_ctx;
  logic [ENTRIES-1:0] queued;
  logic [IW-1:0] queue_place[ENTRIES];
  logic [IW:0] queue_length[NUM_CTX];

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (!rst_n) begin
        queued[i] <= 1'b0;
      end else if (push_queue && u_xlate.stage_id_reg == IW'(i)) begin
        queued[i] <= 1'b1;
        queue_place[i] <= queue_length[u_xlate.stage_ctx_reg][IW-1:0];
      end else if (pop_queue && queued[i] && held_ctx[i] == pop_ctx) begin
        if (queue_place[i] == '0) queued[i] <= 1'b0;
        queue_place[i] <= queue_place[i] - IW'(1);
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!rst_n) begin
        queue_length[c] <= '0;
      end else begin
        queue_length[c] <= queue_length[c] + (IW+1)'(push_queue && u_xlate.stage_ctx_reg == CW'(c)) -
            (IW+1)'(pop_queue && pop_ctx == CW'(c));
      end
    end
  end

  // invariants over the unit state
  logic [ENTRIES-1:0] in_stage;
  logic [ENTRIES-1:0] fault_out;
  logic [ENTRIES-1:0] bad_states;
  logic [ENTRIES-1:0] bad_held_fields;
  logic [ENTRIES-1:0] bad_lifetime;
  logic [ENTRIES-1:0] bad_wait;
  logic [ENTRIES-1:0] bad_queue_order;
  logic [ENTRIES-1:0] bad_tracking;
  logic [ENTRIES-1:0] bad_queue_links;
  logic [SLOTS-1:0] bad_slot_owner;
  logic [SLOTS-1:0] bad_slot_read;
  logic [SLOTS-1:0] bad_slot_chosen;
  logic [NUM_CTX-1:0] bad_siblings;
  logic [NUM_CTX-1:0] bad_queue_length;
  logic bad_stage;
  logic bad_ports;
  logic bad_tlb_chosen;
  logic bad_level1_chosen;

  always_comb begin
    bad_stage = 1'b0;
    bad_ports = 1'b0;
    bad_tlb_chosen = 1'b0;
    bad_level1_chosen = 1'b0;

    // one port user per clock
    if (u_xlate.stage_valid_reg && !u_xlate.own_use_reg) bad_ports = 1'b1;
    if (u_xlate.u_walk.pick_valid_reg && !u_xlate.own_use_reg) bad_ports = 1'b1;
    if (u_xlate.stage_valid_reg && u_xlate.u_walk.pick_valid_reg) bad_ports = 1'b1;
    if (push_queue && pop_queue && pop_ctx == u_xlate.stage_ctx_reg) bad_ports = 1'b1;

    // lookup stage against the held read
    if (u_xlate.stage_valid_reg) begin
      if (u_xlate.stage_ctx_reg != held_ctx[tile_id] || u_xlate.read_wait[tile_id]) bad_stage = 1'b1;
      if (u_xlate.stage_held_reg) begin
        if (u_xlate.park_rdata != {held_addr[tile_id][ADDR_W-1:8], held_len[tile_id]}) begin
          bad_stage = 1'b1;
        end
      end else if (u_xlate.stage_tile_reg != held_addr[tile_id][ADDR_W-1:8] ||
                   u_xlate.stage_len_reg != held_len[tile_id]) begin
        bad_stage = 1'b1;
      end
    end

    for (int i = 0; i < ENTRIES; i++) begin
      logic [2:0] states;
      logic [CW:0] slot_index;
      logic [1:0] code[DEPTH];
      logic [COUNT_W-1:0] walks;
      in_stage[i] = u_xlate.stage_valid_reg && tile_id == IW'(i);
      fault_out[i] = u_xlate.m_fault_valid_reg && u_xlate.m_fault_id_reg == IW'(i);

      // a held read is in exactly one place
      states = 3'(in_stage[i]) + 3'(u_xlate.go_reg[i]) + 3'(u_xlate.wait_reg[i]) +
          3'(u_xlate.fail_reg[i]) + 3'(queued[i]) + 3'(fault_out[i]);
      bad_states[i] = states != 3'(held[i]) ||
          (u_xlate.prio_reg[i] && !(u_xlate.go_reg[i] || in_stage[i]));

      // fields of a held read
      bad_held_fields[i] = held[i] &&
          (u_xlate.ctx_reg[i] != held_ctx[i] || held_addr[i][7:0] != 8'h00 ||
           u_xlate.u_park.g_flops.mem_reg[i] != {held_addr[i][ADDR_W-1:8], held_len[i]});

      // one lifetime of the id
      bad_lifetime[i] = (held[i] && (!tile_used[i] || tile_sent[i])) ||
          (tile_sent[i] && (!tile_used[i] || u_xlate.read_wait[i])) ||
          (!tile_used[i] && count[i] > COUNT_W'(1));

      // a waiting read names a live walk of its page
      slot_index = {u_xlate.ctx_reg[i], u_xlate.wait_slot_reg[i]};
      bad_wait[i] = u_xlate.wait_reg[i] &&
          (!slot_live[slot_index] ||
           u_xlate.u_walk.vpn_reg[slot_index] != held_addr[i][ADDR_W-1:16]);

      // reads of the id in flight: metadata, walk and tile read, in that order
      walks = '0;
      bad_queue_order[i] = count[i] > COUNT_W'(3);
      for (int d = 0; d < DEPTH; d++) begin
        code[d] = kind_walk[i][d] ? 2'd1 : kind_tile[i][d] ? 2'd2 : 2'd0;
        walks = walks + COUNT_W'(kind_walk[i][d]);
        if (COUNT_W'(d) >= count[i] && (kind_walk[i][d] || kind_tile[i][d])) begin
          bad_queue_order[i] = 1'b1;
        end
        if (COUNT_W'(d) < count[i]) begin
          if (kind_walk[i][d] && kind_tile[i][d]) bad_queue_order[i] = 1'b1;
          if (code[d] == 2'd0 && !meta_used[i]) bad_queue_order[i] = 1'b1;
          if (kind_tile[i][d] && !tile_sent[i]) bad_queue_order[i] = 1'b1;
          if (kind_walk[i][d] && read_len[i][d] != '0) bad_queue_order[i] = 1'b1;
        end
      end
      for (int d = 0; d < DEPTH - 1; d++) begin
        if (COUNT_W'(d + 1) < count[i] && code[d] >= code[d+1]) bad_queue_order[i] = 1'b1;
      end
      if (count[i] == '0 ? beats_seen[i] != '0 : beats_seen[i] > read_len[i][0]) begin
        bad_queue_order[i] = 1'b1;
      end

      // beat tracking of the unit against the reads in flight
      bad_tracking[i] = u_xlate.u_track.walk_out_reg[i] != (kind_walk[i] != '0) ||
          u_xlate.u_track.ahead_reg[i] != (kind_walk[i] != '0 && !kind_walk[i][0]) ||
          COUNT_W'(u_xlate.u_track.through_reg[i]) != count[i] - walks;
      begin
        logic waiting_slot;
        waiting_slot = 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_state[s] == SLOT_WAIT && u_xlate.u_walk.id_reg[s] == IW'(i)) waiting_slot = 1'b1;
        end
        if ((kind_walk[i] != '0) != waiting_slot) bad_tracking[i] = 1'b1;
      end

      // slot queue links
      bad_queue_links[i] = 1'b0;
      if (queued[i]) begin
        if ((IW+1)'(queue_place[i]) >= queue_length[held_ctx[i]]) bad_queue_links[i] = 1'b1;
        if (queue_place[i] == '0 && u_xlate.u_queue.head_reg[held_ctx[i]] != IW'(i)) begin
          bad_queue_links[i] = 1'b1;
        end
        if ((IW+1)'(queue_place[i]) + (IW+1)'(1) == queue_length[held_ctx[i]] &&
            u_xlate.u_queue.tail_reg[held_ctx[i]] != IW'(i)) begin
          bad_queue_links[i] = 1'b1;
        end
        for (int j = 0; j < ENTRIES; j++) begin
          if (j != i && queued[j] && held_ctx[j] == held_ctx[i]) begin
            if (queue_place[j] == queue_place[i]) bad_queue_links[i] = 1'b1;
            if ((IW+1)'(queue_place[j]) == (IW+1)'(queue_place[i]) + (IW+1)'(1) &&
                u_xlate.u_queue.next_reg[i] != IW'(j)) begin
              bad_queue_links[i] = 1'b1;
            end
          end
        end
      end
    end

    for (int c = 0; c < NUM_CTX; c++) begin
      logic [IW:0] members;
      members = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        members = members + (IW+1)'(queued[i] && held_ctx[i] == CW'(c));
      end
      bad_queue_length[c] = members != queue_length[c] ||
          u_xlate.u_queue.nonempty_reg[c] != (queue_length[c] != '0);
    end

    for (int s = 0; s < SLOTS; s++) begin
      logic [IW-1:0] owner;
      owner = u_xlate.u_walk.id_reg[s];

      // a busy slot belongs to the lifetime of its id, and a live one to the read waiting on it
      bad_slot_owner[s] = slot_state[s] != SLOT_FREE &&
          (!tile_used[owner] || held_ctx[owner] != CW'(s / 2));
      if (slot_live[s] && !(u_xlate.wait_reg[owner] && u_xlate.ctx_reg[owner] == CW'(s / 2) &&
                            u_xlate.wait_slot_reg[owner] == s[0])) begin
        bad_slot_owner[s] = 1'b1;
      end
      if (slot_state[s] == 2'd3) bad_slot_owner[s] = 1'b1;

      // the read of a discarded walk that has a read to send waits for it to leave
      if (slot_state[s] == SLOT_READ && !slot_live[s] && !u_xlate.go_reg[owner]) begin
        bad_slot_owner[s] = 1'b1;
      end

      // the read of a waiting slot is in flight
      bad_slot_read[s] = slot_state[s] == SLOT_WAIT && kind_walk[owner] == '0;

      // a live walk of the chosen context reads the chosen entries
      bad_slot_chosen[s] = 1'b0;
      if (slot_live[s] && CW'(s / 2) == ctx_chosen) begin
        if (!u_xlate.u_walk.level_reg[s] &&
            u_xlate.u_walk.vpn_reg[s][23:12] == vpn_chosen[23:12]) begin
          if (u_xlate.u_walk.addr_reg[s] != level1_addr[ADDR_W-1:5]) bad_slot_chosen[s] = 1'b1;
          if (slot_state[s] == SLOT_WAIT && (kind_walk[owner] & ~at_level1[owner]) != '0) begin
            bad_slot_chosen[s] = 1'b1;
          end
        end
        if (u_xlate.u_walk.level_reg[s] && u_xlate.u_walk.vpn_reg[s] == vpn_chosen) begin
          if (u_xlate.u_walk.addr_reg[s] != level2_addr[ADDR_W-1:5] || !level1_chosen[0]) begin
            bad_slot_chosen[s] = 1'b1;
          end
          if (slot_state[s] == SLOT_WAIT && (kind_walk[owner] & ~at_level2[owner]) != '0) begin
            bad_slot_chosen[s] = 1'b1;
          end
        end
      end
    end

    // two busy slots of one id: the older is discarded and the younger waits to send
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [1:0] busy;
      logic [1:0] younger;
      logic same_id;
      busy[0] = slot_state[2*c] != SLOT_FREE;
      busy[1] = slot_state[2*c+1] != SLOT_FREE;
      younger[0] = u_xlate.u_walk.younger_reg[2*c];
      younger[1] = u_xlate.u_walk.younger_reg[2*c+1];
      same_id = u_xlate.u_walk.id_reg[2*c] == u_xlate.u_walk.id_reg[2*c+1];
      bad_siblings[c] = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (busy[k] && younger[k] && !(busy[1-k] && same_id)) bad_siblings[c] = 1'b1;
        if (busy[0] && busy[1] && same_id && younger[k] &&
            (younger[1-k] || slot_state[2*c+k] != SLOT_READ ||
             !u_xlate.u_walk.zombie_reg[2*c+1-k])) begin
          bad_siblings[c] = 1'b1;
        end
      end
      if (busy[0] && busy[1] && same_id && younger == 2'b00) bad_siblings[c] = 1'b1;
    end

    // micro-TLB and cached level-1 entry of the chosen context
    for (int c = 0; c < NUM_CTX; c++) begin
      if (32'(u_xlate.u_tlb.victim_reg[c]) >= WAYS) bad_tlb_chosen = 1'b1;
    end
    for (int w = 0; w < WAYS; w++) begin
      if (u_xlate.u_tlb.valid_reg[ctx_chosen*WAYS+w] &&
          u_xlate.u_tlb.vpn_reg[ctx_chosen*WAYS+w] == vpn_chosen &&
          (u_xlate.u_tlb.page_reg[ctx_chosen*WAYS+w] != level2_chosen[39:16] ||
           !level1_chosen[0] || !level2_chosen[0])) begin
        bad_tlb_chosen = 1'b1;
      end
    end
    if (u_xlate.u_walk.l1_valid_reg[ctx_chosen] &&
        u_xlate.u_walk.l1_tag_reg[ctx_chosen] == vpn_chosen[23:12] &&
        (u_xlate.u_walk.l1_table_reg[ctx_chosen] != level1_chosen[39:12] || !level1_chosen[0])) begin
      bad_level1_chosen = 1'b1;
    end
  end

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

      // invariants
      ports_shared : assert (!bad_ports);
      stage_contents : assert (!bad_stage);
      held_states : assert (bad_states == '0);
      held_fields : assert (bad_held_fields == '0);
      id_lifetime : assert (bad_lifetime == '0);
      wait_on_page : assert (bad_wait == '0);
      reads_in_order : assert (bad_queue_order == '0);
      beats_tracked : assert (bad_tracking == '0);
      queue_links : assert (bad_queue_links == '0);
      queue_length_kept : assert (bad_queue_length == '0);
      slot_owner : assert (bad_slot_owner == '0);
      slot_read_out : assert (bad_slot_read == '0);
      slot_siblings : assert (bad_siblings == '0);
      slot_chosen : assert (bad_slot_chosen == '0);
      tlb_chosen : assert (!bad_tlb_chosen);
      level1_cached : assert (!bad_level1_chosen);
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
