`include "ctc_defs.vh"

module ctc_mem_port_chk #(
    parameter NUM_CTX     = 8,
    parameter COST_W      = 4,
    parameter QUEUE_DEPTH = 8,
    parameter COUNT_W     = 4,
    parameter ENTRY_W     = 36
) (
    input                               clk,
    input                               rst_n,
    input                               enable,
    input [        `CTC_BEAT_CAP_W-1:0] cfg_beat_cap,
    input [   NUM_CTX*`CTC_QUOTA_W-1:0] cfg_floor,
    input                               s_rd_valid,
    input [                NUM_CTX-1:0] s_rd_ready,
    input [          `CTC_AXI_ID_W-1:0] s_rd_id,
    input [                       11:0] s_rd_page_addr,
    input [         `CTC_AXI_LEN_W-1:0] s_rd_len,
    input [             `CTC_CTX_W-1:0] s_rd_ctx,
    input                               m_beat_valid,
    input [          `CTC_AXI_ID_W-1:0] m_beat_id,
    input                               m_beat_error,
    input                               m_beat_last,
    input                               m_axi_arvalid,
    input                               m_axi_arready,
    input [          `CTC_AXI_ID_W-1:0] m_axi_arid,
    input [            `CTC_ADDR_W-1:0] m_axi_araddr,
    input [         `CTC_AXI_LEN_W-1:0] m_axi_arlen,
    input [                        2:0] m_axi_arsize,
    input [                        1:0] m_axi_arburst,
    input [                        3:0] m_axi_arcache,
    input [                        2:0] m_axi_arprot,
    input                               m_axi_rvalid,
    input                               m_axi_rready,
    input [          `CTC_AXI_ID_W-1:0] m_axi_rid,
    input [                        1:0] m_axi_rresp,
    input                               m_axi_rlast,
    input                               fill_stat_beat,
    input                               issue,
    input [        `CTC_BEAT_CAP_W-1:0] outstanding,
    input                               main_issue,
    input                               bypass_issue,
    input [                NUM_CTX-1:0] grant,
    input [                NUM_CTX-1:0] issue_grant,
    input [         NUM_CTX*COST_W-1:0] queue_cost,
    input [                NUM_CTX-1:0] floored,
    input                               reserve_on,
    input [        `CTC_BEAT_CAP_W-1:0] reserve,
    input [        `CTC_BEAT_CAP_W-1:0] part          [NUM_CTX],
    input                               walk_busy,
    input                               walk_due,
    input                               walk_start,
    input                               walk_commit,
    input [                ENTRY_W-1:0] rd_entry,
    input [                NUM_CTX-1:0] stage_take,
    input [                ENTRY_W-1:0] stage_entry,
    input [                NUM_CTX-1:0] queue_ready,
    input [                NUM_CTX-1:0] queue_pop,
    input [        NUM_CTX*COUNT_W-1:0] queue_count,
    input [                NUM_CTX-1:0] queue_push,
    input [                NUM_CTX-1:0] head_valid,
    input [                NUM_CTX-1:0] bucket_ok,
    input [ NUM_CTX*`CTC_TB_RATE_W-1:0] tb_rate,
    input [NUM_CTX*`CTC_TB_DEPTH_W-1:0] tb_depth,
    input [        NUM_CTX*ENTRY_W-1:0] head_entry,
    input [        NUM_CTX*COUNT_W-1:0] occupancy
);

  localparam int NUM_ID = 1 << `CTC_AXI_ID_W;
  localparam int TILE_BEATS = 8;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_error = (m_axi_rresp == `CTC_AXI_RESP_SLVERR) || (m_axi_rresp == `CTC_AXI_RESP_DECERR);
  wire [`CTC_AXI_ID_W+`CTC_ADDR_W+`CTC_AXI_LEN_W-1:0] ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen
  };

  logic [`CTC_NUM_CTX-1:0] ready_any;

  always_comb begin
    ready_any = '0;
    ready_any[NUM_CTX-1:0] = s_rd_ready;
  end

  // read requests from the mshr file
  s_rd_when_ready :
  assert property (s_rd_valid |-> (int'(s_rd_ctx) < NUM_CTX) && ready_any[s_rd_ctx]);
  s_rd_aligned :
  assert property (s_rd_valid |-> s_rd_page_addr[4:0] == '0);
  s_rd_length :
  assert property (s_rd_valid |-> int'(s_rd_len) < TILE_BEATS);
  s_rd_page :
  assert property (s_rd_valid |-> int'(s_rd_page_addr[11:5]) + int'(s_rd_len) < 128);

  // request stage, holding one read on its way into its context queue
  stage_single :
  assert property ($onehot0(stage_take));
  stage_from_request :
  assert property ($past(rst_n) |-> (stage_take != '0) == $past(s_rd_valid));
  stage_context :
  assert property (s_rd_valid |=> stage_take[$past(s_rd_ctx)]);
  stage_payload :
  assert property (s_rd_valid |=> stage_entry == $past(rd_entry));

  logic [NUM_CTX-1:0] queue_empty;
  logic [NUM_CTX-1:0] head_free;
  logic [NUM_CTX-1:0] stage_to_head;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      queue_empty[c] = queue_count[c*COUNT_W+:COUNT_W] == '0;
    end
    head_free = ~head_valid | queue_pop;
    stage_to_head = stage_take & ~queue_push;
  end

  // a stage that is not written into its queue goes into a free head, behind nothing
  stage_into_queue :
  assert property ((queue_push & ~queue_ready) == '0);
  stage_written :
  assert property ((queue_push & ~stage_take) == '0);
  stage_into_head :
  assert property ((stage_to_head & ~(head_free & queue_empty)) == '0);
  pop_from_head :
  assert property ((queue_pop & ~head_valid) == '0);
  queue_behind_head :
  assert property ((~queue_empty & ~head_valid) == '0);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_occupancy
    wire [COUNT_W-1:0] count = queue_count[c*COUNT_W+:COUNT_W];
    wire [COUNT_W-1:0] held = occupancy[c*COUNT_W+:COUNT_W];
    wire [ENTRY_W-1:0] head = head_entry[c*ENTRY_W+:ENTRY_W];

    occupancy_counts_stage :
    assert property (int'(held) == int'(count) + int'(stage_take[c]) + int'(head_valid[c]));
    occupancy_bound :
    assert property (int'(held) <= QUEUE_DEPTH);
    ready_from_occupancy :
    assert property ($past(rst_n) |-> s_rd_ready[c] == (int'(held) != QUEUE_DEPTH));
    logic [ENTRY_W-1:0] head_previous;
    logic [ENTRY_W-1:0] stage_previous;
    logic kept_previous;
    logic loaded_previous;

    always_ff @(posedge clk) begin
      head_previous   <= head;
      stage_previous  <= stage_entry;
      kept_previous   <= rst_n && head_valid[c] && !queue_pop[c];
      loaded_previous <= rst_n && stage_to_head[c];
    end

    head_from_stage :
    assert property (loaded_previous |-> head_valid[c] && (head == stage_previous));
    head_kept :
    assert property (kept_previous |-> head_valid[c] && (head == head_previous));
    head_cost :
    assert property (head_valid[c] |-> int'(queue_cost[c*COST_W+:COST_W]) == int'(head[2:0]) + 1);
    head_emptied :
    assert property (head_free[c] && queue_empty[c] && !stage_take[c] |=> !head_valid[c]);
  end

  // one read per clock is taken while the queue has room
  rd_back_to_back :
  assert property (s_rd_valid && (int'(occupancy[s_rd_ctx*COUNT_W+:COUNT_W]) < QUEUE_DEPTH - 1) |=>
                   s_rd_ready[$past(
      s_rd_ctx
  )]);

  // read address channel
  ar_held :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid);
  ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> $stable(ar_payload));
  ar_fixed :
  assert property (m_axi_arvalid |-> (m_axi_arsize == `CTC_AXI_SIZE_32B) && (m_axi_arburst == `CTC_AXI_BURST_INCR) &&
                   (m_axi_arcache == 4'b0011) && (m_axi_arprot == 3'b000));
  ar_aligned :
  assert property (m_axi_arvalid |-> m_axi_araddr[4:0] == '0);
  ar_length :
  assert property (m_axi_arvalid |-> int'(m_axi_arlen) < TILE_BEATS);
  ar_page :
  assert property (m_axi_arvalid |-> int'(m_axi_araddr[11:5]) + int'(m_axi_arlen) < 128);
  ar_idle_disabled :
  assert property ($rose(m_axi_arvalid) |-> $past(enable));

  // read data channel and beat output
  r_ready_enable :
  assert property (m_axi_rready == enable);
  beat_next_clock :
  assert property ($past(rst_n) |-> m_beat_valid == $past(r_fire));
  beat_id :
  assert property (m_beat_valid |-> m_beat_id == $past(m_axi_rid));
  beat_last :
  assert property (m_beat_valid |-> m_beat_last == $past(m_axi_rlast));
  beat_error :
  assert property (m_beat_valid |-> m_beat_error == $past(r_error));
  beat_statistics :
  assert property (fill_stat_beat == m_beat_valid);

  // outstanding-beat cap, counted at the grant and at the bus
  int bus_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_beats <= 0;
    end else begin
      bus_beats <= bus_beats + (ar_fire ? int'(m_axi_arlen) + 1 : 0) - (r_fire ? 1 : 0);
    end
  end

  issue_under_cap :
  assert property (issue |=> outstanding <= $past(cfg_beat_cap));
  bus_within_count :
  assert property (bus_beats <= int'(outstanding));
  beats_expected :
  assert property (r_fire |-> bus_beats > 0);

  // Reads per id in issue order. A read may follow others under its id only while every one
  // of them is a one-beat read, a metadata read or a walk read, whose beats come back first.
  localparam int ID_DEPTH = 4;
  int reads[NUM_ID];
  int lens[NUM_ID][ID_DEPTH];
  int first_len[NUM_ID];
  int beat_index[NUM_ID];
  logic only_single[NUM_ID];

  always_comb begin
    for (int i = 0; i < NUM_ID; i++) begin
      first_len[i]   = lens[i][0];
      only_single[i] = 1'b1;
      for (int k = 0; k < ID_DEPTH; k++) begin
        if (k < reads[i] && lens[i][k] != 0) only_single[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_ID; i++) begin
        reads[i] <= 0;
        beat_index[i] <= 0;
        for (int k = 0; k < ID_DEPTH; k++) lens[i][k] <= 0;
      end
    end else begin
      for (int i = 0; i < NUM_ID; i++) begin
        int count;
        int index;
        int queue [ID_DEPTH];
        count = reads[i];
        index = beat_index[i];
        for (int k = 0; k < ID_DEPTH; k++) queue[k] = lens[i][k];
        if (r_fire && (int'(m_axi_rid) == i) && (count > 0)) begin
          if (index == queue[0]) begin
            for (int k = 0; k < ID_DEPTH - 1; k++) queue[k] = queue[k+1];
            queue[ID_DEPTH-1] = 0;
            count = count - 1;
            index = 0;
          end else begin
            index = index + 1;
          end
        end
        if (ar_fire && (int'(m_axi_arid) == i) && (count < ID_DEPTH)) begin
          queue[count] = int'(m_axi_arlen);
          count = count + 1;
        end
        reads[i] <= count;
        beat_index[i] <= index;
        for (int k = 0; k < ID_DEPTH; k++) lens[i][k] <= queue[k];
      end
    end
  end

  // beats in flight per context, from the grant to the R handshake
  int id_ctx[NUM_ID];
  int ctx_beats[NUM_CTX];
  int issue_cost;
  int issue_beats;
  int issue_part;
  int held_beats;
  int part_sum;
  int parts_settled;
  logic parts_same;
  logic [`CTC_BEAT_CAP_W-1:0] part_previous[NUM_CTX];
  logic [`CTC_BEAT_CAP_W-1:0] cap_previous;

  always_comb begin
    issue_cost = 0;
    issue_beats = 0;
    issue_part = 0;
    held_beats = 0;
    part_sum = 0;
    parts_same = (cfg_beat_cap == cap_previous);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (part[c] != part_previous[c]) parts_same = 1'b0;
      if (issue_grant[c]) begin
        issue_cost  = int'(queue_cost[c*COST_W+:COST_W]);
        issue_beats = ctx_beats[c];
        issue_part  = int'(part[c]);
      end
      held_beats += (ctx_beats[c] > int'(part[c])) ? ctx_beats[c] : int'(part[c]);
      part_sum += int'(part[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) ctx_beats[c] <= 0;
      parts_settled <= 0;
    end else begin
      if (s_rd_valid) id_ctx[s_rd_id] <= int'(s_rd_ctx);
      cap_previous <= cfg_beat_cap;
      for (int c = 0; c < NUM_CTX; c++) begin
        part_previous[c] <= part[c];
        ctx_beats[c] <= ctx_beats[c] + ((issue && issue_grant[c]) ? int'(queue_cost[c*COST_W+:COST_W]) : 0) -
            ((r_fire && (id_ctx[m_axi_rid] == c)) ? 1 : 0);
      end
      parts_settled <= parts_same ? ((parts_settled < 4) ? parts_settled + 1 : 4) : 0;
    end
  end

  // token buckets, in 1/256 beats
  // the check that reaches the grant is formed a clock ahead, and it must equal the check of this
  // model's level against the head it meets
  int bucket_level[NUM_CTX];
  logic [NUM_CTX-1:0] bucket_primed;
  logic [NUM_CTX-1:0] bucket_transparent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) bucket_level[c] <= 0;
      bucket_primed <= '0;
      bucket_transparent <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        int full;
        int level;
        full  = int'(tb_depth[c*`CTC_TB_DEPTH_W+:`CTC_TB_DEPTH_W]) * 256;
        level = bucket_level[c] + int'(tb_rate[c*`CTC_TB_RATE_W+:`CTC_TB_RATE_W]);
        if (queue_pop[c]) level -= int'(queue_cost[c*COST_W+:COST_W]) * 256;
        if (!bucket_primed[c] || bucket_transparent[c] || (level > full)) level = full;
        bucket_level[c] <= level;
        bucket_transparent[c] <= int'(tb_rate[c*`CTC_TB_RATE_W+:`CTC_TB_RATE_W]) == 256;
      end
      bucket_primed <= '1;
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_bucket
    bucket_ahead :
    assert property (head_valid[c] |-> bucket_ok[c] == (bucket_transparent[c] ||
                     (bucket_level[c] >= int'(queue_cost[c*COST_W+:COST_W]) * 256)));
  end

  // one read per clock, and only a context with a floor passes a held grant
  issue_after_enable :
  assert property (issue |-> $past(enable));
  issue_single :
  assert property (issue |-> $onehot(issue_grant));
  issue_paths :
  assert property (issue == (main_issue || bypass_issue) && !(main_issue && bypass_issue));
  main_granted :
  assert property (main_issue |-> issue_grant == grant);
  bypass_floored :
  assert property (bypass_issue |-> (issue_grant & ~floored) == '0);

  // a reserve pick stays inside its own part, and a grant in the round never takes beats that a context's
  // unused part holds, checked once the parts and the cap have been settled for four clocks
  bypass_within_part :
  assert property (bypass_issue && parts_same && (parts_settled == 4) |-> issue_beats + issue_cost <= issue_part);
  round_outside_parts :
  assert property (main_issue && reserve_on && parts_same && (parts_settled == 4) |->
                   held_beats + issue_cost <= int'(cfg_beat_cap));
  parts_within_reserve :
  assert property (part_sum <= int'(reserve));

  // parts of the reserve after a FLOOR or BEAT_CAP change
  // the checker forms the parts by the formula of the interface specification, for floor sums up to 64 as
  // the register rules allow, and requires them once no walk runs or is due. Until then the parts of
  // earlier settings stay in force, and they change only together, in the clock after a walk ends.
  localparam int FLOOR_W = `CTC_QUOTA_W;
  localparam int WALK_CLOCKS = NUM_CTX + 2;
  localparam int WALK_BOUND = 2 * NUM_CTX + 3;

  wire parts_current = !walk_busy && !walk_due;
  int expected_reserve;
  int expected_part[NUM_CTX];
  logic floors_legal;
  logic [NUM_CTX-1:0] expected_floored;

  always_comb begin
    int floor_sum;
    int unit;
    int quarter;
    int spare;
    floor_sum = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      floor_sum += int'(cfg_floor[c*FLOOR_W+:FLOOR_W]);
      expected_floored[c] = cfg_floor[c*FLOOR_W+:FLOOR_W] != '0;
    end
    floors_legal = floor_sum <= 64;
    quarter = int'(cfg_beat_cap) / 4;
    spare = int'(cfg_beat_cap) - TILE_BEATS;
    if ((floor_sum == 0) || (spare < 0)) expected_reserve = 0;
    else expected_reserve = (quarter < spare) ? quarter : spare;
    unit = (floor_sum == 0) ? 0 : expected_reserve * (1024 / floor_sum);
    for (int c = 0; c < NUM_CTX; c++) begin
      expected_part[c] = unit * int'(cfg_floor[c*FLOOR_W+:FLOOR_W]) / 1024;
    end
  end

  logic [`CTC_BEAT_CAP_W-1:0] settings_cap_previous;
  logic [NUM_CTX*FLOOR_W-1:0] settings_floor_previous;
  logic [`CTC_BEAT_CAP_W-1:0] reserve_previous;
  logic [NUM_CTX-1:0] floored_previous;
  logic [`CTC_BEAT_CAP_W-1:0] part_held[NUM_CTX];
  logic commit_previous;
  int settings_clocks;

  wire settings_moved = (cfg_beat_cap != settings_cap_previous) || (cfg_floor != settings_floor_previous);
  wire [31:0] settings_age = settings_moved ? 0 : settings_clocks;
  logic parts_moved;

  always_comb begin
    parts_moved = (reserve != reserve_previous) || (floored != floored_previous);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (part[c] != part_held[c]) parts_moved = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    settings_cap_previous <= cfg_beat_cap;
    settings_floor_previous <= cfg_floor;
    reserve_previous <= reserve;
    floored_previous <= floored;
    for (int c = 0; c < NUM_CTX; c++) part_held[c] <= part[c];
    commit_previous <= walk_commit;
    if (!rst_n) settings_clocks <= 0;
    else settings_clocks <= (settings_age < WALK_BOUND) ? int'(settings_age) + 1 : WALK_BOUND;
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_parts
    part_exact :
    assert property (parts_current && floors_legal |-> int'(part[c]) == expected_part[c]);
  end

  reserve_holds_burst :
  assert property (reserve_on && parts_current |-> int'(reserve) + TILE_BEATS <= int'(cfg_beat_cap));
  reserve_exact :
  assert property (parts_current |-> (int'(reserve) == expected_reserve) && (floored == expected_floored));
  parts_move_together :
  assert property ($past(rst_n) && parts_moved |-> commit_previous);
  walk_length :
  assert property (walk_start |-> ##(WALK_CLOCKS-1) walk_commit);
  walk_within_bound :
  assert property (int'(settings_age) >= WALK_BOUND |-> parts_current);

  setting_during_walk :
  cover property (walk_busy && settings_moved);
  pick_during_walk :
  cover property (walk_busy && bypass_issue);

  context_count_positive :
  assert property (r_fire |-> ctx_beats[id_ctx[m_axi_rid]] > 0);

  id_reuse :
  assert property (ar_fire |-> (reads[m_axi_arid] == 0) ||
                   ((reads[m_axi_arid] < ID_DEPTH) && only_single[m_axi_arid]));
  r_id_outstanding :
  assert property (r_fire |-> reads[m_axi_rid] > 0);
  r_last_position :
  assert property (r_fire && (reads[m_axi_rid] > 0) |-> m_axi_rlast == (beat_index[m_axi_rid] == first_len[m_axi_rid]));

endmodule

bind ctc_mem_port ctc_mem_port_chk #(
    .NUM_CTX    (NUM_CTX),
    .COST_W     (COST_W),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .COUNT_W    (COUNT_W),
    .ENTRY_W    (ENTRY_W)
) u_ctc_mem_port_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .cfg_beat_cap  (cfg_beat_cap),
    .cfg_floor     (cfg_floor),
    .s_rd_valid    (s_rd_valid),
    .s_rd_ready    (s_rd_ready),
    .s_rd_id       (s_rd_id),
    .s_rd_page_addr(s_rd_addr[11:0]),
    .s_rd_len      (s_rd_len),
    .s_rd_ctx      (s_rd_ctx),
    .m_beat_valid  (m_beat_valid),
    .m_beat_id     (m_beat_id),
    .m_beat_error  (m_beat_error),
    .m_beat_last   (m_beat_last),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arcache (m_axi_arcache),
    .m_axi_arprot  (m_axi_arprot),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .fill_stat_beat(fill_stat_beat),
    .issue         (issue),
    .outstanding   (outstanding_reg),
    .main_issue    (main_issue),
    .bypass_issue  (bypass_issue),
    .grant         (grant),
    .issue_grant   (issue_grant),
    .queue_cost    (queue_cost),
    .floored       (floored_reg),
    .reserve_on    (reserve_reg != '0),
    .reserve       (reserve_reg),
    .part          (part_reg),
    .walk_busy     (walk_state_reg != WALK_IDLE),
    .walk_due      (settings_changed),
    .walk_start    (walk_start),
    .walk_commit   (walk_last),
    .rd_entry      ({s_rd_id, rd_beat_addr, rd_burst}),
    .stage_take    (stage_take_reg),
    .stage_entry   (stage_entry_reg),
    .queue_ready   (queue_ready),
    .queue_pop     (queue_pop),
    .queue_count   (queue_count),
    .queue_push    (queue_push),
    .head_valid    (queue_valid),
    .bucket_ok     (bucket_ok),
    .tb_rate       (cfg_tb_rate),
    .tb_depth      (cfg_tb_depth),
    .head_entry    (queue_data),
    .occupancy     (occupancy)
);
