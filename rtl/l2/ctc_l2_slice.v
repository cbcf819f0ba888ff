`include "ctc_defs.vh"

module ctc_l2_slice (
    input                                       clk,
    input                                       rst_n,
    input                                       enable,
    output                                      init_done,
    input  [              `CTC_PART_MODE_W-1:0] cfg_part_mode,
    input  [                    `CTC_CTX_W-1:0] cfg_stereo_a,
    input  [                    `CTC_CTX_W-1:0] cfg_stereo_b,
    input  [  `CTC_NUM_CTX*`CTC_WAY_MASK_W-1:0] cfg_way_mask,
    input  [    `CTC_NUM_CTX*`CTC_WEIGHT_W-1:0] cfg_weight,
    input  [     `CTC_NUM_CTX*`CTC_QUOTA_W-1:0] cfg_quota,
    input  [     `CTC_NUM_CTX*`CTC_QUOTA_W-1:0] cfg_floor,
    input  [   `CTC_NUM_CTX*`CTC_TB_RATE_W-1:0] cfg_tb_rate,
    input  [  `CTC_NUM_CTX*`CTC_TB_DEPTH_W-1:0] cfg_tb_depth,
    input  [               `CTC_BEAT_CAP_W-1:0] cfg_beat_cap,
    input  [                  `CTC_NUM_CTX-1:0] cfg_xlate_enable,
    input  [`CTC_NUM_CTX*`CTC_XLATE_BASE_W-1:0] cfg_xlate_base,
    input                                       xlate_inval_valid,
    input  [                  `CTC_NUM_CTX-1:0] xlate_inval_mask,
    output                                      xlate_inval_done,
    input                                       bcast_valid,
    input  [                   `CTC_SLOT_W-1:0] bcast_slot,
    input  [                   `CTC_DESC_W-1:0] bcast_desc,
    input                                       s_req_valid,
    output                                      s_req_ready,
    input  [                    `CTC_REQ_W-1:0] s_req_data,
    output [                  `CTC_NUM_CTX-1:0] ctx_blocked,
    input                                       sweep_valid,
    output                                      sweep_ready,
    input  [            `CTC_SWEEP_INDEX_W-1:0] sweep_index,
    output                                      m_fill_valid,
    input                                       m_fill_ready,
    output [                   `CTC_FILL_W-1:0] m_fill_data,
    output                                      m_axi_arvalid,
    input                                       m_axi_arready,
    output [                 `CTC_AXI_ID_W-1:0] m_axi_arid,
    output [                   `CTC_ADDR_W-1:0] m_axi_araddr,
    output [                `CTC_AXI_LEN_W-1:0] m_axi_arlen,
    output [                               2:0] m_axi_arsize,
    output [                               1:0] m_axi_arburst,
    output [                               3:0] m_axi_arcache,
    output [                               2:0] m_axi_arprot,
    input                                       m_axi_rvalid,
    output                                      m_axi_rready,
    input  [                 `CTC_AXI_ID_W-1:0] m_axi_rid,
    input  [               `CTC_AXI_DATA_W-1:0] m_axi_rdata,
    input  [                               1:0] m_axi_rresp,
    input                                       m_axi_rlast,
    output                                      stat_hit,
    output                                      stat_miss,
    output [                    `CTC_CTX_W-1:0] stat_ctx,
    output                                      fill_stat_beat,
    output [                    `CTC_CTX_W-1:0] fill_stat_ctx,
    output                                      err_decode,
    output                                      err_read,
    output                                      err_meta_read,
    output                                      xlate_walk_valid,
    output [                    `CTC_CTX_W-1:0] xlate_walk_ctx,
    output                                      xlate_fault_valid,
    output [                    `CTC_CTX_W-1:0] xlate_fault_ctx,
    output [             `CTC_XLATE_PAGE_W-1:0] xlate_fault_page,
    output [             `CTC_XLATE_KIND_W-1:0] xlate_fault_kind
);

  localparam FILL_SOURCES = 2;
  localparam SOURCE_TAG = 0;
  localparam SOURCE_MSHR = 1;
  localparam META_LINE_W = `CTC_ADDR_W - 5;
  localparam META_NIBBLE_W = 6;
  localparam META_CODE_W = 4;
  localparam META_SLOT_W = 3;

  // tag pipeline
  wire tag_init_done;
  wire mshr_init_done;
  wire retry_valid;
  wire retry_ready;
  wire [`CTC_REQ_W-1:0] retry_data;
  wire inst_valid;
  wire inst_ready;
  wire [`CTC_MSHR_IDX_W-1:0] inst_entry;
  wire [`CTC_SLOT_W-1:0] inst_slot;
  wire [`CTC_VER_W-1:0] inst_version;
  wire [`CTC_CTX_W-1:0] inst_ctx;
  wire [`CTC_TILE_ADDR_W-1:0] inst_tile;
  wire inst_line;
  wire [`CTC_LINE_W-1:0] inst_data;
  wire inst_done_valid;
  wire [`CTC_MSHR_IDX_W-1:0] inst_done_entry;
  wire miss_valid;
  wire [`CTC_REQ_W-1:0] miss_data;
  wire miss_outdated;
  wire [FILL_SOURCES-1:0] source_valid;
  wire [FILL_SOURCES-1:0] source_ready;
  wire [`CTC_FILL_W-1:0] tag_fill_data;
  wire [`CTC_FILL_W-1:0] mshr_fill_data;

  // sweep step fork
  // Each pipeline keeps its valid until it has taken the step, and the step completes once
  // both have taken it, because either one may be busy with an install in any clock.
  wire tag_sweep_ready;
  wire meta_sweep_ready;
  reg tag_swept_reg;
  reg meta_swept_reg;

  wire tag_sweep_valid = sweep_valid && !tag_swept_reg;
  wire meta_sweep_valid = sweep_valid && !meta_swept_reg;

  assign sweep_ready = (tag_swept_reg || tag_sweep_ready) && (meta_swept_reg || meta_sweep_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_swept_reg  <= 1'b0;
      meta_swept_reg <= 1'b0;
    end else if (sweep_valid && sweep_ready) begin
      tag_swept_reg  <= 1'b0;
      meta_swept_reg <= 1'b0;
    end else begin
      tag_swept_reg  <= tag_swept_reg || (tag_sweep_valid && tag_sweep_ready);
      meta_swept_reg <= meta_swept_reg || (meta_sweep_valid && meta_sweep_ready);
    end
  end

  ctc_l2_tag u_tag (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .init_done        (tag_init_done),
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
      .s_retry_valid    (retry_valid),
      .s_retry_ready    (retry_ready),
      .s_retry_data     (retry_data),
      .s_inst_valid     (inst_valid),
      .s_inst_ready     (inst_ready),
      .s_inst_entry     (inst_entry),
      .s_inst_slot      (inst_slot),
      .s_inst_version   (inst_version),
      .s_inst_ctx       (inst_ctx),
      .s_inst_tile      (inst_tile),
      .s_inst_line      (inst_line),
      .s_inst_data      (inst_data),
      .m_inst_done_valid(inst_done_valid),
      .m_inst_done_entry(inst_done_entry),
      .m_miss_valid     (miss_valid),
      .m_miss_data      (miss_data),
      .m_miss_outdated  (miss_outdated),
      .m_fill_valid     (source_valid[SOURCE_TAG]),
      .m_fill_ready     (source_ready[SOURCE_TAG]),
      .m_fill_data      (tag_fill_data),
      .stat_hit         (stat_hit),
      .stat_miss        (stat_miss),
      .stat_ctx         (stat_ctx),
      .sweep_valid      (tag_sweep_valid),
      .sweep_ready      (tag_sweep_ready),
      .sweep_index      (sweep_index)
  );

  // mshr file, translation and memory port
  wire rd_valid;
  wire [`CTC_NUM_CTX-1:0] rd_ready;
  wire [`CTC_MSHR_IDX_W-1:0] rd_id;
  wire [`CTC_ADDR_W-1:0] rd_addr;
  wire [`CTC_AXI_LEN_W-1:0] rd_len;
  wire [`CTC_CTX_W-1:0] rd_ctx;
  wire rd_meta;
  wire beat_valid;
  wire [`CTC_MSHR_IDX_W-1:0] beat_id;
  wire [`CTC_AXI_DATA_W-1:0] beat_data;
  wire beat_error;
  wire beat_last;
  wire fault_valid;
  wire [`CTC_MSHR_IDX_W-1:0] fault_id;
  wire [`CTC_MSHR_ENTRIES-1:0] id_hold;
  wire port_rd_valid;
  wire [`CTC_NUM_CTX-1:0] port_rd_ready;
  wire [`CTC_MSHR_IDX_W-1:0] port_rd_id;
  wire [`CTC_ADDR_W-1:0] port_rd_addr;
  wire [`CTC_AXI_LEN_W-1:0] port_rd_len;
  wire [`CTC_CTX_W-1:0] port_rd_ctx;
  wire port_beat_valid;
  wire [`CTC_AXI_ID_W-1:0] port_beat_id;
  wire [`CTC_AXI_DATA_W-1:0] port_beat_data;
  wire port_beat_error;
  wire port_beat_last;

  // metadata cache
  wire meta_init_done;
  wire look_valid;
  wire [META_LINE_W-1:0] look_line;
  wire [`CTC_SLOT_W-1:0] look_slot;
  wire [`CTC_VER_W-1:0] look_version;
  wire [META_NIBBLE_W-1:0] look_nibble;
  wire look_result_valid;
  wire look_hit;
  wire [META_CODE_W-1:0] look_code;
  wire meta_inst_valid;
  wire meta_inst_ready;
  wire [META_LINE_W-1:0] meta_inst_line;
  wire [`CTC_SLOT_W-1:0] meta_inst_slot;
  wire [`CTC_VER_W-1:0] meta_inst_version;
  wire [`CTC_CTX_W-1:0] meta_inst_ctx;
  wire [`CTC_AXI_DATA_W-1:0] meta_inst_data;
  wire [META_SLOT_W-1:0] meta_inst_tag;
  wire meta_inst_done_valid;
  wire [META_SLOT_W-1:0] meta_inst_done_tag;

  ctc_meta_cache #(
      .LINE_W(META_LINE_W),
      .NIBBLE_W(META_NIBBLE_W),
      .CODE_W(META_CODE_W),
      .DONE_TAG_W(META_SLOT_W)
  ) u_meta_cache (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .init_done        (meta_init_done),
      .cfg_part_mode    (cfg_part_mode),
      .cfg_stereo_a     (cfg_stereo_a),
      .cfg_stereo_b     (cfg_stereo_b),
      .cfg_way_mask     (cfg_way_mask),
      .bcast_valid      (bcast_valid),
      .bcast_slot       (bcast_slot),
      .bcast_desc       (bcast_desc),
      .s_look_valid     (look_valid),
      .s_look_line      (look_line),
      .s_look_slot      (look_slot),
      .s_look_version   (look_version),
      .s_look_nibble    (look_nibble),
      .m_look_valid     (look_result_valid),
      .m_look_hit       (look_hit),
      .m_look_code      (look_code),
      .s_inst_valid     (meta_inst_valid),
      .s_inst_ready     (meta_inst_ready),
      .s_inst_line      (meta_inst_line),
      .s_inst_slot      (meta_inst_slot),
      .s_inst_version   (meta_inst_version),
      .s_inst_ctx       (meta_inst_ctx),
      .s_inst_data      (meta_inst_data),
      .s_inst_tag       (meta_inst_tag),
      .m_inst_done_valid(meta_inst_done_valid),
      .m_inst_done_tag  (meta_inst_done_tag),
      .sweep_valid      (meta_sweep_valid),
      .sweep_ready      (meta_sweep_ready),
      .sweep_index      (sweep_index)
  );

  ctc_mshr #(
      .LINE_W     (META_LINE_W),
      .NIBBLE_W   (META_NIBBLE_W),
      .CODE_W     (META_CODE_W),
      .META_SLOT_W(META_SLOT_W)
  ) u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .enable                (enable),
      .init_done             (mshr_init_done),
      .cfg_quota             (cfg_quota),
      .cfg_floor             (cfg_floor),
      .bcast_valid           (bcast_valid),
      .bcast_slot            (bcast_slot),
      .bcast_desc            (bcast_desc),
      .s_miss_valid          (miss_valid),
      .s_miss_data           (miss_data),
      .s_miss_outdated       (miss_outdated),
      .m_retry_valid         (retry_valid),
      .m_retry_ready         (retry_ready),
      .m_retry_data          (retry_data),
      .m_inst_valid          (inst_valid),
      .m_inst_ready          (inst_ready),
      .m_inst_entry          (inst_entry),
      .m_inst_slot           (inst_slot),
      .m_inst_version        (inst_version),
      .m_inst_ctx            (inst_ctx),
      .m_inst_tile           (inst_tile),
      .m_inst_line           (inst_line),
      .m_inst_data           (inst_data),
      .s_inst_done_valid     (inst_done_valid),
      .s_inst_done_entry     (inst_done_entry),
      .m_fill_valid          (source_valid[SOURCE_MSHR]),
      .m_fill_ready          (source_ready[SOURCE_MSHR]),
      .m_fill_data           (mshr_fill_data),
      .m_rd_valid            (rd_valid),
      .m_rd_ready            (rd_ready),
      .m_rd_id               (rd_id),
      .m_rd_addr             (rd_addr),
      .m_rd_len              (rd_len),
      .m_rd_ctx              (rd_ctx),
      .m_rd_meta             (rd_meta),
      .s_beat_valid          (beat_valid),
      .s_beat_id             (beat_id),
      .s_beat_data           (beat_data),
      .s_beat_error          (beat_error),
      .s_beat_last           (beat_last),
      .s_fault_valid         (fault_valid),
      .s_fault_id            (fault_id),
      .id_hold               (id_hold),
      .m_look_valid          (look_valid),
      .m_look_line           (look_line),
      .m_look_slot           (look_slot),
      .m_look_version        (look_version),
      .m_look_nibble         (look_nibble),
      .s_look_valid          (look_result_valid),
      .s_look_hit            (look_hit),
      .s_look_code           (look_code),
      .m_meta_inst_valid     (meta_inst_valid),
      .m_meta_inst_ready     (meta_inst_ready),
      .m_meta_inst_line      (meta_inst_line),
      .m_meta_inst_slot      (meta_inst_slot),
      .m_meta_inst_version   (meta_inst_version),
      .m_meta_inst_ctx       (meta_inst_ctx),
      .m_meta_inst_data      (meta_inst_data),
      .m_meta_inst_tag       (meta_inst_tag),
      .s_meta_inst_done_valid(meta_inst_done_valid),
      .s_meta_inst_done_tag  (meta_inst_done_tag),
      .ctx_blocked           (ctx_blocked),
      .err_decode            (err_decode),
      .err_read              (err_read),
      .err_meta_read         (err_meta_read)
  );

  ctc_l2_xlate #(
      .NUM_CTX(`CTC_NUM_CTX),
      .ENTRIES(`CTC_MSHR_ENTRIES),
      .ENTRY_W(`CTC_MSHR_IDX_W)
  ) u_xlate (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .cfg_xlate_enable(cfg_xlate_enable),
      .cfg_xlate_base  (cfg_xlate_base),
      .inval_valid     (xlate_inval_valid),
      .inval_mask      (xlate_inval_mask),
      .inval_done      (xlate_inval_done),
      .s_rd_valid      (rd_valid),
      .s_rd_ready      (rd_ready),
      .s_rd_id         (rd_id),
      .s_rd_addr       (rd_addr),
      .s_rd_len        (rd_len),
      .s_rd_ctx        (rd_ctx),
      .s_rd_meta       (rd_meta),
      .m_rd_valid      (port_rd_valid),
      .m_rd_ready      (port_rd_ready),
      .m_rd_id         (port_rd_id),
      .m_rd_addr       (port_rd_addr),
      .m_rd_len        (port_rd_len),
      .m_rd_ctx        (port_rd_ctx),
      .s_beat_valid    (port_beat_valid),
      .s_beat_id       (port_beat_id),
      .s_beat_data     (port_beat_data),
      .s_beat_error    (port_beat_error),
      .s_beat_last     (port_beat_last),
      .m_beat_valid    (beat_valid),
      .m_beat_id       (beat_id),
      .m_beat_data     (beat_data),
      .m_beat_error    (beat_error),
      .m_beat_last     (beat_last),
      .m_fault_valid   (fault_valid),
      .m_fault_id      (fault_id),
      .id_hold         (id_hold),
      .walk_valid      (xlate_walk_valid),
      .walk_ctx        (xlate_walk_ctx),
      .fault_valid     (xlate_fault_valid),
      .fault_ctx       (xlate_fault_ctx),
      .fault_page      (xlate_fault_page),
      .fault_kind      (xlate_fault_kind)
  );

  ctc_mem_port u_mem_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .cfg_beat_cap  (cfg_beat_cap),
      .cfg_weight    (cfg_weight),
      .cfg_tb_rate   (cfg_tb_rate),
      .cfg_tb_depth  (cfg_tb_depth),
      .cfg_floor     (cfg_floor),
      .s_rd_valid    (port_rd_valid),
      .s_rd_ready    (port_rd_ready),
      .s_rd_id       (port_rd_id),
      .s_rd_addr     (port_rd_addr),
      .s_rd_len      (port_rd_len),
      .s_rd_ctx      (port_rd_ctx),
      .m_beat_valid  (port_beat_valid),
      .m_beat_id     (port_beat_id),
      .m_beat_data   (port_beat_data),
      .m_beat_error  (port_beat_error),
      .m_beat_last   (port_beat_last),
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
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .fill_stat_beat(fill_stat_beat),
      .fill_stat_ctx (fill_stat_ctx)
  );

  assign init_done = tag_init_done && mshr_init_done && meta_init_done;

  // fill output
  // A source offered to a stalled register slice stays selected until it is taken, because
  // the skid input must hold its payload while ready is low.
  wire [FILL_SOURCES-1:0] grant;
  wire grant_index;
  wire grant_valid;
  wire out_ready;
  reg hold_reg;
  reg hold_index_reg;
  wire select_index;
  wire select_valid;

  ctc_rr_arb #(
      .N    (FILL_SOURCES),
      .IDX_W(1)
  ) u_fill_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (source_valid),
      .advance    (out_ready && grant_valid && !hold_reg),
      .grant      (grant),
      .grant_idx  (grant_index),
      .grant_valid(grant_valid)
  );

  assign select_index = hold_reg ? hold_index_reg : grant_index;
  assign select_valid = hold_reg || grant_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= 1'b0;
      hold_index_reg <= 1'b0;
    end else begin
      hold_reg <= select_valid && !out_ready;
      hold_index_reg <= select_index;
    end
  end

  wire [FILL_SOURCES-1:0] select = hold_reg ? {hold_index_reg, !hold_index_reg} : grant;

  assign source_ready = select & {FILL_SOURCES{out_ready}};

  ctc_skid #(
      .WIDTH(`CTC_FILL_W)
  ) u_fill_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(select_valid),
      .s_ready(out_ready),
      .s_data (select_index ? mshr_fill_data : tag_fill_data),
      .m_valid(m_fill_valid),
      .m_ready(m_fill_ready),
      .m_data (m_fill_data)
  );

endmodule
