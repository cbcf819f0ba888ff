`include "ctc_defs.vh"

module ctc_l1_tag (
    input                     clk,
    input                     rst_n,
    input  [`CTC_L1_ID_W-1:0] l1_id,
    input                     enable,
    output                    init_done,

    // texture requests
    input                                s_tex_req_valid,
    output                               s_tex_req_ready,
    input  [            `CTC_SLOT_W-1:0] s_tex_req_slot,
    input  [             `CTC_LANES-1:0] s_tex_req_lane_valid,
    input  [`CTC_LANES*`CTC_COORD_W-1:0] s_tex_req_x,
    input  [`CTC_LANES*`CTC_COORD_W-1:0] s_tex_req_y,

    // descriptors
    input                    bcast_valid,
    input  [`CTC_SLOT_W-1:0] bcast_slot,
    input  [`CTC_DESC_W-1:0] bcast_desc,
    input  [`CTC_DESC_W-1:0] bcast_old_desc,
    output                   m_refill_valid,
    input                    m_refill_ready,
    output [`CTC_SLOT_W-1:0] m_refill_slot,
    input                    s_refill_rsp_valid,
    input  [`CTC_SLOT_W-1:0] s_refill_rsp_slot,
    input  [`CTC_DESC_W-1:0] s_refill_rsp_desc,

    // miss requests
    output                  m_req_valid,
    input                   m_req_ready,
    output [`CTC_REQ_W-1:0] m_req_data,

    input        epoch,
    output [1:0] epoch_pending,

    // scrubber
    input                           sweep_valid,
    input  [`CTC_L1_LINE_IDX_W-1:0] sweep_line,
    output                          sweep_rsp_valid,
    output                          sweep_rsp_tag_valid,
    output [       `CTC_SLOT_W-1:0] sweep_rsp_slot,
    output [        `CTC_VER_W-1:0] sweep_rsp_version,
    input                           inv_valid,
    input  [`CTC_L1_LINE_IDX_W-1:0] inv_line,
    input  [       `CTC_SLOT_W-1:0] inv_slot,
    input  [        `CTC_VER_W-1:0] inv_version,

    // statistics and errors
    output                  stat_valid,
    output [`CTC_CTX_W-1:0] stat_ctx,
    output [           2:0] stat_hits,
    output [           2:0] stat_misses,
    output                  err_slot_disabled,
    output                  err_bad_format,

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
    input                                      fill_done_valid,
    input  [               `CTC_MISS_ID_W-1:0] fill_done_id,
    input  [           `CTC_L1_LINE_IDX_W-1:0] fill_done_line,
    input                                      fill_done_half,
    input                                      fill_done_error,
    input                                      retire_valid,
    input  [                   `CTC_LANES-1:0] retire_lane_valid,
    input  [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] retire_lane_line
);

  localparam LANES = `CTC_LANES;
  localparam BANKS = `CTC_L1_BANKS;
  localparam SLOT_W = `CTC_SLOT_W;
  localparam COORD_W = `CTC_COORD_W;
  localparam DESC_W = `CTC_DESC_W;
  localparam TILE_W = `CTC_TILE_ADDR_W;
  localparam ADDR_W = `CTC_ADDR_W;
  localparam VER_W = `CTC_VER_W;
  localparam CTX_W = `CTC_CTX_W;
  localparam TEXEL_W = `CTC_TEXEL_W;
  localparam ID_W = `CTC_MISS_ID_W;
  localparam LINE_W = `CTC_L1_LINE_IDX_W;
  localparam SET_W = 4;
  localparam WAY_W = 2;
  localparam REF_W = 9;
  localparam ACCEPT_W = LANES + 2 * LANES * COORD_W;

  // Tag valid bits, sector states and reference counts are flops cleared by reset, so no walk
  // is needed and the unit reports itself initialized one clock after reset.
  reg init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // acceptance
  wire accept_ready;
  wire a_valid;
  wire a_ready;
  wire [SLOT_W-1:0] a_slot;
  wire [ACCEPT_W-1:0] a_data;
  wire [LANES-1:0] a_lane_valid;
  wire [LANES*COORD_W-1:0] a_x;
  wire [LANES*COORD_W-1:0] a_y;
  wire a_held;
  wire [DESC_W-1:0] a_held_desc;
  wire update_valid;
  wire [SLOT_W-1:0] update_slot;
  wire [DESC_W-1:0] update_old_desc;

  ctc_l1_accept #(
      .WIDTH(ACCEPT_W)
  ) u_accept (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_tex_req_valid && enable),
      .s_ready        (accept_ready),
      .s_slot         (s_tex_req_slot),
      .s_data         ({s_tex_req_y, s_tex_req_x, s_tex_req_lane_valid}),
      .update_valid   (update_valid),
      .update_slot    (update_slot),
      .update_old_desc(update_old_desc),
      .m_valid        (a_valid),
      .m_ready        (a_ready),
      .m_slot         (a_slot),
      .m_data         (a_data),
      .m_desc_valid   (a_held),
      .m_desc         (a_held_desc)
  );

  assign s_tex_req_ready = accept_ready && enable;
  assign {a_y, a_x, a_lane_valid} = a_data;

  // descriptor cache
  wire cache_hit;
  wire [DESC_W-1:0] cache_desc;

  ctc_l1_desc_cache u_desc_cache (
      .clk               (clk),
      .rst_n             (rst_n),
      .bcast_valid       (bcast_valid),
      .bcast_slot        (bcast_slot),
      .bcast_desc        (bcast_desc),
      .bcast_old_desc    (bcast_old_desc),
      .m_refill_valid    (m_refill_valid),
      .m_refill_ready    (m_refill_ready),
      .m_refill_slot     (m_refill_slot),
      .s_refill_rsp_valid(s_refill_rsp_valid),
      .s_refill_rsp_slot (s_refill_rsp_slot),
      .s_refill_rsp_desc (s_refill_rsp_desc),
      .lookup_valid      (a_valid && !a_held),
      .lookup_slot       (a_slot),
      .lookup_hit        (cache_hit),
      .lookup_desc       (cache_desc),
      .update_valid      (update_valid),
      .update_slot       (update_slot),
      .update_old_desc   (update_old_desc)
  );

  // a quad holding the old descriptor of a commit is outdated and needs no refill
  wire desc_hit = a_held || cache_hit;
  wire [DESC_W-1:0] desc = a_held ? a_held_desc : cache_desc;

  // address generation
  wire front_ready;
  wire g_valid;
  wire g_ready;
  wire g_outdated;
  wire [SLOT_W-1:0] g_slot;
  wire [LANES-1:0] g_lane_valid;
  wire [VER_W-1:0] g_version;
  wire [CTX_W-1:0] g_ctx;
  wire g_comp;
  wire [TEXEL_W-1:0] g_clear;
  wire g_err_disabled;
  wire g_err_format;
  wire [LANES*TILE_W-1:0] g_tile;
  wire [LANES-1:0] g_line;
  wire [LANES-1:0] g_half;
  wire [LANES*ADDR_W-1:0] g_meta_addr;
  wire [LANES-1:0] g_meta_nibble;
  wire [LANES*SET_W-1:0] g_set;
  wire [5:0] g_same_line;

  assign a_ready = front_ready && desc_hit;

  ctc_l1_addr_gen #(
      .SET_W(SET_W)
  ) u_addr_gen (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (a_valid && desc_hit),
      .s_ready       (front_ready),
      .s_slot        (a_slot),
      .s_lane_valid  (a_lane_valid),
      .s_x           (a_x),
      .s_y           (a_y),
      .s_desc        (desc),
      .s_outdated    (a_held),
      .update_valid  (update_valid),
      .update_slot   (update_slot),
      .m_valid       (g_valid),
      .m_ready       (g_ready),
      .m_outdated    (g_outdated),
      .m_slot        (g_slot),
      .m_lane_valid  (g_lane_valid),
      .m_version     (g_version),
      .m_ctx         (g_ctx),
      .m_comp        (g_comp),
      .m_clear       (g_clear),
      .m_err_disabled(g_err_disabled),
      .m_err_format  (g_err_format),
      .m_tile        (g_tile),
      .m_line        (g_line),
      .m_half        (g_half),
      .m_meta_addr   (g_meta_addr),
      .m_meta_nibble (g_meta_nibble),
      .m_set         (g_set),
      .m_same_line   (g_same_line)
  );

  // bank passes
  wire p_valid;
  wire p_ready;
  wire p_last;
  wire p_outdated;
  wire [LANES-1:0] p_pass_lanes;
  wire [BANKS-1:0] p_look_valid;
  wire [BANKS*SET_W-1:0] p_look_set;
  wire [BANKS*2-1:0] p_look_need_half;
  wire [BANKS*LANES-1:0] p_look_lanes;
  wire [BANKS*TILE_W-1:0] p_look_tile;
  wire [BANKS-1:0] p_look_line;
  wire [BANKS*ADDR_W-1:0] p_look_meta_addr;
  wire [BANKS-1:0] p_look_meta_nibble;
  wire [SLOT_W-1:0] p_slot;
  wire [VER_W-1:0] p_version;
  wire [CTX_W-1:0] p_ctx;
  wire p_comp;
  wire [TEXEL_W-1:0] p_clear;
  wire [LANES-1:0] p_lane_valid;
  wire [LANES-1:0] p_lane_error;
  wire [LANES*2-1:0] p_lane_bank;
  wire [LANES*SET_W-1:0] p_lane_set;
  wire [LANES-1:0] p_lane_half;
  wire p_err_disabled;
  wire p_err_format;

  ctc_l1_tag_split #(
      .SET_W(SET_W)
  ) u_split (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_valid           (g_valid),
      .s_ready           (g_ready),
      .s_outdated        (g_outdated),
      .s_slot            (g_slot),
      .s_lane_valid      (g_lane_valid),
      .s_version         (g_version),
      .s_ctx             (g_ctx),
      .s_comp            (g_comp),
      .s_clear           (g_clear),
      .s_err_disabled    (g_err_disabled),
      .s_err_format      (g_err_format),
      .s_tile            (g_tile),
      .s_line            (g_line),
      .s_half            (g_half),
      .s_meta_addr       (g_meta_addr),
      .s_meta_nibble     (g_meta_nibble),
      .s_set             (g_set),
      .s_same_line       (g_same_line),
      .update_valid      (update_valid),
      .update_slot       (update_slot),
      .p_valid           (p_valid),
      .p_ready           (p_ready),
      .p_last            (p_last),
      .p_outdated        (p_outdated),
      .p_pass_lanes      (p_pass_lanes),
      .p_look_valid      (p_look_valid),
      .p_look_set        (p_look_set),
      .p_look_need_half  (p_look_need_half),
      .p_look_lanes      (p_look_lanes),
      .p_look_tile       (p_look_tile),
      .p_look_line       (p_look_line),
      .p_look_meta_addr  (p_look_meta_addr),
      .p_look_meta_nibble(p_look_meta_nibble),
      .p_slot            (p_slot),
      .p_version         (p_version),
      .p_ctx             (p_ctx),
      .p_comp            (p_comp),
      .p_clear           (p_clear),
      .p_lane_valid      (p_lane_valid),
      .p_lane_error      (p_lane_error),
      .p_lane_bank       (p_lane_bank),
      .p_lane_set        (p_lane_set),
      .p_lane_half       (p_lane_half),
      .p_err_disabled    (p_err_disabled),
      .p_err_format      (p_err_format)
  );

  // fills and retires are taken one clock late, which only delays frees and sector state
  reg fill_valid_reg;
  reg [ID_W-1:0] fill_id_reg;
  reg [LINE_W-1:0] fill_line_reg;
  reg fill_half_reg;
  reg fill_error_reg;
  reg retire_valid_reg;
  reg [LANES-1:0] retire_lane_valid_reg;
  reg [LANES*LINE_W-1:0] retire_lane_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg   <= 1'b0;
      retire_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg   <= fill_done_valid;
      retire_valid_reg <= retire_valid;
    end
  end

  always @(posedge clk) begin
    if (fill_done_valid) begin
      fill_id_reg    <= fill_done_id;
      fill_line_reg  <= fill_done_line;
      fill_half_reg  <= fill_done_half;
      fill_error_reg <= fill_done_error;
    end
    if (retire_valid) begin
      retire_lane_valid_reg <= retire_lane_valid;
      retire_lane_line_reg  <= retire_lane_line;
    end
  end

  // scrubber answer from the tag flops, invalidates taken one clock late like fills
  wire line_tag_valid;
  wire [SLOT_W-1:0] line_slot;
  wire [VER_W-1:0] line_version;
  reg sweep_rsp_valid_reg;
  reg sweep_rsp_tag_valid_reg;
  reg [SLOT_W-1:0] sweep_rsp_slot_reg;
  reg [VER_W-1:0] sweep_rsp_version_reg;
  reg inv_valid_reg;
  reg [LINE_W-1:0] inv_line_reg;
  reg [SLOT_W-1:0] inv_slot_reg;
  reg [VER_W-1:0] inv_version_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_rsp_valid_reg <= 1'b0;
      inv_valid_reg       <= 1'b0;
    end else begin
      sweep_rsp_valid_reg <= sweep_valid;
      inv_valid_reg       <= inv_valid;
    end
  end

  always @(posedge clk) begin
    if (sweep_valid) begin
      sweep_rsp_tag_valid_reg <= line_tag_valid;
      sweep_rsp_slot_reg      <= line_slot;
      sweep_rsp_version_reg   <= line_version;
    end
    if (inv_valid) begin
      inv_line_reg    <= inv_line;
      inv_slot_reg    <= inv_slot;
      inv_version_reg <= inv_version;
    end
  end

  assign sweep_rsp_valid = sweep_rsp_valid_reg;
  assign sweep_rsp_tag_valid = sweep_rsp_tag_valid_reg;
  assign sweep_rsp_slot = sweep_rsp_slot_reg;
  assign sweep_rsp_version = sweep_rsp_version_reg;

  // tag stage
  ctc_l1_tag_commit #(
      .SET_W(SET_W),
      .WAY_W(WAY_W),
      .REF_W(REF_W)
  ) u_commit (
      .clk                (clk),
      .rst_n              (rst_n),
      .l1_id              (l1_id),
      .p_valid            (p_valid),
      .p_ready            (p_ready),
      .p_last             (p_last),
      .p_outdated         (p_outdated),
      .p_pass_lanes       (p_pass_lanes),
      .p_look_valid       (p_look_valid),
      .p_look_set         (p_look_set),
      .p_look_need_half   (p_look_need_half),
      .p_look_lanes       (p_look_lanes),
      .p_look_tile        (p_look_tile),
      .p_look_line        (p_look_line),
      .p_look_meta_addr   (p_look_meta_addr),
      .p_look_meta_nibble (p_look_meta_nibble),
      .p_slot             (p_slot),
      .p_version          (p_version),
      .p_ctx              (p_ctx),
      .p_comp             (p_comp),
      .p_clear            (p_clear),
      .p_lane_valid       (p_lane_valid),
      .p_lane_error       (p_lane_error),
      .p_lane_bank        (p_lane_bank),
      .p_lane_set         (p_lane_set),
      .p_lane_half        (p_lane_half),
      .p_err_disabled     (p_err_disabled),
      .p_err_format       (p_err_format),
      .update_valid       (update_valid),
      .update_slot        (update_slot),
      .fill_valid         (fill_valid_reg),
      .fill_id            (fill_id_reg),
      .fill_line          (fill_line_reg),
      .fill_half          (fill_half_reg),
      .fill_error         (fill_error_reg),
      .retire_valid       (retire_valid_reg),
      .retire_lane_valid  (retire_lane_valid_reg),
      .retire_lane_line   (retire_lane_line_reg),
      .epoch              (epoch),
      .epoch_pending      (epoch_pending),
      .sweep_line         (sweep_line),
      .sweep_tag_valid    (line_tag_valid),
      .sweep_slot         (line_slot),
      .sweep_version      (line_version),
      .inv_valid          (inv_valid_reg),
      .inv_line           (inv_line_reg),
      .inv_slot           (inv_slot_reg),
      .inv_version        (inv_version_reg),
      .rob_push_valid     (rob_push_valid),
      .rob_push_ready     (rob_push_ready),
      .rob_push_lane_valid(rob_push_lane_valid),
      .rob_push_lane_error(rob_push_lane_error),
      .rob_push_lane_line (rob_push_lane_line),
      .rob_push_lane_half (rob_push_lane_half),
      .line_alloc_valid   (line_alloc_valid),
      .line_alloc_line    (line_alloc_line),
      .miss_alloc_valid   (miss_alloc_valid),
      .miss_alloc_id      (miss_alloc_id),
      .miss_alloc_line    (miss_alloc_line),
      .miss_alloc_half    (miss_alloc_half),
      .m_req_valid        (m_req_valid),
      .m_req_ready        (m_req_ready),
      .m_req_data         (m_req_data),
      .stat_valid         (stat_valid),
      .stat_ctx           (stat_ctx),
      .stat_hits          (stat_hits),
      .stat_misses        (stat_misses),
      .err_slot_disabled  (err_slot_disabled),
      .err_bad_format     (err_bad_format)
  );

endmodule
