`include "ctc_defs.vh"

module ctc_l2_tag_chk (
    input                                    clk,
    input                                    rst_n,
    input                                    enable,
    input                                    init_done,
    input [            `CTC_PART_MODE_W-1:0] cfg_part_mode,
    input [                  `CTC_CTX_W-1:0] cfg_stereo_a,
    input [                  `CTC_CTX_W-1:0] cfg_stereo_b,
    input [`CTC_NUM_CTX*`CTC_WAY_MASK_W-1:0] cfg_way_mask,
    input                                    bcast_valid,
    input [                 `CTC_SLOT_W-1:0] bcast_slot,
    input [                  `CTC_VER_W-1:0] bcast_version,
    input                                    sweep_valid,
    input                                    sweep_ready,
    input                                    credit_ok,
    input [          `CTC_SWEEP_INDEX_W-1:0] sweep_index,
    input                                    s_req_valid,
    input                                    s_req_ready,
    input [                  `CTC_REQ_W-1:0] s_req_data,
    input                                    s_retry_valid,
    input                                    s_retry_ready,
    input [                  `CTC_REQ_W-1:0] s_retry_data,
    input                                    s_inst_valid,
    input                                    s_inst_ready,
    input [             `CTC_MSHR_IDX_W-1:0] s_inst_entry,
    input [                 `CTC_SLOT_W-1:0] s_inst_slot,
    input [                  `CTC_VER_W-1:0] s_inst_version,
    input [            `CTC_TILE_ADDR_W-1:0] s_inst_tile,
    input                                    s_inst_line,
    input [                 `CTC_LINE_W-1:0] s_inst_data,
    input                                    m_inst_done_valid,
    input                                    m_miss_valid,
    input [                             3:0] fifo_count,
    input [                             3:0] in_flight,
    input [                  `CTC_CTX_W-1:0] r_ctx_reg,
    input                                    d_valid_reg,
    input                                    d_install_reg,
    input                                    d_sweep_reg,
    input [                             3:0] d_way_reg,
    input [                             6:0] d_set_reg,
    input [                            25:0] d_addr_reg,
    input [                 `CTC_SLOT_W-1:0] d_slot_reg,
    input [                  `CTC_VER_W-1:0] d_version_reg,
    input                                    d_hit,
    input [                             3:0] d_hit_way,
    input [                             3:0] d_victim,
    input                                    tag_we,
    input [                           703:0] tags_next,
    input                                    state_we,
    input [                            63:0] state_next,
    input                                    init_busy,
    input [                             6:0] init_addr,
    input                                    r_valid_reg,
    input [                             6:0] r_set_reg,
    input [                           703:0] r_tags,
    input [                            63:0] r_state,
    input                                    c_valid_reg,
    input [                             6:0] c_set_reg,
    input [                           703:0] c_tags,
    input [                            63:0] c_state,
    input [                           703:0] d_tags,
    input [                            63:0] d_state,
    input [                            15:0] d_exact,
    input [                 `CTC_SLOT_W-1:0] d_sweep_slot,
    input [                  `CTC_VER_W-1:0] d_sweep_line_version,
    input                                    w1_valid_reg,
    input [                             6:0] w1_set_reg,
    input [                           703:0] w1_tags_reg,
    input [                            63:0] w1_state_reg
);

  localparam WAYS = 16;
  localparam TAG_W = 44;
  localparam FIFO_DEPTH = 7;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic unique_tags(input logic [703:0] tags, input logic [63:0] state);
    unique_tags = 1'b1;
    for (int i = 0; i < WAYS; i++) begin
      for (int j = i + 1; j < WAYS; j++) begin
        if (state[i*4+3] && state[j*4+3] && (tags[i*TAG_W+:TAG_W] == tags[j*TAG_W+:TAG_W])) begin
          unique_tags = 1'b0;
        end
      end
    end
  endfunction

  function automatic logic [15:0] allocation_mask(input logic [2:0] ctx);
    logic [15:0] own;
    own = cfg_way_mask[ctx*16+:16];
    case (cfg_part_mode)
      `CTC_PART_SHARED: allocation_mask = 16'hffff;
      `CTC_PART_PARTITIONED: allocation_mask = own;
      `CTC_PART_STEREO:
      allocation_mask = (ctx == cfg_stereo_a || ctx == cfg_stereo_b) ?
          (cfg_way_mask[cfg_stereo_a*16+:16] | cfg_way_mask[cfg_stereo_b*16+:16]) : own;
      default: allocation_mask = 16'hffff;
    endcase
  endfunction

  wire req_take = s_req_valid && s_req_ready;
  wire retry_take = s_retry_valid && s_retry_ready;
  wire inst_take = s_inst_valid && s_inst_ready;
  wire sweep_take = sweep_valid && sweep_ready;

  // input handshakes
  req_valid_held :
  assert property (s_req_valid && !s_req_ready |=> s_req_valid);
  req_data_stable :
  assert property (s_req_valid && !s_req_ready |=> $stable(s_req_data));
  retry_valid_held :
  assert property (s_retry_valid && !s_retry_ready |=> s_retry_valid);
  retry_data_stable :
  assert property (s_retry_valid && !s_retry_ready |=> $stable(s_retry_data));
  inst_valid_held :
  assert property (s_inst_valid && !s_inst_ready |=> s_inst_valid);
  inst_data_stable :
  assert property (s_inst_valid && !s_inst_ready |=> $stable(
      {s_inst_entry, s_inst_slot, s_inst_version, s_inst_tile, s_inst_line, s_inst_data}
  ));

  sweep_valid_held :
  assert property (sweep_valid && !sweep_ready |=> sweep_valid);
  sweep_index_stable :
  assert property (sweep_valid && !sweep_ready |=> $stable(sweep_index));

  // sweep share of the issue slots
  wire lookup_waiting = credit_ok && (s_retry_valid || s_req_valid);
  wire lookup_take = req_take || retry_take;
  wire run = enable && init_done;
  reg  sweep_won_reg;
  reg  sweep_refused_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_won_reg     <= 1'b0;
      sweep_refused_reg <= 1'b0;
    end else begin
      if (sweep_take && lookup_waiting) begin
        sweep_won_reg <= 1'b1;
      end else if (lookup_take) begin
        sweep_won_reg <= 1'b0;
      end
      if (sweep_take) begin
        sweep_refused_reg <= 1'b0;
      end else if (sweep_valid && run && !s_inst_valid) begin
        sweep_refused_reg <= 1'b1;
      end
    end
  end

  lookup_refused_for_sweep_only :
  assert property (lookup_waiting && run && !s_inst_valid |-> lookup_take || sweep_take);
  sweep_every_other_slot :
  assert property (sweep_won_reg && lookup_waiting |-> !sweep_take);
  sweep_refused_once :
  assert property (sweep_valid && run && !s_inst_valid && sweep_refused_reg |-> sweep_take);
  sweep_slot_given_up :
  cover property (sweep_valid && lookup_take);

  // one operation per clock, nothing before the walk ends
  one_issue :
  assert property ($onehot0({req_take, retry_take, inst_take, sweep_take}));
  ready_after_init :
  assert property ((s_req_ready || s_retry_ready || s_inst_ready || sweep_ready) |-> init_done &&
      enable);
  // the walk owns the shadow write port, so no commit may arrive before it ends
  no_commit_in_walk :
  assert property (bcast_valid |-> init_done);
  walk_length :
  assert property (init_busy |-> !init_done);

  // every accepted install is answered exactly once, within the pipeline depth
  int installs_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      installs_open <= 0;
    end else begin
      installs_open <= installs_open + int'(inst_take) - int'(m_inst_done_valid);
    end
  end

  inst_done_matched :
  assert property (m_inst_done_valid |-> installs_open > 0);
  inst_done_bound :
  assert property (installs_open <= 5);
  miss_or_done :
  assert property (!(m_miss_valid && m_inst_done_valid));

  // hit queue credit
  fifo_credit :
  assert property (32'(fifo_count) + 32'(in_flight) <= FIFO_DEPTH);

  // the checker's own copy of the tags
  logic [703:0] tag_copy  [128];
  logic [ 15:0] valid_copy[128];

  always_ff @(posedge clk) begin
    if (init_busy) begin
      valid_copy[init_addr] <= '0;
    end else if (state_we) begin
      for (int w = 0; w < WAYS; w++) begin
        valid_copy[d_set_reg][w] <= state_next[w*4+3];
      end
    end
    if (tag_we) begin
      tag_copy[d_set_reg] <= tags_next;
    end
  end

  // shadow in force from the clock after a broadcast
  logic [`CTC_VER_W-1:0] shadow_copy[1024];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 1024; slot++) begin
        shadow_copy[slot] <= '0;
      end
    end else if (bcast_valid) begin
      shadow_copy[bcast_slot] <= bcast_version;
    end
  end

  // ways cleared by a sweep step, until an install writes them again
  logic [15:0] swept_copy[128];
  wire [`CTC_SLOT_W-1:0] swept_slot = tag_copy[d_set_reg][d_way_reg*TAG_W+`CTC_VER_W+:`CTC_SLOT_W];
  wire [`CTC_VER_W-1:0] swept_version = tag_copy[d_set_reg][d_way_reg*TAG_W+:`CTC_VER_W];
  wire swept_valid_before = valid_copy[d_set_reg][d_way_reg];
  wire swept_valid_after = state_we ? state_next[d_way_reg*4+3] : swept_valid_before;
  wire sweep_step = d_valid_reg && d_sweep_reg;
  wire [`CTC_SLOT_W+`CTC_VER_W-1:0] swept_key =
      tag_copy[d_set_reg][d_way_reg*TAG_W+:`CTC_SLOT_W+`CTC_VER_W];

  always_ff @(posedge clk) begin
    if (init_busy) begin
      swept_copy[init_addr] <= '0;
    end else begin
      if (sweep_step && swept_valid_before && !swept_valid_after) begin
        swept_copy[d_set_reg][d_way_reg] <= 1'b1;
      end
      if (tag_we) begin
        swept_copy[d_set_reg][d_victim] <= 1'b0;
      end
    end
  end

  sweep_written_in_time :
  assert property (sweep_take |-> ##3 sweep_step && d_set_reg == $past(
      sweep_index[6:0], 3
  ) && d_way_reg == $past(
      sweep_index[10:7], 3
  ));
  sweep_leaves_current_lines :
  assert property (sweep_step && swept_valid_after |-> swept_version == shadow_copy[swept_slot]);
  sweep_only_clears :
  assert property (sweep_step && state_we |-> !swept_valid_after && !tag_we);
  swept_line_not_hit :
  assert property (d_hit |-> !swept_copy[d_set_reg][d_hit_way]);

  writes_in_decision :
  assert property ((tag_we || state_we) |-> d_valid_reg);
  writes_keep_tags_unique :
  assert property ((tag_we || state_we) |-> unique_tags(tags_next, state_next));
  hit_is_lookup :
  assert property (d_hit |-> d_valid_reg && !d_install_reg);
  hit_line_resident :
  assert property (d_hit |-> valid_copy[d_set_reg][d_hit_way]
      && tag_copy[d_set_reg][d_hit_way*TAG_W+:TAG_W] == {d_addr_reg, d_slot_reg, d_version_reg});

  // The tag array is not cleared by the init walk, so a set is compared only once a write has
  // given the copy and the array the same contents. The state array is cleared by the walk.
  logic [ 63:0] state_copy[128];
  logic [127:0] tag_known;

  always_ff @(posedge clk) begin
    if (init_busy) begin
      state_copy[init_addr] <= '0;
      tag_known[init_addr]  <= 1'b0;
    end else if (state_we) begin
      state_copy[d_set_reg] <= state_next;
    end
    if (tag_we) begin
      tag_known[d_set_reg] <= 1'b1;
    end
  end

  function automatic logic set_current(input logic [6:0] set, input logic [703:0] tags,
                                       input logic [63:0] state);
    set_current = state == state_copy[set] && (!tag_known[set] || tags == tag_copy[set]);
  endfunction

  logic [15:0] d_copy_exact;
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      d_copy_exact[w] =
          tag_copy[d_set_reg][w*TAG_W+:TAG_W] == {d_addr_reg, d_slot_reg, d_version_reg};
    end
  end

  // every stage sees its set as if the operations ahead of it had run one at a time
  read_stage_current :
  assert property (r_valid_reg |-> set_current(r_set_reg, r_tags, r_state));
  compare_stage_current :
  assert property (c_valid_reg |-> set_current(c_set_reg, c_tags, c_state));
  decide_stage_current :
  assert property (d_valid_reg |-> set_current(d_set_reg, d_tags, d_state));
  decide_compare_current :
  assert property (d_valid_reg && tag_known[d_set_reg] |-> d_exact == d_copy_exact);
  sweep_line_current :
  assert property (d_valid_reg && d_sweep_reg && tag_known[d_set_reg] |->
                   {d_sweep_slot, d_sweep_line_version} == swept_key);
  last_write_current :
  assert property (w1_valid_reg |-> set_current(w1_set_reg, w1_tags_reg, w1_state_reg));
  walk_idle :
  assert property (init_busy |-> !(r_valid_reg || c_valid_reg || d_valid_reg ||
                                       w1_valid_reg || init_done));

  // installs stay inside the mask computed when the install was in the read stage
  logic [15:0] compare_mask;
  logic [15:0] decision_mask;

  always_ff @(posedge clk) begin
    compare_mask  <= allocation_mask(r_ctx_reg);
    decision_mask <= compare_mask;
  end

  install_in_mask :
  assert property (tag_we |-> decision_mask[d_victim]);
  install_is_install :
  assert property (tag_we |-> d_install_reg);


  // cover points
  wire decide_lookup = d_valid_reg && !d_install_reg && !d_sweep_reg;
  logic [15:0] other_version;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      other_version[w] = valid_copy[d_set_reg][w] &&
          (tag_copy[d_set_reg][w*TAG_W+`CTC_VER_W+:TAG_W-`CTC_VER_W] == {d_addr_reg, d_slot_reg}) &&
          (tag_copy[d_set_reg][w*TAG_W+:`CTC_VER_W] != d_version_reg);
    end
  end

  // last install seen for each of 64 tile groups
  logic sibling_valid[64];
  logic [`CTC_SLOT_W-1:0] sibling_slot[64];
  logic [`CTC_TILE_ADDR_W-1:0] sibling_tile[64];
  logic sibling_line[64];
  logic [`CTC_VER_W-1:0] sibling_version[64];
  wire [5:0] tile_group = s_inst_tile[5:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 64; i++) sibling_valid[i] <= 1'b0;
    end else if (inst_take) begin
      sibling_valid[tile_group]   <= 1'b1;
      sibling_slot[tile_group]    <= s_inst_slot;
      sibling_tile[tile_group]    <= s_inst_tile;
      sibling_line[tile_group]    <= s_inst_line;
      sibling_version[tile_group] <= s_inst_version;
    end
  end

  wire [`CTC_CTX_W-1:0] request_ctx = s_req_data[`CTC_REQ_CTX];
  wire [2+2*`CTC_CTX_W-1:0] mode = {cfg_part_mode, cfg_stereo_a, cfg_stereo_b};

  install_after_commit :
  cover property (inst_take && (s_inst_version != shadow_copy[s_inst_slot]));
  other_version_resident :
  cover property (decide_lookup && (other_version != 16'd0));
  sibling_other_version :
  cover property (inst_take && sibling_valid[tile_group] && (sibling_slot[tile_group] == s_inst_slot) &&
                  (sibling_tile[tile_group] == s_inst_tile) && (sibling_line[tile_group] != s_inst_line) &&
                  (sibling_version[tile_group] != s_inst_version));
  way_mask_under_load :
  cover property ((in_flight != 4'd0) && (cfg_way_mask != $past(cfg_way_mask)));
  mode_under_load :
  cover property ((in_flight != 4'd0) && (mode != $past(mode)));
  stereo_pair_changed :
  cover property ((cfg_part_mode == `CTC_PART_STEREO) && ($past(
      cfg_part_mode
  ) == `CTC_PART_STEREO) && ({cfg_stereo_a, cfg_stereo_b} != $past(
      {cfg_stereo_a, cfg_stereo_b}
  )));
  empty_allocation_mask :
  cover property (req_take && (allocation_mask(request_ctx) == 16'd0));
  hit_queue_full :
  cover property (s_req_valid && (32'(fifo_count) + 32'(in_flight) == FIFO_DEPTH));

endmodule

// the output queue of the unit is outside the pipeline
/* verilator lint_off DECLFILENAME */
module ctc_l2_tag_fill_chk (
    input                   clk,
    input                   rst_n,
    input                   m_fill_valid,
    input                   m_fill_ready,
    input [`CTC_FILL_W-1:0] m_fill_data,
    input                   fifo_push,
    input                   fifo_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // fill output handshake
  fill_valid_held :
  assert property (m_fill_valid && !m_fill_ready |=> m_fill_valid);
  fill_data_stable :
  assert property (m_fill_valid && !m_fill_ready |=> $stable(m_fill_data));

  // hit queue room
  fifo_no_overflow :
  assert property (fifo_push |-> fifo_ready);

endmodule
/* verilator lint_on DECLFILENAME */

bind ctc_l2_tag_pipe ctc_l2_tag_chk u_ctc_l2_tag_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .enable              (enable),
    .init_done           (init_done),
    .cfg_part_mode       (cfg_part_mode),
    .cfg_stereo_a        (cfg_stereo_a),
    .cfg_stereo_b        (cfg_stereo_b),
    .cfg_way_mask        (cfg_way_mask),
    .bcast_valid         (bcast_valid),
    .bcast_slot          (bcast_slot),
    .bcast_version       (bcast_version),
    .sweep_valid         (sweep_valid),
    .sweep_ready         (sweep_ready),
    .credit_ok           (credit_ok),
    .sweep_index         (sweep_index),
    .s_req_valid         (s_req_valid),
    .s_req_ready         (s_req_ready),
    .s_req_data          (s_req_data),
    .s_retry_valid       (s_retry_valid),
    .s_retry_ready       (s_retry_ready),
    .s_retry_data        (s_retry_data),
    .s_inst_valid        (s_inst_valid),
    .s_inst_ready        (s_inst_ready),
    .s_inst_entry        (s_inst_entry),
    .s_inst_slot         (s_inst_slot),
    .s_inst_version      (s_inst_version),
    .s_inst_tile         (s_inst_tile),
    .s_inst_line         (s_inst_line),
    .s_inst_data         (s_inst_data),
    .m_inst_done_valid   (m_inst_done_valid),
    .m_miss_valid        (m_miss_valid),
    .fifo_count          (fifo_count),
    .in_flight           (in_flight),
    .r_ctx_reg           (r_ctx_reg),
    .d_valid_reg         (d_valid_reg),
    .d_install_reg       (d_install_reg),
    .d_sweep_reg         (d_sweep_reg),
    .d_way_reg           (d_way_reg),
    .d_set_reg           (d_set_reg),
    .d_addr_reg          (d_addr_reg),
    .d_slot_reg          (d_slot_reg),
    .d_version_reg       (d_version_reg),
    .d_hit               (d_hit),
    .d_hit_way           (d_hit_way),
    .d_victim            (d_victim),
    .tag_we              (tag_we),
    .tags_next           (tags_next),
    .state_we            (state_we),
    .state_next          (state_next),
    .init_busy           (init_busy),
    .init_addr           (init_addr),
    .r_valid_reg         (r_valid_reg),
    .r_set_reg           (r_set_reg),
    .r_tags              (r_tags),
    .r_state             (r_state),
    .c_valid_reg         (c_valid_reg),
    .c_set_reg           (c_set_reg),
    .c_tags              (c_tags),
    .c_state             (c_state),
    .d_tags              (d_tags),
    .d_state             (d_state),
    .d_exact             (d_exact),
    .d_sweep_slot        (d_sweep_slot),
    .d_sweep_line_version(d_sweep_line_version),
    .w1_valid_reg        (w1_valid_reg),
    .w1_set_reg          (w1_set_reg),
    .w1_tags_reg         (w1_tags_reg),
    .w1_state_reg        (w1_state_reg)
);

bind ctc_l2_tag ctc_l2_tag_fill_chk u_ctc_l2_tag_fill_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_fill_valid(m_fill_valid),
    .m_fill_ready(m_fill_ready),
    .m_fill_data (m_fill_data),
    .fifo_push   (fifo_push),
    .fifo_ready  (fifo_ready)
);
