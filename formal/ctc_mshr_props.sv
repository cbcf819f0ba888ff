`include "ctc_defs.vh"

// reduced sizes, with 8 or 4 entries
`ifdef SIZE_4
`define FORMAL_ENTRIES 4
`define FORMAL_ENTRY_W 2
`define FORMAL_TARGETS 16
`define FORMAL_TARGET_W 4
`define FORMAL_QUOTA_W 3
`else
`define FORMAL_ENTRIES 8
`define FORMAL_ENTRY_W 3
`define FORMAL_TARGETS 32
`define FORMAL_TARGET_W 5
`define FORMAL_QUOTA_W 4
`endif
`define FORMAL_CONTEXTS 3
`define FORMAL_RETRY_DEPTH 8
`define FORMAL_RETRY_PTR_W 3
`define FORMAL_META_SLOTS 2
`define FORMAL_META_SLOT_W 1

module ctc_mshr_props #(
    parameter ENTRIES     = `FORMAL_ENTRIES,
    parameter IW          = `FORMAL_ENTRY_W,
    parameter TARGETS     = `FORMAL_TARGETS,
    parameter TARGET_W    = `FORMAL_TARGET_W,
    parameter NUM_CTX     = `FORMAL_CONTEXTS,
    parameter QW          = `FORMAL_QUOTA_W,
    parameter RETRY_DEPTH = `FORMAL_RETRY_DEPTH,
    parameter RETRY_PTR_W = `FORMAL_RETRY_PTR_W,
    parameter META_SLOTS  = `FORMAL_META_SLOTS,
    parameter META_SLOT_W = `FORMAL_META_SLOT_W
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   enable,
    input logic [                 NUM_CTX*QW-1:0] cfg_quota,
    input logic [                 NUM_CTX*QW-1:0] cfg_floor,
    input logic                                   bcast_valid,
    input logic [                `CTC_SLOT_W-1:0] bcast_slot,
    input logic [                `CTC_DESC_W-1:0] bcast_desc,
    input logic                                   s_miss_valid,
    input logic [                 `CTC_REQ_W-1:0] s_miss_data,
    input logic                                   s_miss_outdated,
    input logic                                   m_retry_ready,
    input logic                                   m_inst_ready,
    input logic                                   s_inst_done_valid,
    input logic [                         IW-1:0] s_inst_done_entry,
    input logic                                   m_fill_ready,
    input logic [                    NUM_CTX-1:0] m_rd_ready,
    input logic                                   s_beat_valid,
    input logic [                         IW-1:0] s_beat_id,
    input logic [            `CTC_AXI_DATA_W-1:0] s_beat_data,
    input logic                                   s_beat_error,
    input logic                                   s_beat_last,
    input logic                                   s_fault_valid,
    input logic [                         IW-1:0] s_fault_id,
    input logic [                    ENTRIES-1:0] id_hold,
    input logic                                   s_look_valid,
    input logic                                   s_look_hit,
    input logic [                            3:0] s_look_code,
    input logic                                   m_meta_inst_ready,
    input logic                                   s_meta_inst_done_valid,
    input logic [                META_SLOT_W-1:0] s_meta_inst_done_tag,
    input logic [                         IW-1:0] pick_entry,
    input logic [`CTC_L1_ID_W+`CTC_MISS_ID_W-1:0] pick_target
);

  localparam KEY_W = `CTC_SLOT_W + `CTC_VER_W + `CTC_TILE_ADDR_W;
  localparam TARGET_ID_W = `CTC_L1_ID_W + `CTC_MISS_ID_W;
  localparam LIST_W = IW + 2;

  logic                        init_done;
  logic                        m_retry_valid;
  logic [      `CTC_REQ_W-1:0] m_retry_data;
  logic                        m_inst_valid;
  logic [              IW-1:0] m_inst_entry;
  logic [     `CTC_SLOT_W-1:0] m_inst_slot;
  logic [      `CTC_VER_W-1:0] m_inst_version;
  logic [      `CTC_CTX_W-1:0] m_inst_ctx;
  logic [`CTC_TILE_ADDR_W-1:0] m_inst_tile;
  logic                        m_inst_line;
  logic [     `CTC_LINE_W-1:0] m_inst_data;
  logic                        m_fill_valid;
  logic [     `CTC_FILL_W-1:0] m_fill_data;
  logic                        m_rd_valid;
  logic [              IW-1:0] m_rd_id;
  logic [     `CTC_ADDR_W-1:0] m_rd_addr;
  logic [  `CTC_AXI_LEN_W-1:0] m_rd_len;
  logic [      `CTC_CTX_W-1:0] m_rd_ctx;
  logic                        m_rd_meta;
  logic [         NUM_CTX-1:0] ctx_blocked;
  logic                        err_decode;
  logic                        err_read;
  logic                        err_meta_read;
  logic                        m_look_valid;
  logic [                34:0] m_look_line;
  logic [     `CTC_SLOT_W-1:0] m_look_slot;
  logic [      `CTC_VER_W-1:0] m_look_version;
  logic [                 5:0] m_look_nibble;
  logic                        m_meta_inst_valid;
  logic [                34:0] m_meta_inst_line;
  logic [     `CTC_SLOT_W-1:0] m_meta_inst_slot;
  logic [      `CTC_VER_W-1:0] m_meta_inst_version;
  logic [      `CTC_CTX_W-1:0] m_meta_inst_ctx;
  logic [ `CTC_AXI_DATA_W-1:0] m_meta_inst_data;
  logic [     META_SLOT_W-1:0] m_meta_inst_tag;

  // The tag pipeline and the crossbar are shortened to one stage each, which sizes the retry
  // store at eight requests per context. Nothing else depends on those depths.
  ctc_mshr #(
      .ENTRIES    (ENTRIES),
      .ENTRY_W    (IW),
      .TARGETS    (TARGETS),
      .TARGET_W   (TARGET_W),
      .NUM_CTX    (NUM_CTX),
      .QUOTA_W    (QW),
      .TAG_STAGES (1),
      .XBAR_STAGES(0),
      .RETRY_DEPTH(RETRY_DEPTH),
      .RETRY_PTR_W(RETRY_PTR_W),
      .META_SLOTS (META_SLOTS),
      .META_SLOT_W(META_SLOT_W)
  ) u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .enable                (enable),
      .init_done             (init_done),
      .cfg_quota             (cfg_quota),
      .cfg_floor             (cfg_floor),
      .bcast_valid           (bcast_valid),
      .bcast_slot            (bcast_slot),
      .bcast_desc            (bcast_desc),
      .s_miss_valid          (s_miss_valid),
      .s_miss_data           (s_miss_data),
      .s_miss_outdated       (s_miss_outdated),
      .m_retry_valid         (m_retry_valid),
      .m_retry_ready         (m_retry_ready),
      .m_retry_data          (m_retry_data),
      .m_inst_valid          (m_inst_valid),
      .m_inst_ready          (m_inst_ready),
      .m_inst_entry          (m_inst_entry),
      .m_inst_slot           (m_inst_slot),
      .m_inst_version        (m_inst_version),
      .m_inst_ctx            (m_inst_ctx),
      .m_inst_tile           (m_inst_tile),
      .m_inst_line           (m_inst_line),
      .m_inst_data           (m_inst_data),
      .s_inst_done_valid     (s_inst_done_valid),
      .s_inst_done_entry     (s_inst_done_entry),
      .m_fill_valid          (m_fill_valid),
      .m_fill_ready          (m_fill_ready),
      .m_fill_data           (m_fill_data),
      .m_rd_valid            (m_rd_valid),
      .m_rd_ready            (m_rd_ready),
      .m_rd_id               (m_rd_id),
      .m_rd_addr             (m_rd_addr),
      .m_rd_len              (m_rd_len),
      .m_rd_ctx              (m_rd_ctx),
      .m_rd_meta             (m_rd_meta),
      .s_beat_valid          (s_beat_valid),
      .s_beat_id             (s_beat_id),
      .s_beat_data           (s_beat_data),
      .s_beat_error          (s_beat_error),
      .s_beat_last           (s_beat_last),
      .s_fault_valid         (s_fault_valid),
      .s_fault_id            (s_fault_id),
      .id_hold               (id_hold),
      .m_look_valid          (m_look_valid),
      .m_look_line           (m_look_line),
      .m_look_slot           (m_look_slot),
      .m_look_version        (m_look_version),
      .m_look_nibble         (m_look_nibble),
      .s_look_valid          (s_look_valid),
      .s_look_hit            (s_look_hit),
      .s_look_code           (s_look_code),
      .m_meta_inst_valid     (m_meta_inst_valid),
      .m_meta_inst_ready     (m_meta_inst_ready),
      .m_meta_inst_line      (m_meta_inst_line),
      .m_meta_inst_slot      (m_meta_inst_slot),
      .m_meta_inst_version   (m_meta_inst_version),
      .m_meta_inst_ctx       (m_meta_inst_ctx),
      .m_meta_inst_data      (m_meta_inst_data),
      .m_meta_inst_tag       (m_meta_inst_tag),
      .s_meta_inst_done_valid(s_meta_inst_done_valid),
      .s_meta_inst_done_tag  (s_meta_inst_done_tag),
      .ctx_blocked           (ctx_blocked),
      .err_decode            (err_decode),
      .err_read              (err_read),
      .err_meta_read         (err_meta_read)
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

  // contexts of the reduced build, also in the compare and decision stages
  always_comb begin
    if (s_miss_valid) assume (s_miss_data[`CTC_REQ_CTX] < NUM_CTX);
    if (reset_seen) begin
      stage_contexts :
      assert ((!u_mshr.u_cam.s1_valid || u_mshr.u_cam.s1_data[`CTC_REQ_CTX] < NUM_CTX) &&
              (!u_mshr.s2_valid || u_mshr.s2_data[`CTC_REQ_CTX] < NUM_CTX));
    end
  end

  // one entry and one target, chosen freely and then held
  logic [      IW-1:0] entry;
  logic [TARGET_ID_W-1:0] target;

  always_ff @(posedge clk) begin
    if (!started) begin
      entry  <= pick_entry;
      target <= pick_target;
    end
  end

  // legal quotas and floors
  logic [QW+3:0] reserve_total;

  always_comb begin
    reserve_total = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      assume (cfg_quota[c*QW+:QW] >= QW'(1) && cfg_quota[c*QW+:QW] <= QW'(ENTRIES));
      assume (cfg_floor[c*QW+:QW] <= cfg_quota[c*QW+:QW]);
      reserve_total += (cfg_floor[c*QW+:QW] == '0) ? (QW + 4)'(1) : (QW + 4)'(cfg_floor[c*QW+:QW]);
    end
    assume (reserve_total <= (QW + 4)'(ENTRIES));
  end

  // Reads under one ID return in issue order, each with the beats of its length. An ID holds
  // at most a metadata read and the tile read behind it, and a fault ends the tile read.
  logic [1:0] reads_open[ENTRIES];
  logic [7:0] first_len[ENTRIES];
  logic [7:0] second_len[ENTRIES];
  logic [7:0] beats_seen[ENTRIES];
  logic [ENTRIES-1:0] meta_read_open;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic [1:0] open_now;
      logic [7:0] first_now;
      logic [7:0] seen_now;
      open_now  = reads_open[e];
      first_now = first_len[e];
      seen_now  = beats_seen[e];
      if (s_beat_valid && s_beat_id == IW'(e)) begin
        seen_now = seen_now + 8'd1;
        if (s_beat_last) begin
          open_now  = open_now - 2'd1;
          first_now = second_len[e];
          seen_now  = 8'd0;
        end
      end
      if (s_fault_valid && s_fault_id == IW'(e)) begin
        open_now = open_now - 2'd1;
        if (open_now == 2'd0) seen_now = 8'd0;
      end
      if (m_rd_valid && m_rd_id == IW'(e)) begin
        if (open_now == 2'd0) begin
          first_now = m_rd_len;
          seen_now  = 8'd0;
        end else begin
          second_len[e] <= m_rd_len;
        end
        open_now = open_now + 2'd1;
      end
      if (!rst_n) begin
        reads_open[e]     <= 2'd0;
        meta_read_open[e] <= 1'b0;
      end else begin
        reads_open[e] <= open_now;
        if (m_rd_valid && m_rd_id == IW'(e) && m_rd_meta) begin
          meta_read_open[e] <= 1'b1;
        end else if (s_beat_valid && s_beat_id == IW'(e) && s_beat_last) begin
          meta_read_open[e] <= 1'b0;
        end
      end
      first_len[e]  <= first_now;
      beats_seen[e] <= seen_now;
    end
  end

  always_comb begin
    if (rst_n && s_beat_valid) begin
      assume (reads_open[s_beat_id] != 2'd0);
      assume (s_beat_last == (beats_seen[s_beat_id] == first_len[s_beat_id]));
    end
  end

  // tile reads as the translation unit sees them
  logic [ENTRIES-1:0] tile_read_open;
  logic [ENTRIES-1:0] tile_read_begun;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      tile_read_open[e] = reads_open[e] == 2'd2 || (reads_open[e] == 2'd1 && !meta_read_open[e]);
      tile_read_begun[e] = !meta_read_open[e] && beats_seen[e] != 8'd0;
    end
  end

  // A fault ends a tile read that is held in the translation unit, so it comes at most once
  // per read and before any beat of it. A beat of the same ID in that clock is a metadata beat.
  always_comb begin
    if (rst_n && s_fault_valid) begin
      assume (tile_read_open[s_fault_id] && !tile_read_begun[s_fault_id]);
      assume (!(s_beat_valid && s_beat_id == s_fault_id && !meta_read_open[s_fault_id]));
    end
  end

  // A walk starts only from a tile read held in the translation unit, so a hold is raised only
  // while the ID has its tile read open or in the clock after it ended. It may stay up for any
  // time after that.
  logic [ENTRIES-1:0] hold_past;
  logic [ENTRIES-1:0] tile_open_past;

  always_ff @(posedge clk) begin
    hold_past      <= rst_n ? id_hold : '0;
    tile_open_past <= rst_n ? tile_read_open : '0;
  end

  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (id_hold[e] && !hold_past[e]) assume (tile_read_open[e] || tile_open_past[e]);
      end
    end
  end

  // entries whose tile read faulted since their allocation
  logic [ENTRIES-1:0] faulted;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!rst_n) begin
        faulted[e] <= 1'b0;
      end else if (u_mshr.s2_alloc && u_mshr.free_idx_reg == IW'(e)) begin
        faulted[e] <= 1'b0;
      end else if (s_fault_valid && s_fault_id == IW'(e)) begin
        faulted[e] <= 1'b1;
      end
    end
  end

  // completions received but not yet applied to the entry
  logic [2:0] done_delayed[ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      done_delayed[e] = '0;
      for (int d = 0; d < 2; d++) begin
        if (u_mshr.inst_done_valid_reg[d] && u_mshr.inst_done_entry_reg[d] == IW'(e)) begin
          done_delayed[e] += 3'd1;
        end
      end
    end
  end

`ifdef CUT_SERVICE
  // The line service and the target pool are cut out, so their outputs are free. The service
  // takes an install only for a line that needs one, as its pick input is wired to do, and the
  // tag pipeline answers, or the service drops, only installs that the service has taken.
  always_comb begin
    if (rst_n && u_mshr.pick_inst_taken) assume (u_mshr.inst_ready[u_mshr.pick_line]);
    if (rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        assume (3'(u_mshr.inst_busy_reg[e]) >= done_delayed[e] +
                3'(s_inst_done_valid && s_inst_done_entry == IW'(e)) +
                3'(u_mshr.inst_drop_valid && u_mshr.inst_drop_entry == IW'(e)));
      end
    end
  end
`else
  // tag pipeline: one install done for every install taken, never early
  logic [1:0] inst_open[ENTRIES];
  wire inst_take = m_inst_valid && m_inst_ready;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!rst_n) begin
        inst_open[e] <= 2'd0;
      end else if (inst_take && m_inst_entry == IW'(e) &&
                   !(s_inst_done_valid && s_inst_done_entry == IW'(e))) begin
        inst_open[e] <= inst_open[e] + 2'd1;
      end else if (!(inst_take && m_inst_entry == IW'(e)) &&
                   s_inst_done_valid && s_inst_done_entry == IW'(e)) begin
        inst_open[e] <= inst_open[e] - 2'd1;
      end
    end
  end

  always_comb begin
    if (rst_n && s_inst_done_valid) assume (inst_open[s_inst_done_entry] != 2'd0);
  end

  // installs held by a line slot and not yet taken on m_inst
  logic [2:0] inst_held[ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      inst_held[e] = '0;
      for (int s = 0; s < 4; s++) begin
        if (u_mshr.u_service.busy_reg[s] && u_mshr.u_service.inst_reg[s] &&
            u_mshr.u_service.entry_reg[s] == IW'(e)) begin
          inst_held[e] += 3'd1;
        end
      end
    end
  end

  logic installs_unmatched;

  always_comb begin
    installs_unmatched = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (3'(u_mshr.inst_busy_reg[e]) != 3'(inst_open[e]) + inst_held[e] + done_delayed[e]) begin
        installs_unmatched = 1'b1;
      end
    end
    if (reset_seen) begin
      installs_match_port : assert (!installs_unmatched);
    end
  end
`endif

  // an entry has at most one install per line outstanding or still to do
  logic installs_wrong;

  always_comb begin
    installs_wrong = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (3'(u_mshr.inst_busy_reg[e]) < done_delayed[e] ||
          3'(u_mshr.inst_busy_reg[e]) + 3'(u_mshr.inst_need_reg[2*e]) +
          3'(u_mshr.inst_need_reg[2*e+1]) > 3'd2 ||
          (!u_mshr.valid_reg[e] && u_mshr.inst_busy_reg[e] != 2'd0) ||
          (!u_mshr.valid_reg[e] && u_mshr.inst_need_reg[2*e+:2] != 2'b00 &&
           !u_mshr.outdated_reg[e] && !u_mshr.failed_reg[e])) begin
        installs_wrong = 1'b1;
      end
    end
    // proven with the entry lemmas and assumed where merging is proven
    if (reset_seen) begin
`ifdef ASSUME_LEMMAS
      assume (!installs_wrong);
`else
      installs_bounded : assert (!installs_wrong);
`endif
    end
  end

  // decision stage
  wire [KEY_W-1:0] s2_key = {
    u_mshr.s2_data[`CTC_REQ_SLOT], u_mshr.s2_data[`CTC_REQ_VERSION], u_mshr.s2_data[`CTC_REQ_TILE]
  };
  wire [KEY_W-1:0] entry_key = u_mshr.entry_key[entry*KEY_W+:KEY_W];
  wire entry_visible = u_mshr.cam_visible[entry];
  wire fresh_miss = u_mshr.s2_valid && !u_mshr.s2_stale;

