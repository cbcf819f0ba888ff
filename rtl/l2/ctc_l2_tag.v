`include "ctc_defs.vh"

module ctc_l2_tag (
    input                                     clk,
    input                                     rst_n,
    input                                     enable,
    output                                    init_done,
    input  [            `CTC_PART_MODE_W-1:0] cfg_part_mode,
    input  [                  `CTC_CTX_W-1:0] cfg_stereo_a,
    input  [                  `CTC_CTX_W-1:0] cfg_stereo_b,
    input  [`CTC_NUM_CTX*`CTC_WAY_MASK_W-1:0] cfg_way_mask,
    input                                     bcast_valid,
    input  [                 `CTC_SLOT_W-1:0] bcast_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the version field of a committed descriptor matters to the tags
    input  [                 `CTC_DESC_W-1:0] bcast_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input                                     s_req_valid,
    output                                    s_req_ready,
    input  [                  `CTC_REQ_W-1:0] s_req_data,
    input                                     s_retry_valid,
    output                                    s_retry_ready,
    input  [                  `CTC_REQ_W-1:0] s_retry_data,
    input                                     s_inst_valid,
    output                                    s_inst_ready,
    input  [             `CTC_MSHR_IDX_W-1:0] s_inst_entry,
    input  [                 `CTC_SLOT_W-1:0] s_inst_slot,
    input  [                  `CTC_VER_W-1:0] s_inst_version,
    input  [                  `CTC_CTX_W-1:0] s_inst_ctx,
    input  [            `CTC_TILE_ADDR_W-1:0] s_inst_tile,
    input                                     s_inst_line,
    input  [                 `CTC_LINE_W-1:0] s_inst_data,
    output                                    m_inst_done_valid,
    output [             `CTC_MSHR_IDX_W-1:0] m_inst_done_entry,
    output                                    m_miss_valid,
    output [                  `CTC_REQ_W-1:0] m_miss_data,
    output                                    m_miss_outdated,
    output                                    m_fill_valid,
    input                                     m_fill_ready,
    output [                 `CTC_FILL_W-1:0] m_fill_data,
    output                                    stat_hit,
    output                                    stat_miss,
    output [                  `CTC_CTX_W-1:0] stat_ctx,
    input                                     sweep_valid,
    output                                    sweep_ready,
    input  [          `CTC_SWEEP_INDEX_W-1:0] sweep_index
);

  localparam FIFO_DEPTH = 7;
  localparam FIFO_COUNT_W = 4;

  wire data_read_valid;
  wire data_write_valid;
  wire [3:0] data_way;
  wire data_sector;
  wire [6:0] data_set;
  wire [`CTC_LINE_W-1:0] data_write_data;
  wire [`CTC_SECTOR_W-1:0] sector_data;
  wire fifo_push;
  wire [`CTC_MISS_ID_W-1:0] hit_miss_id;
  wire [`CTC_L1_ID_W-1:0] hit_l1;
  wire [FIFO_COUNT_W-1:0] fifo_count;

  // tag pipeline
  ctc_l2_tag_pipe #(
      .FIFO_DEPTH  (FIFO_DEPTH),
      .FIFO_COUNT_W(FIFO_COUNT_W)
  ) u_pipe (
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
      .bcast_version    (bcast_desc[`CTC_DESC_VERSION]),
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
      .stat_hit         (stat_hit),
      .stat_miss        (stat_miss),
      .stat_ctx         (stat_ctx),
      .sweep_valid      (sweep_valid),
      .sweep_ready      (sweep_ready),
      .sweep_index      (sweep_index),
      .data_read_valid  (data_read_valid),
      .data_write_valid (data_write_valid),
      .data_way         (data_way),
      .data_sector      (data_sector),
      .data_set         (data_set),
      .data_write_data  (data_write_data),
      .hit_valid        (fifo_push),
      .hit_miss_id      (hit_miss_id),
      .hit_l1           (hit_l1),
      .fifo_count       (fifo_count)
  );

  // data array
  ctc_l2_tag_data u_data (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_valid (data_read_valid),
      .write_valid(data_write_valid),
      .way        (data_way),
      .sector     (data_sector),
      .set        (data_set),
      .write_data (data_write_data),
      .read_data  (sector_data)
  );

  // fill queue
  /* verilator lint_off UNUSEDSIGNAL */
  // the credit check keeps room for every hit, the bound checker watches this
  wire fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  ctc_fifo #(
      .WIDTH  (`CTC_FILL_W),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(FIFO_COUNT_W)
  ) u_fill_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_push),
      .s_ready(fifo_ready),
      .s_data ({sector_data, 1'b0, hit_miss_id, hit_l1}),
      .m_valid(m_fill_valid),
      .m_ready(m_fill_ready),
      .m_data (m_fill_data),
      .count  (fifo_count)
  );

endmodule
