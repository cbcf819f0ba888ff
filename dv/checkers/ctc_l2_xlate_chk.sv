`include "ctc_defs.vh"

module ctc_l2_xlate_chk #(
    parameter NUM_CTX = 8,
    parameter ENTRIES = 64,
    parameter ENTRY_W = 6,
    parameter WAYS    = 8,
    parameter WAY_W   = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    // ports
    input logic [       NUM_CTX-1:0] cfg_xlate_enable,
    input logic                      inval_valid,
    input logic [       NUM_CTX-1:0] inval_mask,
    input logic                      inval_done,
    input logic                      s_rd_valid,
    input logic [       NUM_CTX-1:0] s_rd_ready,
    input logic [       ENTRY_W-1:0] s_rd_id,
    input logic [   `CTC_ADDR_W-1:0] s_rd_addr,
    input logic [    `CTC_CTX_W-1:0] s_rd_ctx,
    input logic                      s_rd_meta,
    input logic                      m_rd_valid,
    input logic [       NUM_CTX-1:0] m_rd_ready,
    input logic [       ENTRY_W-1:0] m_rd_id,
    input logic [   `CTC_ADDR_W-1:0] m_rd_addr,
    input logic [`CTC_AXI_LEN_W-1:0] m_rd_len,
    input logic [    `CTC_CTX_W-1:0] m_rd_ctx,
    input logic                      s_beat_valid,
    input logic [       ENTRY_W-1:0] s_beat_id,
    input logic                      s_beat_last,
    input logic                      m_beat_valid,
    input logic                      m_fault_valid,
    input logic [       ENTRY_W-1:0] m_fault_id,
    input logic [       ENTRIES-1:0] id_hold,
    input logic                      walk_valid,
    input logic                      fault_valid,
    input logic [               1:0] fault_kind,
    // internal state
    input logic                      accept,
    input logic                      stage_issue,
    input logic                      stage_translate,
    input logic [       ENTRY_W-1:0] stage_id,
    input logic [    `CTC_CTX_W-1:0] stage_ctx,
    input logic                      walk_read,
    input logic [       ENTRIES-1:0] go,
    input logic [       ENTRIES-1:0] wait_walk,
    input logic [       ENTRIES-1:0] fail,
    input logic [          WAYS-1:0] hit_way,
    input logic                      install,
    input logic [    `CTC_CTX_W-1:0] install_ctx,
    input logic [         WAY_W-1:0] install_way,
    input logic [              23:0] install_vpn,
    input logic [              23:0] install_page,
    input logic                      pass_read,
    input logic                      look_valid,
    input logic [              23:0] look_vpn,
    input logic                      look_join,
    input logic                      look_start,
    input logic                      look_go,
    input logic                      look_fail,
    input logic                      look_wait,
    input logic                      look_slot,
    input logic                      look_queue,
    input logic [    `CTC_CTX_W-1:0] wait_ctx        [  ENTRIES],
    input logic [       ENTRIES-1:0] wait_slot,
    input logic [               1:0] slot_state      [2*NUM_CTX],
    input logic [       ENTRY_W-1:0] slot_id         [2*NUM_CTX],
    input logic [              23:0] slot_vpn        [2*NUM_CTX],
    input logic [     2*NUM_CTX-1:0] slot_zombie
);

  localparam int SLOTS = 2 * NUM_CTX;
  localparam int DEPTH = 4;
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_READ = 2'd1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  s_rd_when_ready :
  assert property (s_rd_valid |-> s_rd_ready[s_rd_ctx]);
  m_rd_when_ready :
  assert property (m_rd_valid |-> m_rd_ready[m_rd_ctx]);
  tile_aligned :
  assert property (accept |-> s_rd_addr[7:0] == '0);
  walk_read_shape :
  assert property (walk_read |-> (m_rd_len == '0) && (m_rd_addr[4:0] == '0));
  metadata_passes :
  assert property (s_rd_valid && s_rd_meta |-> m_rd_valid && (m_rd_id == s_rd_id) &&
                   (m_rd_addr == s_rd_addr));
  untranslated_passes :
  assert property (s_rd_valid && !cfg_xlate_enable[s_rd_ctx] |-> m_rd_valid && (m_rd_id == s_rd_id) &&
                   (m_rd_addr == s_rd_addr));

  // every read held here leaves once, on m_rd or on m_fault
  logic [ENTRIES-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (stage_issue) held[stage_id] <= 1'b0;
      if (m_fault_valid) held[m_fault_id] <= 1'b0;
      if (accept) held[s_rd_id] <= 1'b1;
    end
  end

  accept_free :
  assert property (accept |-> !held[s_rd_id]);
  issue_held :
  assert property (stage_issue |-> held[stage_id]);
  fault_held :
  assert property (m_fault_valid |-> held[m_fault_id]);
  walk_read_while_held :
  assert property (walk_read |-> held[m_rd_id]);
  fault_not_issued :
  assert property (m_fault_valid && stage_issue |-> m_fault_id != stage_id);
  one_source :
  assert property ($onehot0({pass_read, stage_issue, walk_read}));

  // waiting reads are released or failed exactly once
  for (genvar i = 0; i < ENTRIES; i++) begin : g_id
    one_state :
    assert property ($onehot0({go[i], wait_walk[i], fail[i]}));
    wait_ends :
    assert property ($past(rst_n) && $fell(wait_walk[i]) |-> go[i] ^ fail[i]);
    state_held :
    assert property ((go[i] || wait_walk[i] || fail[i]) |-> held[i]);
    waiter_has_walk :
    assert property (wait_walk[i] |-> (slot_state[{wait_ctx[i], wait_slot[i]}] != SLOT_FREE) &&
                     !slot_zombie[{wait_ctx[i], wait_slot[i]}]);
  end

  // one walk per context and page, joined by every miss on it
  logic [NUM_CTX-1:0] walk_shared;
  logic [1:0] look_walking;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      walk_shared[c] = (slot_state[2*c] != SLOT_FREE) && !slot_zombie[2*c] &&
          (slot_state[2*c+1] != SLOT_FREE) && !slot_zombie[2*c+1] &&
          (slot_vpn[2*c] == slot_vpn[2*c+1]);
    end
    for (int k = 0; k < 2; k++) begin
      look_walking[k] = (slot_state[2*stage_ctx+k] != SLOT_FREE) && !slot_zombie[2*stage_ctx+k] &&
          (slot_vpn[2*stage_ctx+k] == look_vpn);
    end
  end

  walk_unique :
  assert property (walk_shared == '0);
  miss_joins :
  assert property (look_valid && !(inval_valid && inval_mask[stage_ctx]) && (look_walking != '0)
                   |-> !look_start && !look_queue &&
                   (look_go || look_fail || (look_wait && look_walking[look_slot])));

  // a released read leaves with the page that the last walk of its page installed
  logic [ENTRIES-1:0] installed;
  logic [23:0] installed_page[ENTRIES];
  logic [23:0] held_vpn[ENTRIES];
  logic [15:0] held_offset[ENTRIES];
  logic [`CTC_CTX_W-1:0] held_ctx[ENTRIES];
  logic [ENTRIES-1:0] inval_past;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      inval_past[i] <= inval_valid && inval_mask[held_ctx[i]];
      if (!rst_n) begin
        installed[i] <= 1'b0;
      end else if (accept && (int'(s_rd_id) == i)) begin
        installed[i] <= 1'b0;
      end else if (install && held[i] && (install_ctx == held_ctx[i]) &&
                   (install_vpn == held_vpn[i])) begin
        installed[i] <= 1'b1;
        installed_page[i] <= install_page;
      end else if (inval_valid && inval_mask[held_ctx[i]]) begin
        installed[i] <= 1'b0;
      end
      if (accept && (int'(s_rd_id) == i)) begin
        held_vpn[i] <= s_rd_addr[39:16];
        held_offset[i] <= s_rd_addr[15:0];
        held_ctx[i] <= s_rd_ctx;
      end
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_release
    release_installs :
    assert property ($fell(wait_walk[i]) && go[i] && !inval_past[i] |-> installed[i]);
  end

  released_page :
  assert property (stage_issue && stage_translate && installed[stage_id] |->
                   m_rd_addr == {installed_page[stage_id], held_offset[stage_id]});

  // reads of one id in issue order, as AXI returns them
  logic [DEPTH-1:0] kind_walk[ENTRIES];
  logic [DEPTH-1:0] kind_translated[ENTRIES];
  logic [2:0] count[ENTRIES];
  logic [`CTC_CTX_W-1:0] translated_ctx[ENTRIES];
  logic [ENTRIES-1:0] drain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        kind_walk[i] <= '0;
        kind_translated[i] <= '0;
        count[i] <= '0;
      end
      drain <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        logic pop;
        logic push;
        logic [DEPTH-1:0] walk_next;
        logic [DEPTH-1:0] translated_next;
        logic [2:0] count_next;
        logic [`CTC_CTX_W-1:0] ctx_now;
        pop = s_beat_valid && s_beat_last && (int'(s_beat_id) == i) && (count[i] != 0);
        push = m_rd_valid && (int'(m_rd_id) == i);
        walk_next = kind_walk[i];
        translated_next = kind_translated[i];
        count_next = count[i];
        if (pop) begin
          walk_next = walk_next >> 1;
          translated_next = translated_next >> 1;
          count_next = count_next - 1'b1;
          if (kind_translated[i][0]) drain[i] <= 1'b0;
        end
        if (push && (int'(count_next) < DEPTH)) begin
          walk_next[count_next[1:0]] = walk_read;
          translated_next[count_next[1:0]] = stage_issue && stage_translate;
          count_next = count_next + 1'b1;
        end
        kind_walk[i] <= walk_next;
        kind_translated[i] <= translated_next;
        count[i] <= count_next;
        ctx_now = (push && stage_issue && stage_translate) ? m_rd_ctx : translated_ctx[i];
        translated_ctx[i] <= ctx_now;
        if (inval_valid && (translated_next != '0) && inval_mask[ctx_now]) drain[i] <= 1'b1;
      end
    end
  end

  wire beat_walk = kind_walk[s_beat_id][0];

  read_room :
  assert property (m_rd_valid |-> int'(count[m_rd_id]) < DEPTH);
  beat_expected :
  assert property (s_beat_valid |-> count[s_beat_id] != 0);
  walk_beat_absorbed :
  assert property (s_beat_valid && beat_walk |-> !m_beat_valid && s_beat_last);
  other_beat_passed :
  assert property (s_beat_valid && !beat_walk |-> m_beat_valid);
  beat_only_from_memory :
  assert property (m_beat_valid |-> s_beat_valid);

  // a walk read under an id holds the id while queued or in flight
  for (genvar i = 0; i < ENTRIES; i++) begin : g_hold
    hold_in_flight :
    assert property (kind_walk[i] != '0 |-> id_hold[i]);
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    hold_queued :
    assert property ((slot_state[s] == SLOT_READ) |-> id_hold[slot_id[s]]);
  end

  walk_read_holds :
  assert property (walk_read |-> id_hold[m_rd_id]);

  // invalidation handshake, one pulse at a time
  logic inval_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inval_pending <= 1'b0;
    end else if (inval_valid) begin
      inval_pending <= 1'b1;
    end else if (inval_done) begin
      inval_pending <= 1'b0;
    end
  end

  inval_one_at_a_time :
  assert property (inval_valid |-> !inval_pending);
  done_once :
  assert property (inval_done |-> inval_pending && !inval_valid);
  done_after_drain :
  assert property (inval_done |-> drain == '0);
  // inval_done comes two clocks after the last beat of the drain
  done_when_drained :
  assert property (inval_pending && (drain == '0) && !inval_done |=> inval_done);

  // no translation installed before a pulse is used after it
  logic [7:0] generation[NUM_CTX];
  logic [7:0] way_generation[NUM_CTX][WAYS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        generation[c] <= '0;
      end
    end else begin
      if (install) way_generation[install_ctx][install_way] <= generation[install_ctx];
      for (int c = 0; c < NUM_CTX; c++) begin
        if (inval_valid && inval_mask[c]) generation[c] <= generation[c] + 1'b1;
      end
    end
  end

  function automatic int way_index(logic [WAYS-1:0] onehot);
    for (int w = 0; w < WAYS; w++) begin
      if (onehot[w]) return w;
    end
    return 0;
  endfunction

  translated_one_way :
  assert property (stage_issue && stage_translate |-> $onehot(hit_way));
  translation_current :
  assert property (stage_issue && stage_translate |-> way_generation[stage_ctx][way_index(
      hit_way
  )] == generation[stage_ctx]);

  // no read of a context leaves in the clock of its invalidation
  issue_not_invalidated :
  assert property (stage_issue |-> !(inval_valid && inval_mask[stage_ctx]));

  // a walk of a context being invalidated installs nothing
  install_not_invalidated :
  assert property (install |-> !(inval_valid && inval_mask[install_ctx]));

  // cover points
  logic [NUM_CTX-1:0] both_busy;
  logic [NUM_CTX-1:0] ctx_walking;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      both_busy[c] = (slot_state[2*c] != SLOT_FREE) && (slot_state[2*c+1] != SLOT_FREE);
      ctx_walking[c] = ((slot_state[2*c] != SLOT_FREE) && !slot_zombie[2*c]) ||
          ((slot_state[2*c+1] != SLOT_FREE) && !slot_zombie[2*c+1]);
    end
  end

  cover_walk_merge :
  cover property (look_valid && look_join);
  cover_both_slots_busy :
  cover property (both_busy != '0);
  cover_slot_queue :
  cover property (look_queue);
  cover_fault_level1 :
  cover property (fault_valid && (fault_kind == 2'd0));
  cover_fault_level2 :
  cover property (fault_valid && (fault_kind == 2'd1));
  cover_walk_read_error :
  cover property (fault_valid && (fault_kind == 2'd2));
  cover_inval_during_walk :
  cover property (inval_valid && ((inval_mask & ctx_walking) != '0));
  cover_walk_started :
  cover property (walk_valid);
  cover_inval_drain :
  cover property (inval_pending && (drain != '0));

endmodule

bind ctc_l2_xlate ctc_l2_xlate_chk #(
    .NUM_CTX(NUM_CTX),
    .ENTRIES(ENTRIES),
    .ENTRY_W(ENTRY_W),
    .WAYS   (TLB_WAYS),
    .WAY_W  (TLB_WAY_W)
) u_ctc_l2_xlate_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_xlate_enable(cfg_xlate_enable),
    .inval_valid     (inval_valid),
    .inval_mask      (inval_mask),
    .inval_done      (inval_done),
    .s_rd_valid      (s_rd_valid),
    .s_rd_ready      (s_rd_ready),
    .s_rd_id         (s_rd_id),
    .s_rd_addr       (s_rd_addr),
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
    .s_beat_last     (s_beat_last),
    .m_beat_valid    (m_beat_valid),
    .m_fault_valid   (m_fault_valid),
    .m_fault_id      (m_fault_id),
    .id_hold         (id_hold),
    .walk_valid      (walk_valid),
    .fault_valid     (fault_valid),
    .fault_kind      (fault_kind),
    .accept          (accept),
    .stage_issue     (stage_issue),
    .stage_translate (stage_translate),
    .stage_id        (stage_id_reg),
    .stage_ctx       (stage_ctx_reg),
    .walk_read       (walk_rd_valid),
    .go              (go_reg),
    .wait_walk       (wait_reg),
    .fail            (fail_reg),
    .hit_way         (tlb_way),
    .install         (inst_valid),
    .install_ctx     (inst_ctx),
    .install_way     (tlb_victim),
    .install_vpn     (inst_vpn),
    .install_page    (inst_page),
    .pass_read       (pass_valid),
    .look_valid      (look_valid),
    .look_vpn        (stage_vpn),
    .look_join       (u_walk.look_joins),
    .look_start      (look_start),
    .look_go         (look_go),
    .look_fail       (look_fail),
    .look_wait       (look_wait),
    .look_slot       (look_slot),
    .look_queue      (look_queue),
    .wait_ctx        (ctx_reg),
    .wait_slot       (wait_slot_reg),
    .slot_state      (u_walk.state_reg),
    .slot_id         (u_walk.id_reg),
    .slot_vpn        (u_walk.vpn_reg),
    .slot_zombie     (u_walk.zombie_reg)
);
