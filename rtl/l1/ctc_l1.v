`include "ctc_defs.vh"

module ctc_l1 (
    input wire clk,
    input wire rst_n,
    // strapped l1 number, so every instance is one module
    input wire [`CTC_L1_ID_W-1:0] l1_id,
    input wire enable,
    output wire init_done,

    // texture requests
    input  wire                               s_tex_req_valid,
    output wire                               s_tex_req_ready,
    input  wire [            `CTC_SLOT_W-1:0] s_tex_req_slot,
    input  wire [             `CTC_LANES-1:0] s_tex_req_lane_valid,
    input  wire [`CTC_LANES*`CTC_COORD_W-1:0] s_tex_req_x,
    input  wire [`CTC_LANES*`CTC_COORD_W-1:0] s_tex_req_y,

    // texture responses
    output wire                                m_tex_rsp_valid,
    input  wire                                m_tex_rsp_ready,
    output wire [              `CTC_LANES-1:0] m_tex_rsp_lane_valid,
    output wire [              `CTC_LANES-1:0] m_tex_rsp_lane_error,
    output wire [`CTC_LANES*`CTC_SECTOR_W-1:0] m_tex_rsp_data,

    // descriptors
    input  wire                   bcast_valid,
    input  wire [`CTC_SLOT_W-1:0] bcast_slot,
    input  wire [`CTC_DESC_W-1:0] bcast_desc,
    input  wire [`CTC_DESC_W-1:0] bcast_old_desc,
    output wire                   m_refill_valid,
    input  wire                   m_refill_ready,
    output wire [`CTC_SLOT_W-1:0] m_refill_slot,
    input  wire                   s_refill_rsp_valid,
    input  wire [`CTC_SLOT_W-1:0] s_refill_rsp_slot,
    input  wire [`CTC_DESC_W-1:0] s_refill_rsp_desc,

    // miss requests and fills
    output wire                   m_req_valid,
    input  wire                   m_req_ready,
    output wire [ `CTC_REQ_W-1:0] m_req_data,
    input  wire                   s_fill_valid,
    output wire                   s_fill_ready,
    input  wire [`CTC_FILL_W-1:0] s_fill_data,

    // scrubber
    input  wire                          epoch,
    output wire [                   1:0] epoch_pending,
    input  wire                          sweep_valid,
    input  wire [`CTC_L1_LINE_IDX_W-1:0] sweep_line,
    output wire                          sweep_rsp_valid,
    output wire                          sweep_rsp_tag_valid,
    output wire [       `CTC_SLOT_W-1:0] sweep_rsp_slot,
    output wire [        `CTC_VER_W-1:0] sweep_rsp_version,
    input  wire                          inv_valid,
    input  wire [`CTC_L1_LINE_IDX_W-1:0] inv_line,
    input  wire [       `CTC_SLOT_W-1:0] inv_slot,
    input  wire [        `CTC_VER_W-1:0] inv_version,

    // statistics and errors
    output wire                  stat_valid,
    output wire [`CTC_CTX_W-1:0] stat_ctx,
    output wire [           2:0] stat_hits,
    output wire [           2:0] stat_misses,
    output wire                  err_slot_disabled,
    output wire                  err_bad_format
);

  localparam LANES = `CTC_LANES;
  localparam LINE_W = `CTC_L1_LINE_IDX_W;
  localparam ID_W = `CTC_MISS_ID_W;

  wire                    tag_init_done;
  wire                    data_init_done;

  wire                    rob_push_valid;
  wire                    rob_push_ready;
  wire [       LANES-1:0] rob_push_lane_valid;
  wire [       LANES-1:0] rob_push_lane_error;
  wire [LANES*LINE_W-1:0] rob_push_lane_line;
  wire [       LANES-1:0] rob_push_lane_half;
  wire                    line_alloc_valid;
  wire [      LINE_W-1:0] line_alloc_line;
  wire                    miss_alloc_valid;
  wire [        ID_W-1:0] miss_alloc_id;
  wire [      LINE_W-1:0] miss_alloc_line;
  wire                    miss_alloc_half;
  wire                    fill_done_valid;
  wire [        ID_W-1:0] fill_done_id;
  wire [      LINE_W-1:0] fill_done_line;
  wire                    fill_done_half;
  wire                    fill_done_error;
  wire                    retire_valid;
  wire [       LANES-1:0] retire_lane_valid;
  wire [LANES*LINE_W-1:0] retire_lane_line;

  assign init_done = tag_init_done && data_init_done;

  // tags, descriptors and misses
  ctc_l1_tag u_tag (
      .clk                 (clk),
      .rst_n               (rst_n),
      .l1_id               (l1_id),
      .enable              (enable),
      .init_done           (tag_init_done),
      .s_tex_req_valid     (s_tex_req_valid),
      .s_tex_req_ready     (s_tex_req_ready),
      .s_tex_req_slot      (s_tex_req_slot),
      .s_tex_req_lane_valid(s_tex_req_lane_valid),
      .s_tex_req_x         (s_tex_req_x),
      .s_tex_req_y         (s_tex_req_y),
      .bcast_valid         (bcast_valid),
      .bcast_slot          (bcast_slot),
      .bcast_desc          (bcast_desc),
      .bcast_old_desc      (bcast_old_desc),
      .m_refill_valid      (m_refill_valid),
      .m_refill_ready      (m_refill_ready),
      .m_refill_slot       (m_refill_slot),
      .s_refill_rsp_valid  (s_refill_rsp_valid),
      .s_refill_rsp_slot   (s_refill_rsp_slot),
      .s_refill_rsp_desc   (s_refill_rsp_desc),
      .m_req_valid         (m_req_valid),
      .m_req_ready         (m_req_ready),
      .m_req_data          (m_req_data),
      .epoch               (epoch),
      .epoch_pending       (epoch_pending),
      .sweep_valid         (sweep_valid),
      .sweep_line          (sweep_line),
      .sweep_rsp_valid     (sweep_rsp_valid),
      .sweep_rsp_tag_valid (sweep_rsp_tag_valid),
      .sweep_rsp_slot      (sweep_rsp_slot),
      .sweep_rsp_version   (sweep_rsp_version),
      .inv_valid           (inv_valid),
      .inv_line            (inv_line),
      .inv_slot            (inv_slot),
      .inv_version         (inv_version),
      .stat_valid          (stat_valid),
      .stat_ctx            (stat_ctx),
      .stat_hits           (stat_hits),
      .stat_misses         (stat_misses),
      .err_slot_disabled   (err_slot_disabled),
      .err_bad_format      (err_bad_format),
      .rob_push_valid      (rob_push_valid),
      .rob_push_ready      (rob_push_ready),
      .rob_push_lane_valid (rob_push_lane_valid),
      .rob_push_lane_error (rob_push_lane_error),
      .rob_push_lane_line  (rob_push_lane_line),
      .rob_push_lane_half  (rob_push_lane_half),
      .line_alloc_valid    (line_alloc_valid),
      .line_alloc_line     (line_alloc_line),
      .miss_alloc_valid    (miss_alloc_valid),
      .miss_alloc_id       (miss_alloc_id),
      .miss_alloc_line     (miss_alloc_line),
      .miss_alloc_half     (miss_alloc_half),
      .fill_done_valid     (fill_done_valid),
      .fill_done_id        (fill_done_id),
      .fill_done_line      (fill_done_line),
      .fill_done_half      (fill_done_half),
      .fill_done_error     (fill_done_error),
      .retire_valid        (retire_valid),
      .retire_lane_valid   (retire_lane_valid),
      .retire_lane_line    (retire_lane_line)
  );

  // data, fills and return order
  ctc_l1_data u_data (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable              (enable),
      .init_done           (data_init_done),
      .rob_push_valid      (rob_push_valid),
      .rob_push_ready      (rob_push_ready),
      .rob_push_lane_valid (rob_push_lane_valid),
      .rob_push_lane_error (rob_push_lane_error),
      .rob_push_lane_line  (rob_push_lane_line),
      .rob_push_lane_half  (rob_push_lane_half),
      .line_alloc_valid    (line_alloc_valid),
      .line_alloc_line     (line_alloc_line),
      .miss_alloc_valid    (miss_alloc_valid),
      .miss_alloc_id       (miss_alloc_id),
      .miss_alloc_line     (miss_alloc_line),
      .miss_alloc_half     (miss_alloc_half),
      .fill_done_valid     (fill_done_valid),
      .fill_done_id        (fill_done_id),
      .fill_done_line      (fill_done_line),
      .fill_done_half      (fill_done_half),
      .fill_done_error     (fill_done_error),
      .retire_valid        (retire_valid),
      .retire_lane_valid   (retire_lane_valid),
      .retire_lane_line    (retire_lane_line),
      .s_fill_valid        (s_fill_valid),
      .s_fill_ready        (s_fill_ready),
      .s_fill_data         (s_fill_data),
      .m_tex_rsp_valid     (m_tex_rsp_valid),
      .m_tex_rsp_ready     (m_tex_rsp_ready),
      .m_tex_rsp_lane_valid(m_tex_rsp_lane_valid),
      .m_tex_rsp_lane_error(m_tex_rsp_lane_error),
      .m_tex_rsp_data      (m_tex_rsp_data)
  );

endmodule