`ifdef MERGE
  // an entry becomes visible only by its own allocation, and its key changes only then
  logic [ENTRIES-1:0] visible_past;
  logic [ENTRIES*KEY_W-1:0] key_past;
  logic alloc_past;
  logic [IW-1:0] alloc_entry_past;
  logic [KEY_W-1:0] alloc_key_past;
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    visible_past     <= u_mshr.cam_visible;
    key_past         <= u_mshr.entry_key;
    alloc_past       <= rst_n && u_mshr.s2_alloc;
    alloc_entry_past <= u_mshr.free_idx_reg;
    alloc_key_past   <= s2_key;
    past_valid       <= rst_n;
  end

  logic appeared_wrong;
  logic key_moved;

  always_comb begin
    appeared_wrong = 1'b0;
    key_moved      = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (u_mshr.cam_visible[e] && !visible_past[e] &&
          !(alloc_past && alloc_entry_past == IW'(e) &&
            u_mshr.entry_key[e*KEY_W+:KEY_W] == alloc_key_past)) begin
        appeared_wrong = 1'b1;
      end
      if (u_mshr.entry_key[e*KEY_W+:KEY_W] != key_past[e*KEY_W+:KEY_W] &&
          !(alloc_past && alloc_entry_past == IW'(e))) begin
        key_moved = 1'b1;
      end
    end
  end

  always_comb begin
`ifdef ASSUME_LEMMAS
    if (reset_seen) begin
      assume (!u_mshr.free_any_reg || !u_mshr.valid_reg[u_mshr.free_idx_reg]);
    end
    if (reset_seen && past_valid) begin
      assume (!appeared_wrong);
      assume (!key_moved);
    end
