`include "ctc_defs.vh"

// Clocks from a retry taken on m_retry to its return on s_miss when it misses, which is the
// issue-to-output depth of the L2 tag pipeline. A testbench that models the tag pipeline with
// another depth defines its own.
`ifndef CTC_MSHR_RETRY_LOOP
`define CTC_MSHR_RETRY_LOOP 4
`endif

// the checkers of the MSHR submodules live in this file too
/* verilator lint_off DECLFILENAME */

module ctc_mshr_chk #(
    parameter RETRY_DEPTH = 16,
    parameter RETRY_PTR_W = 4,
    parameter RETRY_LOOP  = 4,
    parameter KEY_W       = `CTC_SLOT_W + `CTC_VER_W + `CTC_TILE_ADDR_W
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // ports
    input logic                                    enable,
    input logic [   `CTC_NUM_CTX*`CTC_QUOTA_W-1:0] cfg_quota,
    input logic [   `CTC_NUM_CTX*`CTC_QUOTA_W-1:0] cfg_floor,
    input logic                                    s_miss_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the target and key fields of the requests are read
    input logic [                  `CTC_REQ_W-1:0] s_miss_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    m_fill_valid,
    input logic                                    m_fill_ready,
    input logic [                 `CTC_FILL_W-1:0] m_fill_data,
    input logic                                    m_inst_valid,
    input logic                                    m_inst_ready,
    input logic [             `CTC_MSHR_IDX_W-1:0] m_inst_entry,
    input logic                                    m_inst_line,
    input logic [                 `CTC_LINE_W-1:0] m_inst_data,
    input logic [            `CTC_TILE_ADDR_W-1:0] m_inst_tile,
    input logic                                    m_retry_valid,
    input logic                                    m_retry_ready,
    input logic [                  `CTC_REQ_W-1:0] m_retry_data,
    input logic                                    m_rd_valid,
    input logic [                `CTC_NUM_CTX-1:0] m_rd_ready,
    input logic [             `CTC_MSHR_IDX_W-1:0] m_rd_id,
    input logic [                  `CTC_CTX_W-1:0] m_rd_ctx,
    input logic                                    s_beat_valid,
    input logic [             `CTC_MSHR_IDX_W-1:0] s_beat_id,
    input logic                                    s_inst_done_valid,
    input logic [             `CTC_MSHR_IDX_W-1:0] s_inst_done_entry,
    // entry state
    input logic [           `CTC_MSHR_ENTRIES-1:0] valid,
    input logic [           `CTC_MSHR_ENTRIES-1:0] outdated,
    input logic [           `CTC_MSHR_ENTRIES-1:0] failed,
    input logic [         2*`CTC_MSHR_ENTRIES-1:0] inst_need,
    input logic [                             1:0] done_delay,
    input logic [             `CTC_MSHR_IDX_W-1:0] done_delay_entry [                2],
    input logic [           `CTC_MSHR_ENTRIES-1:0] visible,
    input logic [           `CTC_MSHR_ENTRIES-1:0] read_queued,
    input logic [           `CTC_MSHR_ENTRIES-1:0] read_busy,
    input logic [     `CTC_MSHR_ENTRIES*KEY_W-1:0] entry_key,
    input logic [                             8:0] pending          [`CTC_MSHR_ENTRIES],
    input logic [                             1:0] inst_busy        [`CTC_MSHR_ENTRIES],
    input logic [                             1:0] read_count       [`CTC_MSHR_ENTRIES],
    input logic [           `CTC_MSHR_ENTRIES-1:0] meta_queued,
    input logic [           `CTC_MSHR_ENTRIES-1:0] meta_busy,
    input logic [           `CTC_MSHR_ENTRIES-1:0] meta_wait,
    input logic                                    beat_meta,
    input logic                                    r_push,
    input logic [             `CTC_MSHR_IDX_W-1:0] r_entry,
    input logic                                    s_beat_error,
    input logic                                    s_beat_last,
    input logic                                    s_fault_valid,
    input logic [             `CTC_MSHR_IDX_W-1:0] s_fault_id,
    input logic [           `CTC_MSHR_ENTRIES-1:0] id_hold,
    input logic                                    m_rd_meta,
    // decision stage
    input logic                                    s2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                  `CTC_REQ_W-1:0] s2_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    s2_stale,
    input logic                                    s2_merge,
    input logic                                    s2_alloc,
    input logic                                    s2_park,
    input logic                                    s2_add,
    input logic [                  `CTC_CTX_W-1:0] s2_ctx,
    input logic [             `CTC_MSHR_IDX_W-1:0] s2_entry,
    input logic [                             7:0] s2_payload,
    input logic [           `CTC_MSHR_ENTRIES-1:0] s2_match_live,
    input logic [             `CTC_MSHR_IDX_W-1:0] free_idx,
    input logic                                    free_fire,
    input logic [             `CTC_MSHR_IDX_W-1:0] free_pick,
    // occupancy
    input logic [                `CTC_NUM_CTX-1:0] may_alloc,
    input logic [   `CTC_NUM_CTX*`CTC_QUOTA_W-1:0] ctx_used,
    input logic [   `CTC_NUM_CTX*`CTC_QUOTA_W-1:0] ctx_quota,
    input logic [   `CTC_NUM_CTX*`CTC_QUOTA_W-1:0] ctx_reserve,
    input logic [                `CTC_QUOTA_W-1:0] free_count,
    input logic [`CTC_NUM_CTX*(RETRY_PTR_W+1)-1:0] retry_count,
    input logic                                    node_available,
    input logic [         4*`CTC_MSHR_ENTRIES-1:0] list_nonempty,
    // clear table
    input logic                                    read_valid,
    input logic [             `CTC_MSHR_IDX_W-1:0] read_entry,
    input logic [                `CTC_TEXEL_W-1:0] window_clear
);

  localparam ENTRIES = `CTC_MSHR_ENTRIES;
  localparam NUM_CTX = `CTC_NUM_CTX;
  localparam QW = `CTC_QUOTA_W;
  localparam RC_W = RETRY_PTR_W + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // no two entries the CAM can see share a key
  logic duplicate_key;
  always_comb begin
    duplicate_key = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (visible[i] && visible[j] && entry_key[i*KEY_W+:KEY_W] == entry_key[j*KEY_W+:KEY_W]) begin
          duplicate_key = 1'b1;
        end
      end
    end
  end

  unique_key :
  assert property (!duplicate_key);
  single_match :
  assert property (s2_valid |-> $onehot0(s2_match_live));
  merge_needs_fresh_request :
  assert property (s2_merge |-> !s2_stale);
  one_outcome :
  assert property (s2_valid |-> $onehot({s2_merge, s2_alloc, s2_park}));
  alloc_into_free_entry :
  assert property (s2_alloc |-> !valid[free_idx]);
  alloc_lists_empty :
  assert property (s2_alloc |-> list_nonempty[4*free_idx+:4] == '0);

  // merging, for every entry
  localparam TILE_W = `CTC_TILE_ADDR_W;
  localparam VER_W = `CTC_VER_W;
  localparam SLOT_W = `CTC_SLOT_W;

  wire [KEY_W-1:0] s2_key = {
    s2_data[`CTC_REQ_SLOT], s2_data[`CTC_REQ_VERSION], s2_data[`CTC_REQ_TILE]
  };

  logic [ENTRIES-1:0] key_visible;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      key_visible[i] = visible[i] && entry_key[i*KEY_W+:KEY_W] == s2_key;
    end
  end

  match_complete :
  assert property (s2_valid && !s2_stale |-> (key_visible & ~s2_match_live) == '0);
  match_sound :
  assert property (s2_valid |-> (s2_match_live & ~key_visible) == '0);
  merge_taken :
  assert property (s2_valid && !s2_stale && key_visible != '0 |->
                   s2_merge && !s2_alloc && key_visible == ENTRIES'(1) << s2_entry);
  merge_into_key :
  assert property (s2_merge |->
                   !s2_stale && s2_match_live == ENTRIES'(1) << s2_entry && key_visible[s2_entry]);

  // an entry appears in the CAM and takes a new key only by its own allocation
  logic                       past_valid;
  logic [        ENTRIES-1:0] visible_past;
  logic [  ENTRIES*KEY_W-1:0] key_past;
  logic                       alloc_past;
  logic [`CTC_MSHR_IDX_W-1:0] alloc_entry_past;
  logic [          KEY_W-1:0] alloc_key_past;

  always_ff @(posedge clk) begin
    past_valid       <= rst_n;
    visible_past     <= visible;
    key_past         <= entry_key;
    alloc_past       <= rst_n && s2_alloc;
    alloc_entry_past <= free_idx;
    alloc_key_past   <= s2_key;
  end

  logic [ENTRIES-1:0] appeared_wrong;
  logic [ENTRIES-1:0] key_moved;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      appeared_wrong[i] = visible[i] && !visible_past[i] &&
          !(alloc_past && int'(alloc_entry_past) == i && entry_key[i*KEY_W+:KEY_W] == alloc_key_past);
      key_moved[i] = entry_key[i*KEY_W+:KEY_W] != key_past[i*KEY_W+:KEY_W] &&
          !(alloc_past && int'(alloc_entry_past) == i);
    end
  end

  visible_by_alloc :
  assert property (past_valid |-> appeared_wrong == '0);
  key_by_alloc :
  assert property (past_valid |-> key_moved == '0);

  // at most one install per line in flight or still to do
  logic [ENTRIES-1:0] installs_wrong;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [2:0] delayed;
      delayed = '0;
      for (int d = 0; d < 2; d++) begin
        if (done_delay[d] && int'(done_delay_entry[d]) == i) begin
          delayed += 3'd1;
        end
      end
      installs_wrong[i] = 3'(inst_busy[i]) < delayed ||
          3'(inst_busy[i]) + 3'(inst_need[2*i]) + 3'(inst_need[2*i+1]) > 3'd2 ||
          (!valid[i] && inst_busy[i] != '0) ||
          (!valid[i] && inst_need[2*i+:2] != '0 && !outdated[i] && !failed[i]);
    end
  end

  installs_bounded :
  assert property (installs_wrong == '0);

  // target conservation and pool bound
  logic [31:0] added_total;
  logic [31:0] served_total;
  logic [31:0] pending_total;
  always_comb begin
    pending_total = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      pending_total += 32'(pending[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      added_total  <= '0;
      served_total <= '0;
    end else begin
      added_total  <= added_total + 32'(s2_add);
      served_total <= served_total + 32'(m_fill_valid && m_fill_ready);
    end
  end

  targets_conserved :
  assert property (added_total - served_total == pending_total);
  pool_bound :
  assert property (pending_total <= `CTC_TARGET_POOL);
  pool_never_empty_on_add :
  assert property (s2_add |-> node_available);

  // entry release
  free_after_reads :
  assert property (free_fire |-> !read_queued[free_pick] && !read_busy[free_pick]);
  free_after_last_beat :
  assert property (free_fire |-> read_count[free_pick] == '0 && !meta_busy[free_pick]);
  free_after_metadata :
  assert property (free_fire |-> !meta_wait[free_pick]);
  free_after_targets :
  assert property (free_fire |-> pending[free_pick] == '0 && inst_busy[free_pick] == '0);
  free_invisible :
  assert property (free_fire |-> !visible[free_pick]);
  free_without_hold :
  assert property (free_fire |-> !id_hold[free_pick]);

  // quota and floor, against the configuration the permission was computed from
  function automatic logic [QW-1:0] field(input logic [NUM_CTX*QW-1:0] vector, input int c);
    return vector[c*QW+:QW];
  endfunction

  logic [NUM_CTX*QW-1:0] quota_past;
  logic [NUM_CTX*QW-1:0] reserve_past;
  always_ff @(posedge clk) begin
    quota_past   <= ctx_quota;
    reserve_past <= ctx_reserve;
  end

  logic [QW+3:0] others_short;
  always_comb begin
    others_short = '0;
    for (int d = 0; d < NUM_CTX; d++) begin
      if (d != int'(s2_ctx) && field(ctx_used, d) < field(reserve_past, d)) begin
        others_short += (QW + 4)'(field(reserve_past, d) - field(ctx_used, d));
      end
    end
  end

  quota_kept :
  assert property (s2_alloc |-> field(ctx_used, int'(s2_ctx)) < field(quota_past, int'(s2_ctx)));
  floor_kept :
  assert property (s2_alloc |-> free_count != '0 && (field(
      ctx_used, int'(s2_ctx)
  ) < field(
      reserve_past, int'(s2_ctx)
  ) || (QW + 4)'(free_count) > others_short));

  // occupancy and permissions of every context
  logic               free_past;
  logic [NUM_CTX-1:0] lowered;
  always_ff @(posedge clk) begin
    free_past <= free_fire;
    if (!rst_n) begin
      lowered <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (past_valid && field(ctx_quota, c) < field(quota_past, c)) begin
          lowered[c] <= 1'b1;
        end
      end
    end
  end

  logic [QW+3:0] shortfall[NUM_CTX];
  logic [QW+3:0] short_total;
  logic [QW+3:0] used_total;
  logic [NUM_CTX-1:0] over_quota;
  logic [NUM_CTX-1:0] floor_denied;
  logic [NUM_CTX-1:0] permission_sound;
  always_comb begin
    short_total = '0;
    used_total  = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      used_total += (QW + 4)'(field(ctx_used, c));
      shortfall[c] = field(ctx_used, c) < field(reserve_past, c) ?
          (QW + 4)'(field(reserve_past, c) - field(ctx_used, c)) : '0;
      short_total += shortfall[c];
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      over_quota[c] = !lowered[c] && field(ctx_quota, c) >= field(quota_past, c) &&
          field(ctx_used, c) > field(ctx_quota, c);
      floor_denied[c] = !free_past && ctx_quota == quota_past && ctx_reserve == reserve_past &&
          field(ctx_used, c) < field(ctx_reserve, c) && field(ctx_used, c) < field(ctx_quota, c) &&
          free_count != '0 && !may_alloc[c];
      permission_sound[c] = !may_alloc[c] ||
          (free_count != '0 && field(ctx_used, c) < field(quota_past, c) &&
           (field(ctx_used, c) < field(reserve_past, c) ||
            (QW + 4)'(free_count) > short_total - shortfall[c]));
    end
  end

  // occupancy against the entries, by the context recorded at allocation
  logic [`CTC_CTX_W-1:0] entry_ctx[ENTRIES];
  always_ff @(posedge clk) begin
    if (s2_alloc) begin
      entry_ctx[free_idx] <= s2_ctx;
    end
  end

  logic [QW-1:0] held_count[NUM_CTX];
  logic [NUM_CTX-1:0] used_wrong;
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      held_count[c] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (valid[i] && int'(entry_ctx[i]) == c) begin
          held_count[c] += QW'(1);
        end
      end
      used_wrong[c] = field(ctx_used, c) != held_count[c];
    end
  end

  used_matches_entries :
  assert property (used_wrong == '0);
  alloc_permitted :
  assert property (s2_alloc |-> may_alloc[s2_ctx]);
  release_held :
  assert property (free_fire |-> field(ctx_used, int'(entry_ctx[free_pick])) != '0);

  quota_held :
  assert property (past_valid |-> over_quota == '0);
  floor_reachable :
  assert property (past_valid |-> floor_denied == '0);
  permission_kept :
  assert property (permission_sound == '1);
  entries_conserved :
  assert property (used_total + (QW + 4)'(free_count) == (QW + 4)'(ENTRIES));
  reset_state :
  assert property (!past_valid |-> used_total == '0 && may_alloc == '0);

  // reads
  read_only_when_ready :
  assert property (m_rd_valid |-> m_rd_ready[m_rd_ctx]);
  read_after_enable :
  assert property (m_rd_valid |-> $past(enable));
  id_not_reissued :
  assert property (m_rd_valid |-> valid[m_rd_id] && read_queued[m_rd_id] && !read_busy[m_rd_id]);
  beat_for_open_read :
  assert property (s_beat_valid |-> read_count[s_beat_id] != '0);
  meta_beat_single :
  assert property (beat_meta |-> s_beat_last);
  reads_per_id :
  assert property (valid[m_rd_id] && m_rd_valid |-> read_count[m_rd_id] < 2'd2);
  fault_for_open_tile :
  assert property (s_fault_valid |-> valid[s_fault_id] && read_busy[s_fault_id]);
  meta_flag_exact :
  assert property (m_rd_valid |-> m_rd_meta == meta_queued[m_rd_id]);
  tile_after_meta :
  assert property (m_rd_valid && !meta_queued[m_rd_id] && meta_busy[m_rd_id] |-> read_count[m_rd_id] == 2'd1);
  inst_done_expected :
  assert property (s_inst_done_valid |-> inst_busy[s_inst_done_entry] != '0);

  // read state of every entry
  logic [ENTRIES-1:0] reads_wrong;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      reads_wrong[i] = read_count[i] != 2'(meta_busy[i] && !meta_queued[i]) + 2'(read_busy[i]) ||
          (meta_queued[i] && !(read_queued[i] && meta_busy[i])) ||
          (read_queued[i] && (!valid[i] || read_busy[i])) ||
          (!valid[i] && (read_count[i] != '0 || meta_busy[i] || meta_queued[i] || read_busy[i]));
    end
  end

  reads_consistent :
  assert property (reads_wrong == '0);
  push_idle_entry :
  assert property (r_push |-> valid[r_entry] && !read_queued[r_entry] && !read_busy[r_entry] &&
                   read_count[r_entry] == '0 && !meta_busy[r_entry] && !meta_queued[r_entry] &&
                   pending[r_entry] != '0);

  // read queues, one model queue per context
  localparam IW = `CTC_MSHR_IDX_W;

  wire [`CTC_CTX_W-1:0] push_ctx = entry_ctx[r_entry];
  wire tile_issue = m_rd_valid && !meta_queued[m_rd_id];

  logic [IW-1:0] queue_entry[NUM_CTX][ENTRIES];
  logic [IW-1:0] queue_head[NUM_CTX];
  logic [IW:0] queue_length[NUM_CTX];
  logic [ENTRIES-1:0] queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        queue_head[c]   <= '0;
        queue_length[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        queue_length[c] <= queue_length[c] + (IW + 1)'(r_push && int'(push_ctx) == c) -
            (IW + 1)'(tile_issue && int'(m_rd_ctx) == c);
        if (tile_issue && int'(m_rd_ctx) == c) begin
          queue_head[c] <= queue_head[c] + IW'(1);
        end
      end
      if (r_push) begin
        queue_entry[push_ctx][IW'(queue_head[push_ctx]+IW'(queue_length[push_ctx]))] <= r_entry;
        queued[r_entry] <= 1'b1;
      end
      if (tile_issue) begin
        queued[m_rd_id] <= 1'b0;
      end
    end
  end

  read_queue_order :
  assert property (m_rd_valid |->
                   queue_length[m_rd_ctx] != '0 && queue_entry[m_rd_ctx][queue_head[m_rd_ctx]] == m_rd_id);
  read_queue_members :
  assert property (queued == read_queued);
  read_queue_room :
  assert property (r_push |-> queue_length[push_ctx] < (IW + 1)'(ENTRIES));

  // reads open at the ports, metadata reads included
  logic [1:0] reads_open[ENTRIES];
  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (!rst_n) begin
        reads_open[i] <= '0;
      end else begin
        reads_open[i] <= reads_open[i] + 2'(m_rd_valid && int'(m_rd_id) == i) -
            2'(s_beat_valid && s_beat_last && int'(s_beat_id) == i) -
            2'(s_fault_valid && int'(s_fault_id) == i);
      end
    end
  end

  logic [ENTRIES-1:0] reads_unmatched;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      reads_unmatched[i] = reads_open[i] != read_count[i] || (read_busy[i] && reads_open[i] == '0);
    end
  end

  read_open_matches :
  assert property (reads_unmatched == '0);

  // every target from its miss to its fill or retry
  localparam TARGET_W = `CTC_L1_ID_W + `CTC_MISS_ID_W;
  localparam TARGETS = 1 << TARGET_W;

  wire [TARGET_W-1:0] s_miss_target = {s_miss_data[`CTC_REQ_L1], s_miss_data[`CTC_REQ_MISS_ID]};
  wire [TARGET_W-1:0] fill_target = {m_fill_data[`CTC_FILL_L1], m_fill_data[`CTC_FILL_MISS_ID]};
  wire [TARGET_W-1:0] retry_target = {m_retry_data[`CTC_REQ_L1], m_retry_data[`CTC_REQ_MISS_ID]};
  wire fill_take = m_fill_valid && m_fill_ready;
  wire retry_take = m_retry_valid && m_retry_ready;

  logic [TARGETS-1:0] owned;
  logic [TARGETS-1:0] held;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
      held  <= '0;
    end else begin
      if (fill_take) begin
        owned[fill_target] <= 1'b0;
        held[fill_target]  <= 1'b0;
      end
      if (retry_take) begin
        owned[retry_target] <= 1'b0;
      end
      if (s2_add) begin
        held[s2_payload] <= 1'b1;
      end
      if (s_miss_valid) begin
        owned[s_miss_target] <= 1'b1;
      end
    end
  end

  // an L1 reuses a miss ID only after its fill
  miss_id_free :
  assume property (s_miss_valid |-> !owned[s_miss_target]);
  fill_once :
  assert property (fill_take |-> owned[fill_target] && held[fill_target]);
  retry_once :
  assert property (retry_take |-> owned[retry_target] && !held[retry_target]);
  add_once :
  assert property (s2_add |-> owned[s2_payload] && !held[s2_payload]);

  // translation faults
  // A target walked in the clock of a fault still sees its entry unfailed and is on m_fill in
  // the next clock, so only the targets still held and not on m_fill then must fail.
  logic [ENTRIES-1:0] faulted;
  logic [ENTRIES-1:0] install_offered;
  logic [`CTC_MSHR_IDX_W-1:0] target_entry[TARGETS];
  logic [TARGETS-1:0] fault_waited;
  logic fault_past;
  logic [`CTC_MSHR_IDX_W-1:0] fault_id_past;
  always_ff @(posedge clk) begin
    fault_id_past <= s_fault_id;
    if (s2_add) begin
      target_entry[s2_payload] <= s2_entry;
    end
    if (!rst_n) begin
      faulted         <= '0;
      install_offered <= '0;
      fault_waited    <= '0;
      fault_past      <= 1'b0;
    end else begin
      fault_past <= s_fault_valid;
      if (s2_alloc) begin
        faulted[free_idx]         <= 1'b0;
        install_offered[free_idx] <= 1'b0;
      end
      if (s_fault_valid) begin
        faulted[s_fault_id] <= 1'b1;
      end
      if (m_inst_valid) begin
        install_offered[m_inst_entry] <= 1'b1;
      end
      for (int t = 0; t < TARGETS; t++) begin
        if (fault_past && held[t] && target_entry[t] == fault_id_past &&
            !(m_fill_valid && int'(fill_target) == t)) begin
          fault_waited[t] <= 1'b1;
        end
      end
      if (fill_take) begin
        fault_waited[fill_target] <= 1'b0;
      end
    end
  end

  fault_fill_error :
  assert property (fill_take && fault_waited[fill_target] |-> m_fill_data[`CTC_FILL_ERROR]);
  fault_before_install :
  assert property (s_fault_valid |-> !install_offered[s_fault_id]);
  fault_installs_nothing :
  assert property (m_inst_valid |-> !faulted[m_inst_entry]);

  // retry store
  logic [RC_W-1:0] park_count;
  assign park_count = retry_count[s2_ctx*RC_W+:RC_W];
  retry_no_overflow :
  assert property (s2_park |-> park_count < RC_W'(RETRY_DEPTH));

  // retry term of the crossbar bound
  // The worst interval ending in this clock is tracked as its retries taken, less its parks and
  // the requests stored at its start. Two more may have waited in the output queue.
  int stored_total;
  always_comb begin
    stored_total = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      stored_total += int'(retry_count[c*RC_W+:RC_W]);
    end
  end

  int retry_excess;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_excess <= 0;
    end else if (retry_excess < -stored_total) begin
      retry_excess <= -stored_total + int'(retry_take) - int'(s2_park);
    end else begin
      retry_excess <= retry_excess + int'(retry_take) - int'(s2_park);
    end
  end

  retry_within_parks :
  assert property (retry_excess <= 2);

  // requests parked again
  // A retry that misses is on s_miss RETRY_LOOP clocks after it was taken and in the decision
  // stage two clocks later, and the tag pipeline takes one lookup per clock, so no other request
  // can be in that slot. At most 3 retries are between the store read and the tag pipeline.
  localparam RETRY_IN_FLIGHT = RETRY_LOOP + 4;
  localparam EVENT_W = 8;

  logic [RETRY_LOOP+1:0] retry_taken_past;
  logic [  TARGET_W-1:0] retry_target_past[RETRY_LOOP];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_taken_past <= '0;
    end else begin
      retry_taken_past <= {retry_taken_past[RETRY_LOOP:0], retry_take};
    end
    retry_target_past[0] <= retry_target;
    for (int k = 1; k < RETRY_LOOP; k++) begin
      retry_target_past[k] <= retry_target_past[k-1];
    end
  end

  wire retry_returns = retry_taken_past[RETRY_LOOP-1];
  wire reparked = s2_park && retry_taken_past[RETRY_LOOP+1];

  retry_loop_latency :
  assert property (s_miss_valid && retry_returns |->
                   s_miss_target == retry_target_past[RETRY_LOOP-1]);

  // allocations and QUOTA or FLOOR fields changed at the slice inputs, per clock
  logic [NUM_CTX*QW-1:0] cfg_quota_past;
  logic [NUM_CTX*QW-1:0] cfg_floor_past;
  logic [EVENT_W-1:0] limit_events;
  logic [EVENT_W-1:0] park_events;
  always_comb begin
    limit_events = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      limit_events += EVENT_W'(field(cfg_quota, c) != field(cfg_quota_past, c));
      limit_events += EVENT_W'(field(cfg_floor, c) != field(cfg_floor_past, c));
    end
    park_events = limit_events + EVENT_W'(s2_alloc);
  end

  logic [EVENT_W-1:0] park_events_past[2];
  always_ff @(posedge clk) begin
    cfg_quota_past <= cfg_quota;
    cfg_floor_past <= cfg_floor;
    if (!rst_n) begin
      park_events_past[0] <= '0;
      park_events_past[1] <= '0;
    end else begin
      park_events_past[0] <= park_events;
      park_events_past[1] <= park_events_past[0];
    end
  end

  // Every interval is charged RETRY_IN_FLIGHT per event from two clocks before it to its end.
  // The worst interval ending in this clock is kept as its re-parks less those charges.
  int repark_run;
  int repark_open;
  int repark_excess;
  always_comb begin
    repark_open = -RETRY_IN_FLIGHT * (int'(park_events_past[0]) + int'(park_events_past[1]));
    repark_excess = (repark_run > repark_open ? repark_run : repark_open) + int'(reparked) -
        RETRY_IN_FLIGHT * int'(park_events);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repark_run <= 0;
    end else begin
      repark_run <= repark_excess;
    end
  end

  reparks_within_events :
  assert property (repark_excess <= RETRY_IN_FLIGHT);

  // cover points of the test plan
  logic [ENTRIES-1:0] sibling_reads;
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      sibling_reads[i] = read_busy[i] &&
          entry_key[i*KEY_W+TILE_W+VER_W+:SLOT_W] == s2_key[TILE_W+VER_W+:SLOT_W] &&
          entry_key[i*KEY_W+:TILE_W] == s2_key[TILE_W-1:0] &&
          entry_key[i*KEY_W+TILE_W+:VER_W] != s2_key[TILE_W+:VER_W];
    end
  end

  wire s2_refused = s2_valid && !s2_stale && !s2_merge && !s2_alloc;
  wire [QW-1:0] s2_used = field(ctx_used, int'(s2_ctx));
  wire [QW-1:0] s2_quota = field(ctx_quota, int'(s2_ctx));
  wire [QW-1:0] s2_reserve = field(reserve_past, int'(s2_ctx));
  wire floors_kept = free_count != '0 && (QW + 4)'(free_count) <= others_short;

  error_several_targets :
  cover property (s_beat_valid && s_beat_error && !beat_meta && pending[s_beat_id] >= 9'd2);
  fault_with_metadata_open :
  cover property (s_fault_valid && meta_busy[s_fault_id]);
  free_held_by_walk :
  cover property (|(id_hold & valid & ~read_queued & ~read_busy & ~meta_busy));
  file_full :
  cover property (valid == '1 && s2_valid && !s2_merge);
  quota_reached :
  cover property (s2_refused && s2_used >= s2_quota);
  floor_reached :
  cover property (s2_refused && s2_used < s2_quota && s2_used >= s2_reserve && floors_kept);
  sibling_in_flight :
  cover property (s2_valid && sibling_reads != '0);
  retry_parked_again :
  cover property (reparked);

  // clear table against a copy written at allocation
  // The table is read in the clock of the sector request, so a write there would give the old
  // value. The request must name a live entry that is not being allocated.
  logic [`CTC_TEXEL_W-1:0] clear_copy[ENTRIES];
  logic [`CTC_TEXEL_W-1:0] clear_expect;
  logic clear_check;
  always_ff @(posedge clk) begin
    if (s2_alloc) begin
      clear_copy[free_idx] <= s2_data[`CTC_REQ_CLEAR];
    end
    if (read_valid) begin
      clear_expect <= clear_copy[read_entry];
    end
    clear_check <= rst_n && read_valid;
  end

  clear_read_live :
  assert property (read_valid |-> valid[read_entry] && !(s2_alloc && free_idx == read_entry));
  clear_read_value :
  assert property (clear_check |-> window_clear == clear_expect);

  // output handshakes
  fill_valid_held :
  assert property (m_fill_valid && !m_fill_ready |=> m_fill_valid);
  fill_data_stable :
  assert property (m_fill_valid && !m_fill_ready |=> $stable(m_fill_data));
  inst_valid_held :
  assert property (m_inst_valid && !m_inst_ready |=> m_inst_valid);
  inst_payload_stable :
  assert property (m_inst_valid && !m_inst_ready |=> $stable(
      m_inst_entry
  ) && $stable(
      m_inst_line
  ) && $stable(
      m_inst_data
  ) && $stable(
      m_inst_tile
  ));
  retry_valid_held :
  assert property (m_retry_valid && !m_retry_ready |=> m_retry_valid);
  retry_data_stable :
  assert property (m_retry_valid && !m_retry_ready |=> $stable(m_retry_data));

endmodule

bind ctc_mshr ctc_mshr_chk #(
    .RETRY_DEPTH(RETRY_DEPTH),
    .RETRY_PTR_W(RETRY_PTR_W),
    .RETRY_LOOP (`CTC_MSHR_RETRY_LOOP)
) u_ctc_mshr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .enable           (enable),
    .cfg_quota        (cfg_quota),
    .cfg_floor        (cfg_floor),
    .s_miss_valid     (s_miss_valid),
    .s_miss_data      (s_miss_data),
    .m_fill_valid     (m_fill_valid),
    .m_fill_ready     (m_fill_ready),
    .m_fill_data      (m_fill_data),
    .m_inst_valid     (m_inst_valid),
    .m_inst_ready     (m_inst_ready),
    .m_inst_entry     (m_inst_entry),
    .m_inst_line      (m_inst_line),
    .m_inst_data      (m_inst_data),
    .m_inst_tile      (m_inst_tile),
    .m_retry_valid    (m_retry_valid),
    .m_retry_ready    (m_retry_ready),
    .m_retry_data     (m_retry_data),
    .m_rd_valid       (m_rd_valid),
    .m_rd_ready       (m_rd_ready),
    .m_rd_id          (m_rd_id),
    .m_rd_ctx         (m_rd_ctx),
    .s_beat_valid     (s_beat_valid),
    .s_beat_id        (s_beat_id),
    .s_inst_done_valid(s_inst_done_valid),
    .s_inst_done_entry(s_inst_done_entry),
    .valid            (valid_reg),
    .outdated         (outdated_reg),
    .failed           (failed_reg),
    .inst_need        (inst_need_reg),
    .done_delay       (inst_done_valid_reg),
    .done_delay_entry (inst_done_entry_reg),
    .visible          (cam_visible),
    .read_queued      (read_queued_reg),
    .read_busy        (read_busy_reg),
    .entry_key        (entry_key),
    .pending          (pending_reg),
    .inst_busy        (inst_busy_reg),
    .read_count       (read_count_reg),
    .meta_queued      (meta_queued),
    .meta_busy        (meta_busy),
    .meta_wait        (meta_wait),
    .beat_meta        (beat_meta),
    .r_push           (r_push),
    .r_entry          (r_entry),
    .s_beat_error     (s_beat_error),
    .s_beat_last      (s_beat_last),
    .s_fault_valid    (s_fault_valid),
    .s_fault_id       (s_fault_id),
    .id_hold          (id_hold),
    .m_rd_meta        (m_rd_meta),
    .s2_valid         (s2_valid),
    .s2_data          (s2_data),
    .s2_stale         (s2_stale),
    .s2_merge         (s2_merge),
    .s2_alloc         (s2_alloc),
    .s2_park          (s2_park),
    .s2_add           (s2_add),
    .s2_ctx           (s2_ctx),
    .s2_entry         (s2_entry),
    .s2_payload       (s2_payload),
    .s2_match_live    (s2_match_live),
    .free_idx         (free_idx_reg),
    .free_fire        (free_fire),
    .free_pick        (free_pick),
    .may_alloc        (may_alloc),
    .ctx_used         (ctx_used),
    .ctx_quota        (ctx_quota),
    .ctx_reserve      (ctx_reserve),
    .free_count       (free_count),
    .retry_count      (retry_count),
    .node_available   (node_available),
    .list_nonempty    (list_nonempty),
    .read_valid       (read_valid),
    .read_entry       (read_entry),
    .window_clear     (window_clear)
);

module ctc_mshr_targets_chk #(
    parameter POOL   = `CTC_TARGET_POOL,
    parameter NODE_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              add_valid,
    input logic              release_valid,
    input logic [NODE_W-1:0] release_node,
    input logic [  POOL-1:0] free,
    input logic              pick_valid,
    input logic [NODE_W-1:0] pick
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // nodes taken by adds and not yet walked
  logic [NODE_W:0] in_use;
  logic [NODE_W:0] free_count;
  assign free_count = (NODE_W + 1)'($countones(free));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      in_use <= in_use + (NODE_W + 1)'(add_valid) - (NODE_W + 1)'(release_valid);
    end
  end

  pick_not_free :
  assert property (pick_valid |-> !free[pick]);
  pick_held_while_free :
  assert property (!pick_valid |-> free == '0);
  release_in_use :
  assert property (release_valid |-> !free[release_node] && !(pick_valid && pick == release_node));
  nodes_conserved :
  assert property (free_count + (NODE_W + 1)'(pick_valid) + in_use == (NODE_W + 1)'(POOL));

endmodule

bind ctc_mshr_targets ctc_mshr_targets_chk #(
    .POOL  (POOL),
    .NODE_W(NODE_W)
) u_ctc_mshr_targets_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .add_valid    (add_valid),
    .release_valid(release_valid),
    .release_node (release_node),
    .free         (free_reg),
    .pick_valid   (pick_valid_reg),
    .pick         (pick_reg)
);

module ctc_mshr_service_chk #(
    parameter ENTRIES  = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W  = `CTC_MSHR_IDX_W,
    parameter TARGETS  = `CTC_TARGET_POOL,
    parameter TARGET_W = 8,
    parameter SLOTS    = 4,
    parameter SLOT_W   = 2
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            add_valid,
    input logic [                             ENTRY_W+1:0] add_list,
    input logic                                            add_merge,
    input logic [                             ENTRY_W+1:0] merge_list,
    input logic [                           4*ENTRIES-1:0] list_nonempty,
    input logic [                            TARGET_W-1:0] new_node,
    input logic [                             TARGETS-1:0] free,
    input logic                                            pick_valid,
    input logic [                            TARGET_W-1:0] pick,
    input logic [                            TARGET_W-1:0] pool_head     [4*ENTRIES],
    input logic [TARGET_W+`CTC_L1_ID_W+`CTC_MISS_ID_W-1:0] pool          [  TARGETS],
    input logic                                            detach,
    input logic [                               ENTRY_W:0] pick_line,
    input logic [                                     1:0] detach_present,
    input logic                                            slot_alloc,
    input logic [                              SLOT_W-1:0] free_slot,
    input logic                                            walk,
    input logic [                                SLOT_W:0] walk_list,
    input logic [                            TARGET_W-1:0] walk_node,
    input logic [                               SLOTS-1:0] busy,
    input logic [                             2*SLOTS-1:0] present,
    input logic [                            TARGET_W-1:0] slot_head     [  2*SLOTS],
    input logic [                               SLOTS-1:0] release_slot,
    input logic [                              SLOT_W-1:0] oldest_slot,
    input logic [                              SLOT_W-1:0] next_slot,
    input logic [                               SLOTS-1:0] inst,
    input logic [                             2*SLOTS-1:0] loaded,
    input logic [                             2*SLOTS-1:0] bad,
    input logic [                             ENTRY_W-1:0] slot_entry    [    SLOTS],
    input logic [                               SLOTS-1:0] slot_line,
    input logic [                              SLOT_W-1:0] inst_slot,
    input logic                                            inst_valid,
    input logic                                            inst_drop,
    input logic [                             ENTRY_W-1:0] inst_entry,
    input logic                                            inst_line
);

  localparam POOL = TARGETS;
  localparam NODE_W = TARGET_W;
  localparam PAYLOAD_W = `CTC_L1_ID_W + `CTC_MISS_ID_W;
  localparam POOL_LISTS = 4 * ENTRIES;
  localparam POOL_LIST_W = ENTRY_W + 2;
  localparam SLOT_LIST_W = SLOT_W + 1;
  localparam LIST_ID_W = (POOL_LIST_W > SLOT_LIST_W) ? POOL_LIST_W : SLOT_LIST_W;
  localparam PLACE_W = NODE_W + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // list and place of every node in use, the place counted from the end of its list
  logic [POOL-1:0] used;
  logic [POOL-1:0] in_slot;
  logic [LIST_ID_W-1:0] list_of[POOL];
  logic [PLACE_W-1:0] place[POOL];

  wire add_to_slot = detach && add_list[POOL_LIST_W-1:1] == pick_line;
  wire add_linked = add_merge && list_nonempty[merge_list];

  always_ff @(posedge clk) begin
    for (int n = 0; n < POOL; n++) begin
      if (!rst_n) begin
        used[n] <= 1'b0;
      end else begin
        if (detach && used[n] && !in_slot[n] && list_of[n][POOL_LIST_W-1:1] == pick_line) begin
          in_slot[n] <= 1'b1;
          list_of[n] <= LIST_ID_W'({free_slot, list_of[n][0]});
        end
        if (walk && walk_node == NODE_W'(n)) used[n] <= 1'b0;
        if (add_valid && new_node == NODE_W'(n)) begin
          used[n] <= 1'b1;
          place[n] <= add_linked ? place[pool_head[merge_list]] + PLACE_W'(1) : '0;
          in_slot[n] <= add_to_slot;
          list_of[n] <= add_to_slot ? LIST_ID_W'({free_slot, add_list[0]}) : LIST_ID_W'(add_list);
        end
      end
    end
  end

  // each list's members are counted, which with the links makes their places distinct
  logic [PLACE_W-1:0] pool_members[POOL_LISTS];
  logic [PLACE_W-1:0] slot_members[2*SLOTS];
  logic [POOL-1:0] partition_wrong;
  logic [POOL-1:0] link_wrong;
  logic [POOL-1:0] member_wrong;
  logic [POOL_LISTS-1:0] pool_head_wrong;
  logic [2*SLOTS-1:0] slot_head_wrong;
  logic [SLOTS-1:0] slot_holds;

  always_comb begin
    for (int l = 0; l < POOL_LISTS; l++) pool_members[l] = '0;
    for (int l = 0; l < 2 * SLOTS; l++) slot_members[l] = '0;
    slot_holds = '0;
    for (int n = 0; n < POOL; n++) begin
      logic [NODE_W-1:0] next;
      logic [NODE_W-1:0] head;
      logic active;
      next = pool[n][NODE_W+PAYLOAD_W-1:PAYLOAD_W];
      if (in_slot[n]) begin
        head   = slot_head[list_of[n][SLOT_LIST_W-1:0]];
        active = busy[list_of[n][SLOT_LIST_W-1:1]] && present[list_of[n][SLOT_LIST_W-1:0]];
      end else begin
        head   = pool_head[list_of[n][POOL_LIST_W-1:0]];
        active = list_nonempty[list_of[n][POOL_LIST_W-1:0]];
      end
      partition_wrong[n] = 2'(free[n]) + 2'(pick_valid && pick == NODE_W'(n)) + 2'(used[n]) != 2'd1;
      link_wrong[n] = 1'b0;
      member_wrong[n] = 1'b0;
      if (used[n]) begin
        if (next == NODE_W'(n)) begin
          link_wrong[n] = place[n] != '0;
        end else begin
          link_wrong[n] = !used[next] || in_slot[next] != in_slot[n] ||
              list_of[next] != list_of[n] || place[next] + PLACE_W'(1) != place[n];
        end
        member_wrong[n] = !active || !used[head] || in_slot[head] != in_slot[n] ||
            list_of[head] != list_of[n] || place[n] > place[head];
        if (in_slot[n]) begin
          slot_members[list_of[n][SLOT_LIST_W-1:0]] += PLACE_W'(1);
          slot_holds[list_of[n][SLOT_LIST_W-1:1]] = 1'b1;
        end else begin
          pool_members[list_of[n][POOL_LIST_W-1:0]] += PLACE_W'(1);
        end
      end
    end
    for (int l = 0; l < POOL_LISTS; l++) begin
      logic [NODE_W-1:0] head;
      head = pool_head[l];
      pool_head_wrong[l] = list_nonempty[l] &&
          (!used[head] || in_slot[head] || list_of[head] != LIST_ID_W'(l) ||
           pool_members[l] != place[head] + PLACE_W'(1));
    end
    for (int l = 0; l < 2 * SLOTS; l++) begin
      logic [NODE_W-1:0] head;
      head = slot_head[l];
      slot_head_wrong[l] = busy[l/2] && present[l] &&
          (!used[head] || !in_slot[head] || list_of[head] != LIST_ID_W'(l) ||
           slot_members[l] != place[head] + PLACE_W'(1));
    end
  end

  nodes_partitioned :
  assert property (partition_wrong == '0);
  lists_linked :
  assert property (link_wrong == '0);
  members_reachable :
  assert property (member_wrong == '0);
  heads_in_list :
  assert property (pool_head_wrong == '0 && slot_head_wrong == '0);
  add_takes_free :
  assert property (add_valid |-> pick_valid && !used[new_node]);
  walk_own_chain :
  assert property (walk |-> used[walk_node] && in_slot[walk_node] &&
                   list_of[walk_node] == LIST_ID_W'(walk_list));
  detach_to_slot :
  assert property (detach && detach_present != 2'b00 |-> slot_alloc);
  slot_kept :
  assert property ((release_slot & slot_holds) == '0);

  // busy slots lie in ring order from the oldest slot up to the allocation pointer
  logic [SLOTS-1:0] in_ring;
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (next_slot == oldest_slot) in_ring[slot] = busy[oldest_slot];
      else in_ring[slot] = SLOT_W'(SLOT_W'(slot) - oldest_slot) < SLOT_W'(next_slot - oldest_slot);
    end
  end

  busy_in_ring :
  assert property ((busy & ~in_ring) == '0);

  oldest_busy :
  assert property (busy == '0 || busy[oldest_slot]);

  // The registered install choice must name the slot that a search of the current slot
  // state would find, the oldest busy slot with an install.
  logic inst_any;
  logic [SLOT_W-1:0] inst_oldest;
  always_comb begin
    inst_any = 1'b0;
    inst_oldest = oldest_slot;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      logic [SLOT_W-1:0] age;
      age = oldest_slot + SLOT_W'(k);
      if (busy[age] && inst[age]) begin
        inst_any = 1'b1;
        inst_oldest = age;
      end
    end
  end

  wire inst_loaded = loaded[{inst_slot, 1'b0}] && loaded[{inst_slot, 1'b1}];
  wire inst_bad = bad[{inst_slot, 1'b0}] || bad[{inst_slot, 1'b1}];

  inst_in_busy :
  assert property ((inst & ~busy) == '0);
  inst_choice_oldest :
  assert property (inst_any |-> inst_slot == inst_oldest);
  inst_choice_live :
  assert property (inst_valid || inst_drop |-> busy[inst_slot] && inst[inst_slot]);
  inst_choice_valid :
  assert property (inst_valid == (inst_any && inst_loaded && !inst_bad));
  inst_choice_drop :
  assert property (inst_drop == (inst_any && inst_loaded && inst_bad));
  inst_choice_entry :
  assert property (inst_any |-> inst_entry == slot_entry[inst_slot] &&
                   inst_line == slot_line[inst_slot]);

endmodule

bind ctc_mshr_service ctc_mshr_service_chk #(
    .ENTRIES (ENTRIES),
    .ENTRY_W (ENTRY_W),
    .TARGETS (TARGETS),
    .TARGET_W(TARGET_W),
    .SLOTS   (SLOTS),
    .SLOT_W  (SLOT_W)
) u_ctc_mshr_service_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .add_valid     (add_valid),
    .add_list      (add_list),
    .add_merge     (add_merge),
    .merge_list    (merge_list),
    .list_nonempty (list_nonempty),
    .new_node      (u_targets.new_node),
    .free          (u_targets.free_reg),
    .pick_valid    (u_targets.pick_valid_reg),
    .pick          (u_targets.pick_reg),
    .pool_head     (u_targets.head_reg),
    .pool          (u_targets.pool_reg),
    .detach        (pick_fire),
    .pick_line     (pick_line),
    .detach_present(detach_present),
    .slot_alloc    (slot_alloc),
    .free_slot     (free_slot),
    .walk          (walk_fire),
    .walk_list     (walk_list),
    .walk_node     (walk_node),
    .busy          (busy_reg),
    .oldest_slot   (oldest_reg),
    .next_slot     (next_reg),
    .present       (present_reg),
    .slot_head     (head_reg),
    .release_slot  (release_slot),
    .inst          (inst_reg),
    .loaded        (loaded_reg),
    .bad           (bad_reg),
    .slot_entry    (entry_reg),
    .slot_line     (line_reg),
    .inst_slot     (inst_slot_reg),
    .inst_valid    (inst_valid_reg),
    .inst_drop     (inst_drop_reg),
    .inst_entry    (inst_entry_reg),
    .inst_line     (inst_line_reg)
);

module ctc_mshr_meta_chk #(
    parameter SLOTS  = 8,
    parameter SLOT_W = 3,
    parameter LINE_W = `CTC_ADDR_W - 5
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [`CTC_MSHR_ENTRIES-1:0] wait_entries,
    input logic [`CTC_MSHR_ENTRIES-1:0] busy_entries,
    input logic [`CTC_MSHR_ENTRIES-1:0] owner_entries,
    input logic [           SLOT_W-1:0] table_of         [`CTC_MSHR_ENTRIES],
    input logic [            SLOTS-1:0] slot_valid,
    input logic [            SLOTS-1:0] slot_data,
    input logic [            SLOTS-1:0] slot_inst,
    input logic                         r_valid,
    input logic                         r_register,
    input logic                         r_join,
    input logic [           SLOT_W-1:0] r_match_slot,
    input logic                         m_inst_valid,
    input logic                         m_inst_ready,
    input logic                         s_inst_done_valid,
    input logic [           SLOT_W-1:0] s_inst_done_tag,
    input logic                         res_valid,
    input logic [  `CTC_MSHR_IDX_W-1:0] res_entry,
    input logic                         answer_valid,
    input logic                         answer_owner,
    input logic [  `CTC_MSHR_IDX_W-1:0] answer_entry,
    // line table
    input logic                         line_write,
    input logic [  `CTC_MSHR_IDX_W-1:0] line_entry,
    input logic [           LINE_W-1:0] line_value,
    input logic                         head_load,
    input logic [  `CTC_MSHR_IDX_W-1:0] head_load_entry,
    input logic                         issue_meta,
    input logic [  `CTC_MSHR_IDX_W-1:0] issue_entry,
    input logic [           LINE_W-1:0] issue_line
);

  localparam ENTRIES = `CTC_MSHR_ENTRIES;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // every waiting entry points at a live slot
  logic wait_orphan;
  logic owner_orphan;
  always_comb begin
    wait_orphan  = 1'b0;
    owner_orphan = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (wait_entries[i] && !slot_valid[table_of[i]]) begin
        wait_orphan = 1'b1;
      end
      if (owner_entries[i] && busy_entries[i] && !slot_valid[table_of[i]]) begin
        owner_orphan = 1'b1;
      end
    end
  end

  // a slot without its line has its owner's read still to come
  logic place_orphan;
  always_comb begin
    place_orphan = 1'b0;
    for (int t = 0; t < SLOTS; t++) begin
      logic fed;
      fed = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (owner_entries[i] && table_of[i] == SLOT_W'(t) &&
            (busy_entries[i] || (answer_valid && answer_owner && int'(answer_entry) == i))) begin
          fed = 1'b1;
        end
      end
      if (slot_valid[t] && !slot_data[t] && !fed) begin
        place_orphan = 1'b1;
      end
    end
  end

  waiter_has_slot :
  assert property (!wait_orphan);
  place_has_reader :
  assert property (!place_orphan);
  owner_has_slot :
  assert property (!owner_orphan);
  wait_excludes_busy :
  assert property ((wait_entries & busy_entries) == '0);
  join_live_slot :
  assert property (r_valid && r_join |-> slot_valid[r_match_slot]);
  one_outcome :
  assert property (r_valid |-> !(r_register && r_join));
  install_taken :
  assert property (m_inst_valid |-> m_inst_ready);
  install_done_expected :
  assert property (s_inst_done_valid |-> slot_inst[s_inst_done_tag] && slot_valid[s_inst_done_tag]);
  resolve_from_data :
  assert property (res_valid |-> wait_entries[res_entry] && slot_data[table_of[res_entry]]);

  // metadata read address against a copy of the line table written at allocation
  // A table read in the clock of a write to the same entry would return the old line.
  logic [LINE_W-1:0] line_copy[ENTRIES];
  always_ff @(posedge clk) begin
    if (line_write) begin
      line_copy[line_entry] <= line_value;
    end
  end

  line_read_after_write :
  assert property (head_load |-> !(line_write && line_entry == head_load_entry));
  issue_line_value :
  assert property (issue_meta |-> issue_line == line_copy[issue_entry]);

endmodule

bind ctc_mshr_meta ctc_mshr_meta_chk #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W),
    .LINE_W(LINE_W)
) u_ctc_mshr_meta_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .wait_entries     (wait_reg),
    .busy_entries     (busy_reg),
    .owner_entries    (owner_reg),
    .table_of         (table_of_reg),
    .slot_valid       (slot_valid_reg),
    .slot_data        (slot_data_reg),
    .slot_inst        (slot_inst_reg),
    .r_valid          (r_valid_reg),
    .r_register       (r_register),
    .r_join           (r_join),
    .r_match_slot     (r_match_slot_reg),
    .m_inst_valid     (m_inst_valid),
    .m_inst_ready     (m_inst_ready),
    .s_inst_done_valid(s_inst_done_valid),
    .s_inst_done_tag  (s_inst_done_tag),
    .res_valid        (res_valid_reg),
    .res_entry        (res_entry_reg),
    .answer_valid     (o_valid_reg),
    .answer_owner     (o_owner),
    .answer_entry     (o_entry_reg),
    .line_write       (d_valid && d_alloc),
    .line_entry       (d_entry),
    .line_value       (d_line),
    .head_load        (head_load),
    .head_load_entry  (head_load_entry),
    .issue_meta       (issue_meta),
    .issue_entry      (issue_entry),
    .issue_line       (issue_line)
);

module ctc_mshr_window_chk (
    input logic clk,
    input logic rst_n,
    input logic s_req_valid,
    input logic decomp_valid,
    input logic decomp_ready,
    input logic m_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // sector requests in flight between the service and the decoded output
  logic [3:0] in_flight;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 4'(s_req_valid) - 4'(m_valid);
    end
  end

  decomp_never_stalls :
  assert property (decomp_valid |-> decomp_ready);
  decoded_expected :
  assert property (m_valid |-> in_flight != '0);
  decode_latency :
  assert property (in_flight <= 4'd6);

endmodule

bind ctc_mshr_window ctc_mshr_window_chk u_ctc_mshr_window_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_req_valid (s_req_valid),
    .decomp_valid(c_valid_reg),
    .decomp_ready(s_ready),
    .m_valid     (m_valid)
);
