`include "ctc_defs.vh"

module ctc_l1_tag_commit #(
    parameter SET_W = 4,
    parameter WAY_W = 2,
    parameter REF_W = 9
) (
    input clk,
    input rst_n,
    input [`CTC_L1_ID_W-1:0] l1_id,

    // pass from the split stage
    input                                       p_valid,
    output                                      p_ready,
    input                                       p_last,
    input                                       p_outdated,
    input  [                    `CTC_LANES-1:0] p_pass_lanes,
    input  [                 `CTC_L1_BANKS-1:0] p_look_valid,
    input  [           `CTC_L1_BANKS*SET_W-1:0] p_look_set,
    input  [               `CTC_L1_BANKS*2-1:0] p_look_need_half,
    input  [      `CTC_L1_BANKS*`CTC_LANES-1:0] p_look_lanes,
    input  [`CTC_L1_BANKS*`CTC_TILE_ADDR_W-1:0] p_look_tile,
    input  [                 `CTC_L1_BANKS-1:0] p_look_line,
    input  [     `CTC_L1_BANKS*`CTC_ADDR_W-1:0] p_look_meta_addr,
    input  [                 `CTC_L1_BANKS-1:0] p_look_meta_nibble,
    input  [                   `CTC_SLOT_W-1:0] p_slot,
    input  [                    `CTC_VER_W-1:0] p_version,
    input  [                    `CTC_CTX_W-1:0] p_ctx,
    input                                       p_comp,
    input  [                  `CTC_TEXEL_W-1:0] p_clear,
    input  [                    `CTC_LANES-1:0] p_lane_valid,
    input  [                    `CTC_LANES-1:0] p_lane_error,
    input  [                  `CTC_LANES*2-1:0] p_lane_bank,
    input  [              `CTC_LANES*SET_W-1:0] p_lane_set,
    input  [                    `CTC_LANES-1:0] p_lane_half,
    input                                       p_err_disabled,
    input                                       p_err_format,

    // commit applied this clock
    input                   update_valid,
    input [`CTC_SLOT_W-1:0] update_slot,

    // fills and retires, registered by the top
    input                                     fill_valid,
    input [               `CTC_MISS_ID_W-1:0] fill_id,
    input [           `CTC_L1_LINE_IDX_W-1:0] fill_line,
    input                                     fill_half,
    input                                     fill_error,
    input                                     retire_valid,
    input [                   `CTC_LANES-1:0] retire_lane_valid,
    input [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] retire_lane_line,

    input        epoch,
    output [1:0] epoch_pending,

    // scrubber, the invalidate registered by the top
    input  [`CTC_L1_LINE_IDX_W-1:0] sweep_line,
    output                          sweep_tag_valid,
    output [       `CTC_SLOT_W-1:0] sweep_slot,
    output [        `CTC_VER_W-1:0] sweep_version,
    input                           inv_valid,
    input  [`CTC_L1_LINE_IDX_W-1:0] inv_line,
    input  [       `CTC_SLOT_W-1:0] inv_slot,
    input  [        `CTC_VER_W-1:0] inv_version,

    // data unit
    output                                     rob_push_valid,
    input                                      rob_push_ready,
    output [                   `CTC_LANES-1:0] rob_push_lane_valid,
    output [                   `CTC_LANES-1:0] rob_push_lane_error,
    output [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] rob_push_lane_line,
    output [                   `CTC_LANES-1:0] rob_push_lane_half,
    output                                     line_alloc_valid,
    output [           `CTC_L1_LINE_IDX_W-1:0] line_alloc_line,
    output                                     miss_alloc_valid,
    output [               `CTC_MISS_ID_W-1:0] miss_alloc_id,
    output [           `CTC_L1_LINE_IDX_W-1:0] miss_alloc_line,
    output                                     miss_alloc_half,

    // miss requests
    output                  m_req_valid,
    input                   m_req_ready,
    output [`CTC_REQ_W-1:0] m_req_data,

    // statistics and errors
    output                  stat_valid,
    output [`CTC_CTX_W-1:0] stat_ctx,
    output [           2:0] stat_hits,
    output [           2:0] stat_misses,
    output                  err_slot_disabled,
    output                  err_bad_format
);

  localparam LANES = `CTC_LANES;
  localparam BANKS = `CTC_L1_BANKS;
  localparam WAYS = `CTC_L1_WAYS;
  localparam SLOT_W = `CTC_SLOT_W;
  localparam VER_W = `CTC_VER_W;
  localparam CTX_W = `CTC_CTX_W;
  localparam TEXEL_W = `CTC_TEXEL_W;
  localparam TILE_W = `CTC_TILE_ADDR_W;
  localparam ADDR_W = `CTC_ADDR_W;
  localparam ID_W = `CTC_MISS_ID_W;
  localparam LINE_W = `CTC_L1_LINE_IDX_W;
  localparam REQ_W = `CTC_REQ_W;
  localparam TAG_ADDR_W = TILE_W - 5;
  localparam TAG_W = TAG_ADDR_W + SLOT_W + VER_W;
  localparam INDEX_W = SET_W + WAY_W;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = 3;
  localparam PUSH_W = LANES * (LINE_W + 3);
  localparam QUAD_W = SLOT_W + VER_W + CTX_W + 1 + TEXEL_W + LANES * (3 + SET_W + 2) + 2;
  localparam LOOK_W = 1 + SET_W + 2 + LANES + TILE_W + 1 + ADDR_W + 1;
  localparam PASS_W = 1 + LANES + BANKS * LOOK_W + QUAD_W;

  // spare entry in front of the compare stage
  reg spare_valid_reg;
  reg spare_outdated_reg;
  reg [PASS_W-1:0] spare_pass_reg;

  // compare stage
  reg c_valid_reg;
  reg c_outdated_reg;
  reg c_last_reg;
  reg [LANES-1:0] c_pass_lanes_reg;
  reg [BANKS-1:0] c_look_valid_reg;
  reg [BANKS*SET_W-1:0] c_look_set_reg;
  reg [BANKS*2-1:0] c_look_need_half_reg;
  reg [BANKS*LANES-1:0] c_look_lanes_reg;
  reg [BANKS*TILE_W-1:0] c_look_tile_reg;
  reg [BANKS-1:0] c_look_line_reg;
  reg [BANKS*ADDR_W-1:0] c_look_meta_addr_reg;
  reg [BANKS-1:0] c_look_meta_nibble_reg;
  reg [QUAD_W-1:0] c_quad_reg;

  // commit stage
  reg m_valid_reg;
  reg m_outdated_reg;
  reg m_last_reg;
  reg [LANES-1:0] m_pass_lanes_reg;
  reg [BANKS-1:0] m_look_valid_reg;
  reg [BANKS*SET_W-1:0] m_look_set_reg;
  reg [BANKS*2-1:0] m_look_need_half_reg;
  reg [BANKS*LANES-1:0] m_look_lanes_reg;
  reg [BANKS*TILE_W-1:0] m_look_tile_reg;
  reg [BANKS-1:0] m_look_line_reg;
  reg [BANKS*ADDR_W-1:0] m_look_meta_addr_reg;
  reg [BANKS-1:0] m_look_meta_nibble_reg;
  reg [QUAD_W-1:0] m_quad_reg;
  reg [BANKS*WAYS-1:0] m_tag_equal_reg;
  reg [BANKS-1:0] m_bound_reg;
  reg [BANKS*WAY_W-1:0] m_bound_way_reg;
  reg [BANKS*2-1:0] m_missed_reg;

  wire [QUAD_W-1:0] p_quad = {
    p_err_format,
    p_err_disabled,
    p_lane_half,
    p_lane_set,
    p_lane_bank,
    p_lane_error,
    p_lane_valid,
    p_clear,
    p_comp,
    p_ctx,
    p_version,
    p_slot
  };

  wire [PASS_W-1:0] p_pass = {
    p_last,
    p_pass_lanes,
    p_look_valid,
    p_look_set,
    p_look_need_half,
    p_look_lanes,
    p_look_tile,
    p_look_line,
    p_look_meta_addr,
    p_look_meta_nibble,
    p_quad
  };

  wire [SLOT_W-1:0] c_slot = c_quad_reg[0+:SLOT_W];
  wire [VER_W-1:0] c_version = c_quad_reg[SLOT_W+:VER_W];

  wire m_err_format;
  wire m_err_disabled;
  wire [LANES-1:0] m_lane_half;
  wire [LANES*SET_W-1:0] m_lane_set;
  wire [LANES*2-1:0] m_lane_bank;
  wire [LANES-1:0] m_lane_error;
  wire [LANES-1:0] m_lane_valid;
  wire [TEXEL_W-1:0] m_clear;
  wire m_comp;
  wire [CTX_W-1:0] m_ctx;
  wire [VER_W-1:0] m_version;
  wire [SLOT_W-1:0] m_slot;

  assign {
    m_err_format,
    m_err_disabled,
    m_lane_half,
    m_lane_set,
    m_lane_bank,
    m_lane_error,
    m_lane_valid,
    m_clear,
    m_comp,
    m_ctx,
    m_version,
    m_slot
  } = m_quad_reg;

  // tags of both stages
  reg [BANKS*TAG_W-1:0] c_tag;
  reg [BANKS*TAG_W-1:0] m_tag;
  reg [BANKS*3-1:0] lane_count;
  integer bank;
  integer lane;
  integer half;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      c_tag[bank*TAG_W+:TAG_W] = {c_look_tile_reg[bank*TILE_W+5+:TAG_ADDR_W], c_slot, c_version};
      m_tag[bank*TAG_W+:TAG_W] = {m_look_tile_reg[bank*TILE_W+5+:TAG_ADDR_W], m_slot, m_version};
      lane_count[bank*3+:3] = 3'd0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_count[bank*3+:3] = lane_count[bank*3+:3] + {2'b00, m_look_lanes_reg[bank*LANES+lane]};
      end
    end
  end

  // fills and retires by bank
  reg [  BANKS*LANES-1:0] retire_bank_valid;
  reg [LANES*INDEX_W-1:0] retire_index;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      retire_index[lane*INDEX_W+:INDEX_W] = retire_lane_line[lane*LINE_W+:INDEX_W];
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        retire_bank_valid[bank*LANES+lane] = retire_valid && retire_lane_valid[lane] &&
            (retire_lane_line[lane*LINE_W+INDEX_W+:2] == bank[1:0]);
      end
    end
  end

  // tag banks
  wire [BANKS*WAYS-1:0] c_tag_equal;
  wire [BANKS*WAY_W-1:0] bank_way;
  wire [BANKS-1:0] bank_alloc;
  wire [BANKS-1:0] bank_blocked;
  wire [BANKS*2-1:0] bank_miss_half;
  wire [BANKS-1:0] bank_sweep_tag_valid;
  wire [BANKS*SLOT_W-1:0] bank_sweep_slot;
  wire [BANKS*VER_W-1:0] bank_sweep_version;
  wire miss_issue;
  wire complete;
  reg [1:0] select_bank;
  reg select_half;

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      ctc_l1_tag_bank #(
          .SET_W(SET_W),
          .WAY_W(WAY_W),
          .TAG_W(TAG_W),
          .REF_W(REF_W)
      ) u_bank (
          .clk            (clk),
          .rst_n          (rst_n),
          .c_set          (c_look_set_reg[bank_index*SET_W+:SET_W]),
          .c_tag          (c_tag[bank_index*TAG_W+:TAG_W]),
          .c_tag_equal    (c_tag_equal[bank_index*WAYS+:WAYS]),
          .m_valid        (m_valid_reg && m_look_valid_reg[bank_index]),
          .m_set          (m_look_set_reg[bank_index*SET_W+:SET_W]),
          .m_tag          (m_tag[bank_index*TAG_W+:TAG_W]),
          .m_tag_equal    (m_tag_equal_reg[bank_index*WAYS+:WAYS]),
          .m_need_half    (m_look_need_half_reg[bank_index*2+:2]),
          .m_outdated     (m_outdated_reg),
          .m_bound        (m_bound_reg[bank_index]),
          .m_sent_half    (m_missed_reg[bank_index*2+:2]),
          .m_bound_way    (m_bound_way_reg[bank_index*WAY_W+:WAY_W]),
          .m_way          (bank_way[bank_index*WAY_W+:WAY_W]),
          .m_alloc        (bank_alloc[bank_index]),
          .m_blocked      (bank_blocked[bank_index]),
          .m_miss_half    (bank_miss_half[bank_index*2+:2]),
          .miss_issue     (miss_issue && (select_bank == bank_index)),
          .miss_half      (select_half),
          .complete       (complete && m_look_valid_reg[bank_index]),
          .complete_count (lane_count[bank_index*3+:3]),
          .fill_valid     (fill_valid && (fill_line[LINE_W-1-:2] == bank_index)),
          .fill_index     (fill_line[INDEX_W-1:0]),
          .fill_half      (fill_half),
          .fill_error     (fill_error),
          .retire_valid   (retire_bank_valid[bank_index*LANES+:LANES]),
          .retire_index   (retire_index),
          .sweep_index    (sweep_line[INDEX_W-1:0]),
          .sweep_tag_valid(bank_sweep_tag_valid[bank_index]),
          .sweep_slot     (bank_sweep_slot[bank_index*SLOT_W+:SLOT_W]),
          .sweep_version  (bank_sweep_version[bank_index*VER_W+:VER_W]),
          .inv_valid      (inv_valid && (inv_line[LINE_W-1-:2] == bank_index)),
          .inv_index      (inv_line[INDEX_W-1:0]),
          .inv_slot       (inv_slot),
          .inv_version    (inv_version)
      );
    end
  endgenerate

  wire [1:0] sweep_bank = sweep_line[LINE_W-1-:2];

  assign sweep_tag_valid = bank_sweep_tag_valid[sweep_bank];
  assign sweep_slot = bank_sweep_slot[sweep_bank*SLOT_W+:SLOT_W];
  assign sweep_version = bank_sweep_version[sweep_bank*VER_W+:VER_W];

  // miss choice, one miss per clock
  reg select_found;
  reg any_blocked;
  reg any_missing;
  reg several_missing;

  always @(*) begin
    select_found    = 1'b0;
    select_bank     = 2'd0;
    select_half     = 1'b0;
    any_blocked     = 1'b0;
    any_missing     = 1'b0;
    several_missing = 1'b0;
    for (half = 0; half < BANKS * 2; half = half + 1) begin
      several_missing = several_missing || (any_missing && bank_miss_half[half]);
      any_missing = any_missing || bank_miss_half[half];
    end
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      any_blocked = any_blocked || bank_blocked[bank];
      if (!select_found && !bank_blocked[bank] && (|bank_miss_half[bank*2+:2])) begin
        select_found = 1'b1;
        select_bank  = bank[1:0];
        select_half  = !bank_miss_half[bank*2];
      end
    end
  end

  wire miss_free_valid;
  wire [ID_W-1:0] miss_free_id;
  reg miss_pipe_valid_reg;
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire queue_room = ({1'b0, queue_count} + {3'b000, miss_pipe_valid_reg}) < QUEUE_DEPTH;
  wire rob_room;

  assign miss_issue = m_valid_reg && select_found && miss_free_valid && queue_room;

  // The pass completes once every bank has its line and at most the miss sent this clock was
  // missing. With no bank blocked a single missing half is always the one selected, so the
  // miss choice is left out of this term to keep it off the stall path.
  assign complete = m_valid_reg && !any_blocked && !several_missing &&
      (!any_missing || (miss_free_valid && queue_room)) && (!m_last_reg || rob_room);

  wire m_free = !m_valid_reg || complete;
  wire m_load = c_valid_reg && m_free;
  wire c_free = !c_valid_reg || m_free;
  wire p_take = p_valid && p_ready;
  wire c_load = c_free && (spare_valid_reg || p_take);
  wire [SLOT_W-1:0] spare_slot = spare_pass_reg[0+:SLOT_W];
  wire spare_update_hit = update_valid && (spare_slot == update_slot);
  wire c_update_hit = update_valid && (c_slot == update_slot);
  wire m_update_hit = update_valid && (m_slot == update_slot);
  wire [PASS_W-1:0] c_pass = spare_valid_reg ? spare_pass_reg : p_pass;

  // The split stage sees a registered ready. A pass it hands over while the compare stage is
  // held waits in the spare entry, so the split never waits on the tag compare of this clock.
  assign p_ready = !spare_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      spare_valid_reg    <= 1'b0;
      spare_outdated_reg <= 1'b0;
    end else if (c_free) begin
      spare_valid_reg    <= 1'b0;
      spare_outdated_reg <= 1'b0;
    end else if (p_take) begin
      spare_valid_reg    <= 1'b1;
      spare_outdated_reg <= p_outdated;
    end else begin
      spare_outdated_reg <= spare_outdated_reg || spare_update_hit;
    end
  end

  // the spare copies every pass taken, so its data enable stays off the completion path
  always @(posedge clk) begin
    if (p_take) begin
      spare_pass_reg <= p_pass;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg    <= 1'b0;
      c_outdated_reg <= 1'b0;
    end else if (c_free) begin
      c_valid_reg    <= spare_valid_reg || p_take;
      c_outdated_reg <= spare_valid_reg ? (spare_outdated_reg || spare_update_hit) : p_outdated;
    end else begin
      c_outdated_reg <= c_outdated_reg || c_update_hit;
    end
  end

  always @(posedge clk) begin
    if (c_load) begin
      {
        c_last_reg,
        c_pass_lanes_reg,
        c_look_valid_reg,
        c_look_set_reg,
        c_look_need_half_reg,
        c_look_lanes_reg,
        c_look_tile_reg,
        c_look_line_reg,
        c_look_meta_addr_reg,
        c_look_meta_nibble_reg,
        c_quad_reg
      } <= c_pass;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg     <= 1'b0;
      m_outdated_reg  <= 1'b0;
      m_bound_reg     <= {BANKS{1'b0}};
      m_bound_way_reg <= {BANKS * WAY_W{1'b0}};
      m_missed_reg    <= {BANKS * 2{1'b0}};
    end else if (m_free) begin
      m_valid_reg    <= c_valid_reg;
      m_outdated_reg <= c_outdated_reg || c_update_hit;
      m_bound_reg    <= {BANKS{1'b0}};
      m_missed_reg   <= {BANKS * 2{1'b0}};
    end else begin
      m_outdated_reg <= m_outdated_reg || m_update_hit;
      if (miss_issue) begin
        // The bank keeps the line it sent a miss for, so its lanes wait on that fill even if
        // the fill fails and the tag is invalidated meanwhile.
        m_bound_reg[select_bank] <= 1'b1;
        m_bound_way_reg[select_bank*WAY_W+:WAY_W] <= bank_way[select_bank*WAY_W+:WAY_W];
        m_missed_reg[{select_bank, select_half}] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (m_load) begin
      m_last_reg             <= c_last_reg;
      m_pass_lanes_reg       <= c_pass_lanes_reg;
      m_look_valid_reg       <= c_look_valid_reg;
      m_look_set_reg         <= c_look_set_reg;
      m_look_need_half_reg   <= c_look_need_half_reg;
      m_look_lanes_reg       <= c_look_lanes_reg;
      m_look_tile_reg        <= c_look_tile_reg;
      m_look_line_reg        <= c_look_line_reg;
      m_look_meta_addr_reg   <= c_look_meta_addr_reg;
      m_look_meta_nibble_reg <= c_look_meta_nibble_reg;
      m_quad_reg             <= c_quad_reg;
      m_tag_equal_reg        <= c_tag_equal;
    end
  end

  // sectors of this pass for the statistics
  reg [BANKS*2-1:0] missed_final;
  reg [2:0] pass_hits;
  reg [2:0] pass_misses;

  always @(*) begin
    missed_final = m_missed_reg;
    if (miss_issue) begin
      missed_final[{select_bank, select_half}] = 1'b1;
    end
    pass_hits   = 3'd0;
    pass_misses = 3'd0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (half = 0; half < 2; half = half + 1) begin
        if (m_look_valid_reg[bank] && !m_outdated_reg) begin
          pass_misses = pass_misses + {2'b00, missed_final[bank*2+half]};
          pass_hits = pass_hits +
              {2'b00, m_look_need_half_reg[bank*2+half] && !missed_final[bank*2+half]};
        end
      end
    end
  end

  // ways of the quad, collected over its passes
  reg [LANES*WAY_W-1:0] acc_way_reg;
  reg [2:0] acc_hits_reg;
  reg [2:0] acc_misses_reg;
  reg [LANES*WAY_W-1:0] way_final;
  reg [LANES*LINE_W-1:0] push_line;
  reg [1:0] lane_bank;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_bank = m_lane_bank[lane*2+:2];
      way_final[lane*WAY_W+:WAY_W] = m_pass_lanes_reg[lane] ? bank_way[lane_bank*WAY_W+:WAY_W] :
          acc_way_reg[lane*WAY_W+:WAY_W];
      if (m_lane_valid[lane] && !m_lane_error[lane]) begin
        push_line[lane*LINE_W+:LINE_W] = {
          lane_bank, m_lane_set[lane*SET_W+:SET_W], way_final[lane*WAY_W+:WAY_W]
        };
      end else begin
        push_line[lane*LINE_W+:LINE_W] = {LINE_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_way_reg    <= {LANES * WAY_W{1'b0}};
      acc_hits_reg   <= 3'd0;
      acc_misses_reg <= 3'd0;
    end else if (complete) begin
      acc_way_reg <= way_final;
      if (m_last_reg) begin
        acc_hits_reg   <= 3'd0;
        acc_misses_reg <= 3'd0;
      end else begin
        acc_hits_reg   <= acc_hits_reg + pass_hits;
        acc_misses_reg <= acc_misses_reg + pass_misses;
      end
    end
  end

  // reorder queue push
  wire push_valid = complete && m_last_reg;
  wire [PUSH_W-1:0] push_data = {m_lane_half, push_line, m_lane_error, m_lane_valid};
  wire [PUSH_W-1:0] rob_push_data;

  ctc_skid #(
      .WIDTH(PUSH_W)
  ) u_push_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_valid),
      .s_ready(rob_room),
      .s_data (push_data),
      .m_valid(rob_push_valid),
      .m_ready(rob_push_ready),
      .m_data (rob_push_data)
  );

  assign {rob_push_lane_half, rob_push_lane_line, rob_push_lane_error, rob_push_lane_valid} =
      rob_push_data;

  // miss request
  reg [REQ_W-1:0] request;

  always @(*) begin
    request = {REQ_W{1'b0}};
    request[`CTC_REQ_L1] = l1_id;
    request[`CTC_REQ_MISS_ID] = miss_free_id;
    request[`CTC_REQ_SLOT] = m_slot;
    request[`CTC_REQ_VERSION] = m_version;
    request[`CTC_REQ_CTX] = m_ctx;
    request[`CTC_REQ_COMP] = m_comp;
    request[`CTC_REQ_CLEAR] = m_clear;
    request[`CTC_REQ_TILE] = m_look_tile_reg[select_bank*TILE_W+:TILE_W];
    request[`CTC_REQ_LINE] = m_look_line_reg[select_bank];
    request[`CTC_REQ_SECTOR] = select_half;
    request[`CTC_REQ_META_ADDR] = m_look_meta_addr_reg[select_bank*ADDR_W+:ADDR_W];
    request[`CTC_REQ_META_NIBBLE] = m_look_meta_nibble_reg[select_bank];
    request[`CTC_REQ_OUTDATED] = m_outdated_reg;
  end

  wire [LINE_W-1:0] select_line = {
    select_bank, m_look_set_reg[select_bank*SET_W+:SET_W], bank_way[select_bank*WAY_W+:WAY_W]
  };

  ctc_l1_miss_table u_miss_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (miss_issue),
      .free_valid   (miss_free_valid),
      .free_id      (miss_free_id),
      .epoch        (epoch),
      .release_valid(fill_valid),
      .release_id   (fill_id),
      .epoch_pending(epoch_pending)
  );

  // The miss reaches the data unit one clock after its line_alloc, and leaves for the crossbar
  // no earlier than its miss_alloc.
  reg [ID_W-1:0] miss_pipe_id_reg;
  reg [LINE_W-1:0] miss_pipe_line_reg;
  reg miss_pipe_half_reg;
  reg [REQ_W-1:0] miss_pipe_request_reg;
  reg line_alloc_valid_reg;
  reg [LINE_W-1:0] line_alloc_line_reg;
  reg miss_alloc_valid_reg;
  reg [ID_W-1:0] miss_alloc_id_reg;
  reg [LINE_W-1:0] miss_alloc_line_reg;
  reg miss_alloc_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      miss_pipe_valid_reg  <= 1'b0;
      line_alloc_valid_reg <= 1'b0;
      miss_alloc_valid_reg <= 1'b0;
    end else begin
      miss_pipe_valid_reg  <= miss_issue;
      line_alloc_valid_reg <= miss_issue && bank_alloc[select_bank];
      miss_alloc_valid_reg <= miss_pipe_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (miss_issue) begin
      miss_pipe_id_reg      <= miss_free_id;
      miss_pipe_line_reg    <= select_line;
      miss_pipe_half_reg    <= select_half;
      miss_pipe_request_reg <= request;
      line_alloc_line_reg   <= select_line;
    end
    if (miss_pipe_valid_reg) begin
      miss_alloc_id_reg   <= miss_pipe_id_reg;
      miss_alloc_line_reg <= miss_pipe_line_reg;
      miss_alloc_half_reg <= miss_pipe_half_reg;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // room is counted from the occupancy, so the queue ready is not used
  ctc_fifo #(
      .WIDTH  (REQ_W),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_request_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(miss_pipe_valid_reg),
      .s_ready(),
      .s_data (miss_pipe_request_reg),
      .m_valid(m_req_valid),
      .m_ready(m_req_ready),
      .m_data (m_req_data),
      .count  (queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign line_alloc_valid = line_alloc_valid_reg;
  assign line_alloc_line  = line_alloc_line_reg;
  assign miss_alloc_valid = miss_alloc_valid_reg;
  assign miss_alloc_id    = miss_alloc_id_reg;
  assign miss_alloc_line  = miss_alloc_line_reg;
  assign miss_alloc_half  = miss_alloc_half_reg;

  // statistics, one report per quad
  reg stat_valid_reg;
  reg [CTX_W-1:0] stat_ctx_reg;
  reg [2:0] stat_hits_reg;
  reg [2:0] stat_misses_reg;
  reg err_slot_disabled_reg;
  reg err_bad_format_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_valid_reg        <= 1'b0;
      stat_ctx_reg          <= {CTX_W{1'b0}};
      stat_hits_reg         <= 3'd0;
      stat_misses_reg       <= 3'd0;
      err_slot_disabled_reg <= 1'b0;
      err_bad_format_reg    <= 1'b0;
    end else begin
      stat_valid_reg        <= push_valid;
      err_slot_disabled_reg <= push_valid && m_err_disabled && (|m_lane_valid);
      err_bad_format_reg    <= push_valid && m_err_format && (|m_lane_valid);
      if (push_valid) begin
        stat_ctx_reg    <= m_ctx;
        stat_hits_reg   <= acc_hits_reg + pass_hits;
        stat_misses_reg <= acc_misses_reg + pass_misses;
      end
    end
  end

  assign stat_valid = stat_valid_reg;
  assign stat_ctx = stat_ctx_reg;
  assign stat_hits = stat_hits_reg;
  assign stat_misses = stat_misses_reg;
  assign err_slot_disabled = err_slot_disabled_reg;
  assign err_bad_format = err_bad_format_reg;

endmodule