`else
    if (reset_seen) begin
      alloc_free : assert (!u_mshr.free_any_reg || !u_mshr.valid_reg[u_mshr.free_idx_reg]);
    end
    if (reset_seen && past_valid) begin
      visible_by_alloc : assert (!appeared_wrong);
      key_by_alloc : assert (!key_moved);
    end
`endif
  end
`endif

`ifdef VISIBLE
  // The quota job assumes that an allocation has permission and that a release names a
  // context holding an entry. Here the occupancy counts are tied to the entries.
  logic used_wrong;

  always_comb begin
    used_wrong = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [QW-1:0] held;
      held = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (u_mshr.valid_reg[e] && u_mshr.entry_ctx_reg[e] == `CTC_CTX_W'(c)) held += QW'(1);
      end
      if (u_mshr.ctx_used[c*QW+:QW] != held) used_wrong = 1'b1;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (u_mshr.valid_reg[e] && u_mshr.entry_ctx_reg[e] >= NUM_CTX) used_wrong = 1'b1;
    end
    if (reset_seen) begin
      used_matches_entries : assert (!used_wrong);
      if (u_mshr.s2_alloc) begin
        alloc_permitted : assert (u_mshr.may_alloc[u_mshr.s2_ctx]);
      end
      if (u_mshr.free_fire) begin
        release_held : assert (u_mshr.ctx_used[u_mshr.free_ctx*QW+:QW] != '0);
      end
    end
  end
`endif

`ifdef MERGE
`ifndef VISIBLE
  logic key_shared;
  logic match_missing;
  logic match_wrong;

  always_comb begin
    key_shared    = 1'b0;
    match_missing = 1'b0;
    match_wrong   = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (IW'(e) != entry && u_mshr.cam_visible[e] && entry_visible &&
          u_mshr.entry_key[e*KEY_W+:KEY_W] == entry_key) begin
        key_shared = 1'b1;
      end
      if (fresh_miss && u_mshr.cam_visible[e] && u_mshr.entry_key[e*KEY_W+:KEY_W] == s2_key &&
          !u_mshr.s2_match_live[e]) begin
        match_missing = 1'b1;
      end
      if (u_mshr.s2_valid && u_mshr.s2_match_live[e] &&
          u_mshr.entry_key[e*KEY_W+:KEY_W] != s2_key) begin
        match_wrong = 1'b1;
      end
    end
  end

  always_comb begin
    if (reset_seen) begin
      // no other entry the CAM can see holds this entry's key
      unique_key : assert (!key_shared);

      // the registered compare result names exactly the visible entries with the miss's key
      match_complete : assert (!match_missing);
      match_sound : assert (!match_wrong);

      // a fresh miss on the key of a visible entry merges into it and allocates nothing
      if (fresh_miss && entry_visible && entry_key == s2_key) begin
        merge_taken : assert (u_mshr.s2_merge && !u_mshr.s2_alloc && u_mshr.s2_entry == entry);
      end
      if (u_mshr.s2_merge && u_mshr.s2_match_live[entry]) begin
        merge_into_key :
        assert (!u_mshr.s2_stale && u_mshr.s2_entry == entry && entry_visible &&
                entry_key == s2_key);
      end
    end
  end
`endif
`endif

`ifdef TARGETS
  // the chosen target, from the port it enters on to the port it leaves on
  function automatic logic [TARGET_ID_W-1:0] request_target(input logic [`CTC_REQ_W-1:0] request);
    return {request[`CTC_REQ_L1], request[`CTC_REQ_MISS_ID]};
  endfunction

  wire miss_is_target = s_miss_valid && request_target(s_miss_data) == target;
  wire retry_is_target = m_retry_valid && m_retry_ready && request_target(m_retry_data) == target;
  wire fill_taken = m_fill_valid && m_fill_ready;
  wire fill_is_target = fill_taken &&
      {m_fill_data[`CTC_FILL_L1], m_fill_data[`CTC_FILL_MISS_ID]} == target;
  logic owned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= 1'b0;
    end else if (miss_is_target) begin
      owned <= 1'b1;
    end else if (fill_is_target || retry_is_target) begin
      owned <= 1'b0;
    end
  end

  // an L1 reuses a miss ID only after its fill
  always_comb begin
    if (rst_n && miss_is_target) assume (!owned);
  end

  // where the target is: a list of its entry, the chain of a line slot, or the fill register
  localparam [1:0] AT_NONE = 2'd0;
  localparam [1:0] AT_LIST = 2'd1;
  localparam [1:0] AT_SLOT = 2'd2;
  localparam [1:0] AT_FILL = 2'd3;

  logic [   1:0] place;
  logic [TARGET_W-1:0] node;
  logic [IW-1:0] node_entry;
  logic [IW:0] node_line;
  logic [   1:0] node_slot;

  wire           add_is_target = u_mshr.s2_add && u_mshr.s2_payload == target;
  wire           detach_line = u_mshr.u_service.pick_fire;
  wire  [IW:0] add_line = u_mshr.s2_list[LIST_W-1:1];
  wire           walk_target = u_mshr.u_service.walk_fire && u_mshr.u_service.walk_node == node;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place <= AT_NONE;
    end else begin
      if (add_is_target) begin
        node       <= u_mshr.u_service.u_targets.new_node;
        node_entry <= u_mshr.s2_entry;
        node_line  <= add_line;
        if (detach_line && u_mshr.pick_line == add_line) begin
          place     <= AT_SLOT;
          node_slot <= u_mshr.u_service.free_slot;
        end else begin
          place <= AT_LIST;
        end
      end
      if (place == AT_LIST && detach_line && u_mshr.pick_line == node_line) begin
        place     <= AT_SLOT;
        node_slot <= u_mshr.u_service.free_slot;
      end
      if (place == AT_SLOT && walk_target) place <= AT_FILL;
      if (place == AT_FILL && fill_taken) place <= AT_NONE;
    end
  end

  wire held = place != AT_NONE;

  always_comb begin
    if (reset_seen) begin
      // served at most once, and only while the L1 waits for it
      if (fill_is_target) begin
        fill_once : assert (owned && place == AT_FILL);
      end
      if (retry_is_target) begin
        retry_once : assert (owned && !held);
      end
      if (add_is_target) begin
        add_once : assert (owned && !held);
      end

      // never dropped: its node is not handed out again, its chain is taken by a slot that walks
      // it, and its entry stays until it leaves
      if (u_mshr.s2_add && (place == AT_LIST || place == AT_SLOT)) begin
        node_kept : assert (u_mshr.u_service.u_targets.new_node != node);
      end
      if (place == AT_LIST && detach_line && u_mshr.pick_line == node_line) begin
        detach_to_slot : assert (u_mshr.u_service.slot_alloc);
      end
      if (place == AT_SLOT) begin
        slot_kept :
        assert (u_mshr.u_service.busy_reg[node_slot] && !u_mshr.u_service.release_slot[node_slot]);
      end
      if (walk_target && place == AT_SLOT) begin
        walk_own_slot : assert (u_mshr.u_service.walk_slot == node_slot);
      end
      // A walked node is free at once and may carry another target before this one leaves
      // the fill register, so a walk of the same node is checked only while it is the target's.
      if (walk_target && place != AT_SLOT) begin
        walk_once : assert (place != AT_LIST);
      end
      if (place == AT_FILL) begin
        fill_holds_target :
        assert (m_fill_valid &&
                {m_fill_data[`CTC_FILL_L1], m_fill_data[`CTC_FILL_MISS_ID]} == target);
      end
      if (u_mshr.free_fire && u_mshr.free_pick == node_entry) begin
        entry_kept : assert (!held);
      end
    end
  end

  // A fault reaches the target if it comes while the target waits in a list or chain, or in
  // the clock the target is added. A walk in the fault clock still sees the entry unfailed and
  // may serve data, as a constant code does.
  logic fault_reached;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_reached <= 1'b0;
    end else if (add_is_target) begin
      fault_reached <= s_fault_valid && s_fault_id == u_mshr.s2_entry;
    end else if ((place == AT_LIST || (place == AT_SLOT && !walk_target)) && s_fault_valid &&
                 s_fault_id == node_entry) begin
      fault_reached <= 1'b1;
    end
  end

  always_comb begin
    if (reset_seen && rst_n) begin
      // a target that waited on a faulted read is served once, with an error
      if (fill_is_target && fault_reached) begin
        fault_fill_error : assert (m_fill_data[`CTC_FILL_ERROR]);
      end
    end
  end
`endif

`ifdef RELEASE
  // Each context's read queue is followed by its own copy: the context and place of every
  // queued entry and the length of every queue.
  localparam COUNT_W = IW + 1;

  wire                   queue_push = u_mshr.u_fetch.push_valid;
  wire [         IW-1:0] push_entry = u_mshr.u_fetch.push_entry;
  wire [`CTC_CTX_W-1:0]  push_ctx = u_mshr.u_fetch.r_ctx_reg;
  wire                   queue_pop = u_mshr.u_fetch.u_reads.pop;
  wire [`CTC_CTX_W-1:0]  pop_ctx = u_mshr.u_fetch.u_reads.grant_idx;

  logic [   ENTRIES-1:0] in_queue;
  logic [`CTC_CTX_W-1:0] queue_ctx  [ENTRIES];
  logic [   COUNT_W-1:0] queue_place[ENTRIES];
  logic [   COUNT_W-1:0] queue_count[NUM_CTX];

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!rst_n) begin
        in_queue[e] <= 1'b0;
      end else if (queue_push && push_entry == IW'(e)) begin
        in_queue[e] <= 1'b1;
        queue_ctx[e] <= push_ctx;
        queue_place[e] <= queue_count[push_ctx] - COUNT_W'(queue_pop && pop_ctx == push_ctx);
      end else if (queue_pop && in_queue[e] && queue_ctx[e] == pop_ctx) begin
        if (queue_place[e] == '0) in_queue[e] <= 1'b0;
        queue_place[e] <= queue_place[e] - COUNT_W'(1);
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!rst_n) begin
        queue_count[c] <= '0;
      end else begin
        queue_count[c] <= queue_count[c] + COUNT_W'(queue_push && push_ctx == `CTC_CTX_W'(c)) -
            COUNT_W'(queue_pop && pop_ctx == `CTC_CTX_W'(c));
      end
    end
  end

  // the queues against their copy
  logic queue_wrong;

  always_comb begin
    queue_wrong = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (u_mshr.u_fetch.u_reads.nonempty_reg[c] != (queue_count[c] != '0)) queue_wrong = 1'b1;
      if (queue_count[c] > COUNT_W'(ENTRIES)) queue_wrong = 1'b1;
      if (queue_count[c] != '0) begin
        if (!in_queue[u_mshr.u_fetch.u_reads.head_reg[c]] ||
            queue_ctx[u_mshr.u_fetch.u_reads.head_reg[c]] != `CTC_CTX_W'(c) ||
            queue_place[u_mshr.u_fetch.u_reads.head_reg[c]] != '0) begin
          queue_wrong = 1'b1;
        end
        if (!in_queue[u_mshr.u_fetch.u_reads.tail_reg[c]] ||
            queue_ctx[u_mshr.u_fetch.u_reads.tail_reg[c]] != `CTC_CTX_W'(c) ||
            queue_place[u_mshr.u_fetch.u_reads.tail_reg[c]] != queue_count[c] - COUNT_W'(1)) begin
          queue_wrong = 1'b1;
        end
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (in_queue[e] != u_mshr.read_queued_reg[e]) queue_wrong = 1'b1;
      if (in_queue[e]) begin
        if (queue_ctx[e] >= NUM_CTX) queue_wrong = 1'b1;
        else if (queue_place[e] >= queue_count[queue_ctx[e]]) queue_wrong = 1'b1;
        else if (queue_place[e] + COUNT_W'(1) < queue_count[queue_ctx[e]] &&
                 (!in_queue[u_mshr.u_fetch.u_reads.next_reg[e]] ||
                  queue_ctx[u_mshr.u_fetch.u_reads.next_reg[e]] != queue_ctx[e] ||
                  queue_place[u_mshr.u_fetch.u_reads.next_reg[e]] != queue_place[e] + COUNT_W'(1))) begin
          queue_wrong = 1'b1;
        end
      end
      for (int f = 0; f < ENTRIES; f++) begin
        if (f != e && in_queue[e] && in_queue[f] && queue_ctx[e] == queue_ctx[f] &&
            queue_place[e] == queue_place[f]) begin
          queue_wrong = 1'b1;
        end
      end
    end
  end

  // reads of every entry against its metadata and tile state
  logic reads_unmatched;
  logic reads_wrong;

  always_comb begin
    reads_unmatched = 1'b0;
    reads_wrong     = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      logic meta_open;
      meta_open = u_mshr.meta_busy[e] && !u_mshr.meta_queued[e];
      if (reads_open[e] != u_mshr.read_count_reg[e]) reads_unmatched = 1'b1;
      if (u_mshr.read_count_reg[e] != 2'(meta_open) + 2'(u_mshr.read_busy_reg[e])) begin
        reads_wrong = 1'b1;
      end
      if (meta_open && (first_len[e] != 8'd0 || beats_seen[e] != 8'd0)) reads_wrong = 1'b1;
      if (u_mshr.meta_queued[e] && !(u_mshr.read_queued_reg[e] && u_mshr.meta_busy[e])) begin
        reads_wrong = 1'b1;
      end
      if (u_mshr.read_queued_reg[e] && (u_mshr.read_busy_reg[e] || !u_mshr.valid_reg[e])) begin
        reads_wrong = 1'b1;
      end
      if (!u_mshr.valid_reg[e] && (u_mshr.read_count_reg[e] != 2'd0 || u_mshr.meta_busy[e] ||
                                   u_mshr.meta_queued[e] || u_mshr.read_busy_reg[e])) begin
        reads_wrong = 1'b1;
      end
      if (meta_read_open[e] != meta_open) reads_wrong = 1'b1;
    end

    // the stage that pushes a new entry into its read queue
    if (u_mshr.u_fetch.r_valid_reg) begin
      if (!u_mshr.valid_reg[push_entry] || u_mshr.read_queued_reg[push_entry] ||
          u_mshr.read_count_reg[push_entry] != 2'd0 || u_mshr.read_busy_reg[push_entry] ||
          u_mshr.meta_busy[push_entry] || u_mshr.meta_queued[push_entry] ||
          u_mshr.pending_reg[push_entry] == '0) begin
        reads_wrong = 1'b1;
      end
      if (push_ctx >= NUM_CTX) reads_wrong = 1'b1;
    end
    if (u_mshr.u_fetch.u_meta.r_valid_reg !=
        (u_mshr.u_fetch.r_valid_reg && u_mshr.u_fetch.r_comp_reg)) begin
      reads_wrong = 1'b1;
    end
    if (u_mshr.u_fetch.u_meta.r_valid_reg && u_mshr.u_fetch.u_meta.r_entry_reg != push_entry) begin
      reads_wrong = 1'b1;
    end
    if (u_mshr.free_any_reg && u_mshr.valid_reg[u_mshr.free_idx_reg]) reads_wrong = 1'b1;
  end

  // installs taken since allocation, and the tile read ahead of them
  wire [IW-1:0] taken_entry = u_mshr.pick_line[IW:1];
  logic [ENTRIES-1:0] installs_taken;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!rst_n) begin
        installs_taken[e] <= 1'b0;
      end else if (u_mshr.s2_alloc && u_mshr.free_idx_reg == IW'(e)) begin
        installs_taken[e] <= 1'b0;
      end else if (u_mshr.pick_inst_taken && taken_entry == IW'(e)) begin
        installs_taken[e] <= 1'b1;
      end
    end
  end

  logic install_early;

  always_comb begin
    install_early = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if ((u_mshr.read_queued_reg[e] || u_mshr.read_busy_reg[e]) &&
          (u_mshr.read_done_reg[e] || installs_taken[e] || faulted[e])) begin
        install_early = 1'b1;
      end
      if (faulted[e] && !u_mshr.failed_reg[e]) install_early = 1'b1;
    end
    if (u_mshr.u_fetch.r_valid_reg &&
        (u_mshr.read_done_reg[push_entry] || installs_taken[push_entry] || faulted[push_entry] ||
         (u_mshr.comp_reg[push_entry] && u_mshr.code_known[push_entry]))) begin
      install_early = 1'b1;
    end
  end

  // metadata answers in flight and waits name entries in use
  wire [IW-1:0] answer_entry = u_mshr.u_fetch.u_meta.o_entry_reg;
  wire [IW-1:0] resolve_entry = u_mshr.u_fetch.u_meta.res_entry_reg;
  logic answer_wrong;

  always_comb begin
    answer_wrong = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (!u_mshr.valid_reg[e] && u_mshr.meta_wait[e]) answer_wrong = 1'b1;
    end
    if (u_mshr.u_fetch.u_meta.o_valid_reg && (!u_mshr.valid_reg[answer_entry] ||
        (u_mshr.u_fetch.r_valid_reg && answer_entry == push_entry))) begin
      answer_wrong = 1'b1;
    end
    if (u_mshr.u_fetch.u_meta.res_valid_reg && (!u_mshr.valid_reg[resolve_entry] ||
        (u_mshr.u_fetch.r_valid_reg && resolve_entry == push_entry))) begin
      answer_wrong = 1'b1;
    end
  end

  // A metadata place that has no line yet is read by its owner, whose read is queued, open, or
  // has just returned its beat. A fault ends only the tile read, so this holds for a faulted
  // owner too, and every entry waiting on the place will see the line.
  logic place_orphan;
  logic waiter_orphan;

  always_comb begin
    place_orphan  = 1'b0;
    waiter_orphan = 1'b0;
    for (int t = 0; t < META_SLOTS; t++) begin
      logic fed;
      fed = 1'b0;
      for (int o = 0; o < ENTRIES; o++) begin
        if (u_mshr.valid_reg[o] && u_mshr.u_fetch.u_meta.owner_reg[o] &&
            u_mshr.u_fetch.u_meta.table_of_reg[o] == META_SLOT_W'(t) &&
            (u_mshr.meta_busy[o] ||
             (u_mshr.u_fetch.u_meta.o_valid_reg && answer_entry == IW'(o)))) begin
          fed = 1'b1;
        end
      end
      if (u_mshr.u_fetch.u_meta.slot_valid_reg[t] && !u_mshr.u_fetch.u_meta.slot_data_reg[t] &&
          !fed) begin
        place_orphan = 1'b1;
      end
    end
    for (int w = 0; w < ENTRIES; w++) begin
      if (u_mshr.meta_wait[w] &&
          !u_mshr.u_fetch.u_meta.slot_valid_reg[u_mshr.u_fetch.u_meta.table_of_reg[w]]) begin
        waiter_orphan = 1'b1;
      end
    end
    if (u_mshr.u_fetch.u_meta.r_valid_reg && u_mshr.u_fetch.u_meta.r_match_reg &&
        !u_mshr.u_fetch.u_meta.slot_valid_reg[u_mshr.u_fetch.u_meta.r_match_slot_reg]) begin
      waiter_orphan = 1'b1;
    end
  end

  always_comb begin
    if (reset_seen) begin
      tile_before_install : assert (!install_early);
      answers_in_use : assert (!answer_wrong);
      place_has_reader : assert (!place_orphan);
      waiter_has_place : assert (!waiter_orphan);

      // a faulted tile read installs nothing, before or after its fault
      if (rst_n && s_fault_valid) begin
        fault_before_install : assert (!installs_taken[s_fault_id]);
      end
      if (rst_n && u_mshr.pick_inst_taken) begin
        fault_installs_nothing : assert (!faulted[taken_entry]);
      end

      // an ID under hold stays in use, so it is never given to a new entry
      if (rst_n) begin
        hold_in_use : assert ((id_hold & ~u_mshr.valid_reg) == '0);
      end
      if (rst_n && u_mshr.s2_alloc) begin
        hold_not_allocated : assert (!id_hold[u_mshr.free_idx_reg]);
      end
    end
  end

  always_comb begin
    if (reset_seen) begin
      read_open_matches : assert (!reads_unmatched);
      reads_consistent : assert (!reads_wrong);
      queues_consistent : assert (!queue_wrong);
    end
    if (reset_seen && m_rd_valid) begin
      read_not_reissued :
      assert (reads_open[m_rd_id] == 2'd0 ||
              (reads_open[m_rd_id] == 2'd1 && u_mshr.meta_busy[m_rd_id] &&
               !u_mshr.meta_queued[m_rd_id]));
    end
    if (reset_seen && u_mshr.free_fire) begin
      free_after_beats : assert (reads_open[u_mshr.free_pick] == 2'd0);
    end
  end
`endif

endmodule
