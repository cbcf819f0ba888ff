`include "ctc_defs.vh"

module ctc_l2_tag_props (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    enable,
    input logic [            `CTC_PART_MODE_W-1:0] cfg_part_mode,
    input logic [                  `CTC_CTX_W-1:0] cfg_stereo_a,
    input logic [                  `CTC_CTX_W-1:0] cfg_stereo_b,
    input logic [`CTC_NUM_CTX*`CTC_WAY_MASK_W-1:0] cfg_way_mask,
    input logic                                    bcast_valid,
    input logic [                 `CTC_SLOT_W-1:0] bcast_slot,
    input logic [                 `CTC_DESC_W-1:0] bcast_desc,
    input logic                                    s_req_valid,
    input logic [                  `CTC_REQ_W-1:0] s_req_data,
    input logic                                    s_retry_valid,
    input logic [                  `CTC_REQ_W-1:0] s_retry_data,
    input logic                                    s_inst_valid,
    input logic [             `CTC_MSHR_IDX_W-1:0] s_inst_entry,
    input logic [                 `CTC_SLOT_W-1:0] s_inst_slot,
    input logic [                  `CTC_VER_W-1:0] s_inst_version,
    input logic [                  `CTC_CTX_W-1:0] s_inst_ctx,
    input logic [            `CTC_TILE_ADDR_W-1:0] s_inst_tile,
    input logic                                    s_inst_line,
    input logic [                 `CTC_LINE_W-1:0] s_inst_data,
    input logic                                    m_fill_ready,
    input logic                                    sweep_valid,
    input logic [          `CTC_SWEEP_INDEX_W-1:0] sweep_index
);

  localparam WAYS = 16;
  localparam TAG_W = 44;
  localparam STATE_W = 4;
  localparam ST_VALID = 3;
  localparam SET_W = 7;

  logic                       init_done;
  logic                       s_req_ready;
  logic                       s_retry_ready;
  logic                       s_inst_ready;
  logic                       m_inst_done_valid;
  logic [`CTC_MSHR_IDX_W-1:0] m_inst_done_entry;
  logic                       m_miss_valid;
  logic [     `CTC_REQ_W-1:0] m_miss_data;
  logic                       m_miss_outdated;
  logic                       m_fill_valid;
  logic [    `CTC_FILL_W-1:0] m_fill_data;
  logic                       stat_hit;
  logic                       stat_miss;
  logic [     `CTC_CTX_W-1:0] stat_ctx;
  logic                       sweep_ready;

  ctc_l2_tag u_tag (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .init_done        (init_done),
      .cfg_part_mode    (cfg_part_mode),
      .cfg_stereo_a     (cfg_stereo_a),
      .cfg_stereo_b     (cfg_stereo_b),
      .cfg_way_mask     (cfg_way_mask),
      .bcast_valid      (bcast_valid),
      .bcast_slot       (bcast_slot),
      .bcast_desc       (bcast_desc),
      .s_req_valid      (s_req_valid),
      .s_req_ready      (s_req_ready),
      .s_req_data       (s_req_data),
      .s_retry_valid    (s_retry_valid),
      .s_retry_ready    (s_retry_ready),
      .s_retry_data     (s_retry_data),
      .s_inst_valid     (s_inst_valid),
      .s_inst_ready     (s_inst_ready),
      .s_inst_entry     (s_inst_entry),
      .s_inst_slot      (s_inst_slot),
      .s_inst_version   (s_inst_version),
      .s_inst_ctx       (s_inst_ctx),
      .s_inst_tile      (s_inst_tile),
      .s_inst_line      (s_inst_line),
      .s_inst_data      (s_inst_data),
      .m_inst_done_valid(m_inst_done_valid),
      .m_inst_done_entry(m_inst_done_entry),
      .m_miss_valid     (m_miss_valid),
      .m_miss_data      (m_miss_data),
      .m_miss_outdated  (m_miss_outdated),
      .m_fill_valid     (m_fill_valid),
      .m_fill_ready     (m_fill_ready),
      .m_fill_data      (m_fill_data),
      .stat_hit         (stat_hit),
      .stat_miss        (stat_miss),
      .stat_ctx         (stat_ctx),
      .sweep_valid      (sweep_valid),
      .sweep_ready      (sweep_ready),
      .sweep_index      (sweep_index)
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

  // the arrays as they stand now, with every earlier write landed
  wire [WAYS*TAG_W-1:0] r_array_tags = u_tag.u_pipe.u_tags.g_flops.mem_reg[u_tag.u_pipe.r_set_reg];
  wire [WAYS*STATE_W-1:0] r_array_state = u_tag.u_pipe.u_state.g_flops.mem_reg[u_tag.u_pipe.r_set_reg];
  wire [WAYS*TAG_W-1:0] c_array_tags = u_tag.u_pipe.u_tags.g_flops.mem_reg[u_tag.u_pipe.c_set_reg];
  wire [WAYS*STATE_W-1:0] c_array_state = u_tag.u_pipe.u_state.g_flops.mem_reg[u_tag.u_pipe.c_set_reg];
  wire [WAYS*TAG_W-1:0] d_array_tags = u_tag.u_pipe.u_tags.g_flops.mem_reg[u_tag.u_pipe.d_set_reg];
  wire [WAYS*STATE_W-1:0] d_array_state = u_tag.u_pipe.u_state.g_flops.mem_reg[u_tag.u_pipe.d_set_reg];
  wire [WAYS*TAG_W-1:0] w1_array_tags = u_tag.u_pipe.u_tags.g_flops.mem_reg[u_tag.u_pipe.w1_set_reg];
  wire [WAYS*STATE_W-1:0] w1_array_state = u_tag.u_pipe.u_state.g_flops.mem_reg[u_tag.u_pipe.w1_set_reg];

  // the request's own line, slot and version against each way of its set
  wire [TAG_W-1:0] d_request_tag = {
    u_tag.u_pipe.d_addr_reg, u_tag.u_pipe.d_slot_reg, u_tag.u_pipe.d_version_reg
  };
  logic [WAYS-1:0] d_array_exact;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      d_array_exact[w] = d_array_tags[w*TAG_W+:TAG_W] == d_request_tag;
    end
  end

  wire [WAYS-1:0] d_exact_used = u_tag.u_pipe.d_exact;
  wire [TAG_W-1:0] hit_tag = d_array_tags[u_tag.u_pipe.d_hit_way*TAG_W+:TAG_W];
  wire hit_valid = d_array_state[u_tag.u_pipe.d_hit_way*STATE_W+ST_VALID];
  wire in_walk = u_tag.u_pipe.init_busy;
  wire [`CTC_SLOT_W+`CTC_VER_W-1:0] swept_key = d_array_tags[u_tag.u_pipe.d_way_reg*TAG_W+:`CTC_SLOT_W+`CTC_VER_W];

  always_comb begin
    if (reset_seen) begin
      // a hit reads a way that holds the request's line now
      if (u_tag.u_pipe.d_hit) begin
        hit_resident : assert (hit_valid && hit_tag == d_request_tag);
      end

      // every stage sees its set as the arrays hold it now, through the forwarding paths
      if (u_tag.u_pipe.r_valid_reg) begin
        read_stage_current :
        assert (u_tag.u_pipe.r_tags == r_array_tags && u_tag.u_pipe.r_state == r_array_state);
      end
      if (u_tag.u_pipe.c_valid_reg) begin
        compare_stage_current :
        assert (u_tag.u_pipe.c_tags == c_array_tags && u_tag.u_pipe.c_state == c_array_state);
      end
      if (u_tag.u_pipe.d_valid_reg) begin
        decide_stage_current :
        assert (u_tag.u_pipe.d_tags == d_array_tags && u_tag.u_pipe.d_state == d_array_state);
        decide_compare_current : assert (d_exact_used == d_array_exact);
      end
      // a sweep step judges the line the arrays hold now
      if (u_tag.u_pipe.d_valid_reg && u_tag.u_pipe.d_sweep_reg) begin
        sweep_line_current :
        assert ({u_tag.u_pipe.d_sweep_slot, u_tag.u_pipe.d_sweep_line_version} == swept_key);
      end
      if (u_tag.u_pipe.w1_valid_reg) begin
        last_write_current :
        assert (u_tag.u_pipe.w1_tags_reg == w1_array_tags && u_tag.u_pipe.w1_state_reg == w1_array_state);
      end

      // nothing is in flight during the init walk
      walk_idle :
      assert (!in_walk || !(u_tag.u_pipe.r_valid_reg || u_tag.u_pipe.c_valid_reg || u_tag.u_pipe.d_valid_reg ||
                            u_tag.u_pipe.w1_valid_reg || u_tag.u_pipe.init_done));
    end
  end

endmodule
