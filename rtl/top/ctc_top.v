`include "ctc_defs.vh"

module ctc_top #(
    parameter NUM_L1    = `CTC_NUM_L1,
    parameter NUM_SLICE = `CTC_NUM_SLICE,
    parameter NUM_CTX   = `CTC_NUM_CTX
) (
    input wire clk,
    input wire rst_n,

    // texture requests
    input  wire [                        NUM_L1-1:0] s_tex_req_valid,
    output wire [                        NUM_L1-1:0] s_tex_req_ready,
    input  wire [            NUM_L1*`CTC_SLOT_W-1:0] s_tex_req_slot,
    input  wire [             NUM_L1*`CTC_LANES-1:0] s_tex_req_lane_valid,
    input  wire [NUM_L1*`CTC_LANES*`CTC_COORD_W-1:0] s_tex_req_x,
    input  wire [NUM_L1*`CTC_LANES*`CTC_COORD_W-1:0] s_tex_req_y,

    // texture responses
    output wire [                         NUM_L1-1:0] m_tex_rsp_valid,
    input  wire [                         NUM_L1-1:0] m_tex_rsp_ready,
    output wire [              NUM_L1*`CTC_LANES-1:0] m_tex_rsp_lane_valid,
    output wire [              NUM_L1*`CTC_LANES-1:0] m_tex_rsp_lane_error,
    output wire [NUM_L1*`CTC_LANES*`CTC_SECTOR_W-1:0] m_tex_rsp_data,

    // configuration
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`CTC_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [`CTC_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`CTC_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [`CTC_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,

    // memory
    output wire [                NUM_SLICE-1:0] m_axi_arvalid,
    input  wire [                NUM_SLICE-1:0] m_axi_arready,
    output wire [  NUM_SLICE*`CTC_AXI_ID_W-1:0] m_axi_arid,
    output wire [    NUM_SLICE*`CTC_ADDR_W-1:0] m_axi_araddr,
    output wire [ NUM_SLICE*`CTC_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [              NUM_SLICE*3-1:0] m_axi_arsize,
    output wire [              NUM_SLICE*2-1:0] m_axi_arburst,
    output wire [              NUM_SLICE*4-1:0] m_axi_arcache,
    output wire [              NUM_SLICE*3-1:0] m_axi_arprot,
    input  wire [                NUM_SLICE-1:0] m_axi_rvalid,
    output wire [                NUM_SLICE-1:0] m_axi_rready,
    input  wire [  NUM_SLICE*`CTC_AXI_ID_W-1:0] m_axi_rid,
    input  wire [NUM_SLICE*`CTC_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [              NUM_SLICE*2-1:0] m_axi_rresp,
    input  wire [                NUM_SLICE-1:0] m_axi_rlast,

    output wire irq
);

  localparam LANE_COORD_W = `CTC_LANES * `CTC_COORD_W;
  localparam LANE_DATA_W = `CTC_LANES * `CTC_SECTOR_W;

  // initialization
  wire [NUM_L1-1:0] l1_init_done;
  wire [NUM_SLICE-1:0] slice_init_done;
  wire desc_init_done;
  wire scrub_init_done;
  reg enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= (&l1_init_done) & (&slice_init_done) & desc_init_done & scrub_init_done;
    end
  end

  // configuration
  wire [`CTC_PART_MODE_W-1:0] cfg_part_mode;
  wire [`CTC_CTX_W-1:0] cfg_stereo_a;
  wire [`CTC_CTX_W-1:0] cfg_stereo_b;
  wire [NUM_CTX*`CTC_WAY_MASK_W-1:0] cfg_way_mask;
  wire [NUM_CTX*`CTC_WEIGHT_W-1:0] cfg_weight;
  wire [NUM_CTX*`CTC_QUOTA_W-1:0] cfg_quota;
  wire [NUM_CTX*`CTC_QUOTA_W-1:0] cfg_floor;
  wire [NUM_CTX*`CTC_TB_RATE_W-1:0] cfg_tb_rate;
  wire [NUM_CTX*`CTC_TB_DEPTH_W-1:0] cfg_tb_depth;
  wire [`CTC_BEAT_CAP_W-1:0] cfg_beat_cap;
  wire [8:0] cfg_scrub_rate;

  // descriptor access
  wire dwr_valid;
  wire dwr_ready;
  wire [`CTC_SLOT_W-1:0] dwr_slot;
  wire [2:0] dwr_word;
  wire [31:0] dwr_data;
  wire [3:0] dwr_strb;
  wire dwr_done;
  wire dwr_error;
  wire drd_valid;
  wire drd_ready;
  wire [`CTC_SLOT_W-1:0] drd_slot;
  wire [2:0] drd_word;
  wire drd_done;
  wire [31:0] drd_data;
  wire commit_held;

  // version write check and commit
  wire pending_valid;
  wire [`CTC_SLOT_W-1:0] pending_slot;
  wire [`CTC_VER_W-1:0] pending_version;
  wire commit_hold;
  wire commit_done;
  wire [`CTC_SLOT_W-1:0] commit_slot;
  wire [`CTC_VER_W-1:0] commit_version;

  // scrubber sweep
  wire epoch;
  wire [NUM_L1*2-1:0] l1_epoch_pending;
  wire [NUM_L1-1:0] l1_sweep_valid;
  wire [`CTC_L1_LINE_IDX_W-1:0] l1_sweep_line;
  wire [NUM_L1-1:0] l1_sweep_rsp_valid;
  wire [NUM_L1-1:0] l1_sweep_rsp_tag_valid;
  wire [NUM_L1*`CTC_SLOT_W-1:0] l1_sweep_rsp_slot;
  wire [NUM_L1*`CTC_VER_W-1:0] l1_sweep_rsp_version;
  wire [NUM_L1-1:0] l1_inv_valid;
  wire [`CTC_L1_LINE_IDX_W-1:0] l1_inv_line;
  wire [`CTC_SLOT_W-1:0] l1_inv_slot;
  wire [`CTC_VER_W-1:0] l1_inv_version;
  wire [NUM_SLICE-1:0] slice_sweep_valid;
  wire [NUM_SLICE-1:0] slice_sweep_ready;
  wire [`CTC_SWEEP_INDEX_W-1:0] slice_sweep_index;

  // descriptor broadcast and refill
  wire bcast_valid;
  wire [`CTC_SLOT_W-1:0] bcast_slot;
  wire [`CTC_DESC_W-1:0] bcast_desc;
  wire l1_bcast_valid;
  wire [`CTC_SLOT_W-1:0] l1_bcast_slot;
  wire [`CTC_DESC_W-1:0] l1_bcast_desc;
  wire [`CTC_DESC_W-1:0] l1_bcast_old_desc;
  wire [NUM_L1-1:0] refill_valid;
  wire [NUM_L1-1:0] refill_ready;
  wire [NUM_L1*`CTC_SLOT_W-1:0] refill_slot;
  wire [NUM_L1-1:0] refill_rsp_valid;
  wire [`CTC_SLOT_W-1:0] refill_rsp_slot;
  wire [`CTC_DESC_W-1:0] refill_rsp_desc;

  // l1 to crossbar
  wire [NUM_L1-1:0] l1_req_valid;
  wire [NUM_L1-1:0] l1_req_ready;
  wire [NUM_L1*`CTC_REQ_W-1:0] l1_req_data;
  wire [NUM_L1-1:0] l1_fill_valid;
  wire [NUM_L1-1:0] l1_fill_ready;
  wire [NUM_L1*`CTC_FILL_W-1:0] l1_fill_data;

  // crossbar to slices
  wire [NUM_SLICE-1:0] slice_req_valid;
  wire [NUM_SLICE-1:0] slice_req_ready;
  wire [NUM_SLICE*`CTC_REQ_W-1:0] slice_req_data;
  wire [NUM_SLICE*NUM_CTX-1:0] slice_ctx_blocked;
  wire [NUM_SLICE-1:0] slice_fill_valid;
  wire [NUM_SLICE-1:0] slice_fill_ready;
  wire [NUM_SLICE*`CTC_FILL_W-1:0] slice_fill_data;

  // statistics and errors
  wire [NUM_L1-1:0] l1_stat_valid;
  wire [NUM_L1*`CTC_CTX_W-1:0] l1_stat_ctx;
  wire [NUM_L1*3-1:0] l1_stat_hits;
  wire [NUM_L1*3-1:0] l1_stat_misses;
  wire [NUM_L1-1:0] l1_err_slot_disabled;
  wire [NUM_L1-1:0] l1_err_bad_format;
  wire [NUM_SLICE-1:0] l2_stat_hit;
  wire [NUM_SLICE-1:0] l2_stat_miss;
  wire [NUM_SLICE*`CTC_CTX_W-1:0] l2_stat_ctx;
  wire [NUM_SLICE-1:0] fill_stat_beat;
  wire [NUM_SLICE*`CTC_CTX_W-1:0] fill_stat_ctx;
  wire [NUM_SLICE-1:0] slice_err_decode;
  wire [NUM_SLICE-1:0] slice_err_read;
  wire [NUM_SLICE-1:0] slice_err_meta_read;
  wire [`CTC_ERR_W-1:0] err_event;

  // address translation
  wire [NUM_CTX-1:0] cfg_xlate_enable;
  wire [NUM_CTX*`CTC_XLATE_BASE_W-1:0] cfg_xlate_base;
  wire xlate_inval_valid;
  wire [NUM_CTX-1:0] xlate_inval_mask;
  wire [NUM_SLICE-1:0] xlate_inval_done;
  wire [NUM_SLICE-1:0] xlate_walk_valid;
  wire [NUM_SLICE*`CTC_CTX_W-1:0] xlate_walk_ctx;
  wire [NUM_SLICE-1:0] xlate_fault_valid;
  wire [NUM_SLICE*`CTC_CTX_W-1:0] xlate_fault_ctx;
  wire [NUM_SLICE*`CTC_XLATE_PAGE_W-1:0] xlate_fault_page;
  wire [NUM_SLICE*`CTC_XLATE_KIND_W-1:0] xlate_fault_kind;

  assign err_event[`CTC_ERR_SLOT_DISABLED] = |l1_err_slot_disabled;
  assign err_event[`CTC_ERR_BAD_FORMAT] = |l1_err_bad_format;
  assign err_event[`CTC_ERR_DECODE] = |slice_err_decode;
  assign err_event[`CTC_ERR_READ] = |slice_err_read;
  assign err_event[`CTC_ERR_META_READ] = |slice_err_meta_read;
  assign err_event[`CTC_ERR_CONFIG] = 1'b0;
  assign err_event[`CTC_ERR_XLATE] = 1'b0;

  // control block
  ctc_ctrl #(
      .NUM_L1(NUM_L1),
      .NUM_SLICE(NUM_SLICE),
      .NUM_CTX(NUM_CTX)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable_reg),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_dwr_valid(dwr_valid),
      .m_dwr_ready(dwr_ready),
      .m_dwr_slot(dwr_slot),
      .m_dwr_word(dwr_word),
      .m_dwr_data(dwr_data),
      .m_dwr_strb(dwr_strb),
      .s_dwr_done(dwr_done),
      .s_dwr_error(dwr_error),
      .m_drd_valid(drd_valid),
      .m_drd_ready(drd_ready),
      .m_drd_slot(drd_slot),
      .m_drd_word(drd_word),
      .s_drd_done(drd_done),
      .s_drd_data(drd_data),
      .commit_held(commit_held),
      .cfg_part_mode(cfg_part_mode),
      .cfg_stereo_a(cfg_stereo_a),
      .cfg_stereo_b(cfg_stereo_b),
      .cfg_way_mask(cfg_way_mask),
      .cfg_weight(cfg_weight),
      .cfg_quota(cfg_quota),
      .cfg_floor(cfg_floor),
      .cfg_tb_rate(cfg_tb_rate),
      .cfg_tb_depth(cfg_tb_depth),
      .cfg_beat_cap(cfg_beat_cap),
      .cfg_scrub_rate(cfg_scrub_rate),
      .cfg_xlate_enable(cfg_xlate_enable),
      .cfg_xlate_base(cfg_xlate_base),
      .xlate_inval_valid(xlate_inval_valid),
      .xlate_inval_mask(xlate_inval_mask),
      .xlate_inval_done(xlate_inval_done),
      .xlate_fault_valid(xlate_fault_valid),
      .xlate_fault_ctx(xlate_fault_ctx),
      .xlate_fault_page(xlate_fault_page),
      .xlate_fault_kind(xlate_fault_kind),
      .xlate_walk_valid(xlate_walk_valid),
      .xlate_walk_ctx(xlate_walk_ctx),
      .l1_stat_valid(l1_stat_valid),
      .l1_stat_ctx(l1_stat_ctx),
      .l1_stat_hits(l1_stat_hits),
      .l1_stat_misses(l1_stat_misses),
      .l2_stat_hit(l2_stat_hit),
      .l2_stat_miss(l2_stat_miss),
      .l2_stat_ctx(l2_stat_ctx),
      .fill_stat_beat(fill_stat_beat),
      .fill_stat_ctx(fill_stat_ctx),
      .ctx_blocked(slice_ctx_blocked),
      .err_event(err_event),
      .irq(irq)
  );

  // descriptor table
  ctc_desc_table #(
      .NUM_L1(NUM_L1)
  ) u_desc_table (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(desc_init_done),
      .s_dwr_valid(dwr_valid),
      .s_dwr_ready(dwr_ready),
      .s_dwr_slot(dwr_slot),
      .s_dwr_word(dwr_word),
      .s_dwr_data(dwr_data),
      .s_dwr_strb(dwr_strb),
      .m_dwr_done(dwr_done),
      .m_dwr_error(dwr_error),
      .s_drd_valid(drd_valid),
      .s_drd_ready(drd_ready),
      .s_drd_slot(drd_slot),
      .s_drd_word(drd_word),
      .m_drd_done(drd_done),
      .m_drd_data(drd_data),
      .pending_valid(pending_valid),
      .pending_slot(pending_slot),
      .pending_version(pending_version),
      .commit_hold(commit_hold),
      .commit_held(commit_held),
      .commit_done(commit_done),
      .commit_slot(commit_slot),
      .commit_version(commit_version),
      .m_bcast_valid(bcast_valid),
      .m_bcast_slot(bcast_slot),
      .m_bcast_desc(bcast_desc),
      .m_l1_bcast_valid(l1_bcast_valid),
      .m_l1_bcast_slot(l1_bcast_slot),
      .m_l1_bcast_desc(l1_bcast_desc),
      .m_l1_bcast_old_desc(l1_bcast_old_desc),
      .s_refill_valid(refill_valid),
      .s_refill_ready(refill_ready),
      .s_refill_slot(refill_slot),
      .m_refill_rsp_valid(refill_rsp_valid),
      .m_refill_rsp_slot(refill_rsp_slot),
      .m_refill_rsp_desc(refill_rsp_desc)
  );

  // version scrubber
  ctc_scrubber #(
      .NUM_L1(NUM_L1),
      .NUM_SLICE(NUM_SLICE)
  ) u_scrubber (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable_reg),
      .init_done(scrub_init_done),
      .cfg_scrub_rate(cfg_scrub_rate),
      .pending_valid(pending_valid),
      .pending_slot(pending_slot),
      .pending_version(pending_version),
      .commit_hold(commit_hold),
      .commit_done(commit_done),
      .commit_slot(commit_slot),
      .commit_version(commit_version),
      .epoch(epoch),
      .epoch_pending(l1_epoch_pending),
      .m_l1_sweep_valid(l1_sweep_valid),
      .m_l1_sweep_line(l1_sweep_line),
      .s_l1_sweep_rsp_valid(l1_sweep_rsp_valid),
      .s_l1_sweep_rsp_tag_valid(l1_sweep_rsp_tag_valid),
      .s_l1_sweep_rsp_slot(l1_sweep_rsp_slot),
      .s_l1_sweep_rsp_version(l1_sweep_rsp_version),
      .m_l1_inv_valid(l1_inv_valid),
      .m_l1_inv_line(l1_inv_line),
      .m_l1_inv_slot(l1_inv_slot),
      .m_l1_inv_version(l1_inv_version),
      .m_slice_sweep_valid(slice_sweep_valid),
      .s_slice_sweep_ready(slice_sweep_ready),
      .m_slice_sweep_index(slice_sweep_index)
  );

  // l1 caches
  genvar k;
  generate
    for (k = 0; k < NUM_L1; k = k + 1) begin : g_l1
      localparam [`CTC_L1_ID_W-1:0] L1_NUMBER = k;

      ctc_l1 u_l1 (
          .clk(clk),
          .rst_n(rst_n),
          .l1_id(L1_NUMBER),
          .enable(enable_reg),
          .init_done(l1_init_done[k]),
          .s_tex_req_valid(s_tex_req_valid[k]),
          .s_tex_req_ready(s_tex_req_ready[k]),
          .s_tex_req_slot(s_tex_req_slot[k*`CTC_SLOT_W+:`CTC_SLOT_W]),
          .s_tex_req_lane_valid(s_tex_req_lane_valid[k*`CTC_LANES+:`CTC_LANES]),
          .s_tex_req_x(s_tex_req_x[k*LANE_COORD_W+:LANE_COORD_W]),
          .s_tex_req_y(s_tex_req_y[k*LANE_COORD_W+:LANE_COORD_W]),
          .m_tex_rsp_valid(m_tex_rsp_valid[k]),
          .m_tex_rsp_ready(m_tex_rsp_ready[k]),
          .m_tex_rsp_lane_valid(m_tex_rsp_lane_valid[k*`CTC_LANES+:`CTC_LANES]),
          .m_tex_rsp_lane_error(m_tex_rsp_lane_error[k*`CTC_LANES+:`CTC_LANES]),
          .m_tex_rsp_data(m_tex_rsp_data[k*LANE_DATA_W+:LANE_DATA_W]),
          .bcast_valid(l1_bcast_valid),
          .bcast_slot(l1_bcast_slot),
          .bcast_desc(l1_bcast_desc),
          .bcast_old_desc(l1_bcast_old_desc),
          .m_refill_valid(refill_valid[k]),
          .m_refill_ready(refill_ready[k]),
          .m_refill_slot(refill_slot[k*`CTC_SLOT_W+:`CTC_SLOT_W]),
          .s_refill_rsp_valid(refill_rsp_valid[k]),
          .s_refill_rsp_slot(refill_rsp_slot),
          .s_refill_rsp_desc(refill_rsp_desc),
          .m_req_valid(l1_req_valid[k]),
          .m_req_ready(l1_req_ready[k]),
          .m_req_data(l1_req_data[k*`CTC_REQ_W+:`CTC_REQ_W]),
          .s_fill_valid(l1_fill_valid[k]),
          .s_fill_ready(l1_fill_ready[k]),
          .s_fill_data(l1_fill_data[k*`CTC_FILL_W+:`CTC_FILL_W]),
          .epoch(epoch),
          .epoch_pending(l1_epoch_pending[k*2+:2]),
          .sweep_valid(l1_sweep_valid[k]),
          .sweep_line(l1_sweep_line),
          .sweep_rsp_valid(l1_sweep_rsp_valid[k]),
          .sweep_rsp_tag_valid(l1_sweep_rsp_tag_valid[k]),
          .sweep_rsp_slot(l1_sweep_rsp_slot[k*`CTC_SLOT_W+:`CTC_SLOT_W]),
          .sweep_rsp_version(l1_sweep_rsp_version[k*`CTC_VER_W+:`CTC_VER_W]),
          .inv_valid(l1_inv_valid[k]),
          .inv_line(l1_inv_line),
          .inv_slot(l1_inv_slot),
          .inv_version(l1_inv_version),
          .stat_valid(l1_stat_valid[k]),
          .stat_ctx(l1_stat_ctx[k*`CTC_CTX_W+:`CTC_CTX_W]),
          .stat_hits(l1_stat_hits[k*3+:3]),
          .stat_misses(l1_stat_misses[k*3+:3]),
          .err_slot_disabled(l1_err_slot_disabled[k]),
          .err_bad_format(l1_err_bad_format[k])
      );
    end
  endgenerate

  // crossbar
  ctc_xbar #(
      .NUM_L1(NUM_L1),
      .NUM_SLICE(NUM_SLICE),
      .NUM_CTX(NUM_CTX)
  ) u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_weight(cfg_weight),
      .s_req_valid(l1_req_valid),
      .s_req_ready(l1_req_ready),
      .s_req_data(l1_req_data),
      .m_req_valid(slice_req_valid),
      .m_req_ready(slice_req_ready),
      .m_req_data(slice_req_data),
      .s_ctx_blocked(slice_ctx_blocked),
      .s_fill_valid(slice_fill_valid),
      .s_fill_ready(slice_fill_ready),
      .s_fill_data(slice_fill_data),
      .m_fill_valid(l1_fill_valid),
      .m_fill_ready(l1_fill_ready),
      .m_fill_data(l1_fill_data)
  );

  // l2 slices
  genvar p;
  generate
    for (p = 0; p < NUM_SLICE; p = p + 1) begin : g_slice
      ctc_l2_slice u_slice (
          .clk(clk),
          .rst_n(rst_n),
          .enable(enable_reg),
          .init_done(slice_init_done[p]),
          .cfg_part_mode(cfg_part_mode),
          .cfg_stereo_a(cfg_stereo_a),
          .cfg_stereo_b(cfg_stereo_b),
          .cfg_way_mask(cfg_way_mask),
          .cfg_weight(cfg_weight),
          .cfg_quota(cfg_quota),
          .cfg_floor(cfg_floor),
          .cfg_tb_rate(cfg_tb_rate),
          .cfg_tb_depth(cfg_tb_depth),
          .cfg_beat_cap(cfg_beat_cap),
          .cfg_xlate_enable(cfg_xlate_enable),
          .cfg_xlate_base(cfg_xlate_base),
          .xlate_inval_valid(xlate_inval_valid),
          .xlate_inval_mask(xlate_inval_mask),
          .xlate_inval_done(xlate_inval_done[p]),
          .bcast_valid(bcast_valid),
          .bcast_slot(bcast_slot),
          .bcast_desc(bcast_desc),
          .s_req_valid(slice_req_valid[p]),
          .s_req_ready(slice_req_ready[p]),
          .s_req_data(slice_req_data[p*`CTC_REQ_W+:`CTC_REQ_W]),
          .ctx_blocked(slice_ctx_blocked[p*NUM_CTX+:NUM_CTX]),
          .m_fill_valid(slice_fill_valid[p]),
          .m_fill_ready(slice_fill_ready[p]),
          .m_fill_data(slice_fill_data[p*`CTC_FILL_W+:`CTC_FILL_W]),
          .sweep_valid(slice_sweep_valid[p]),
          .sweep_ready(slice_sweep_ready[p]),
          .sweep_index(slice_sweep_index),
          .m_axi_arvalid(m_axi_arvalid[p]),
          .m_axi_arready(m_axi_arready[p]),
          .m_axi_arid(m_axi_arid[p*`CTC_AXI_ID_W+:`CTC_AXI_ID_W]),
          .m_axi_araddr(m_axi_araddr[p*`CTC_ADDR_W+:`CTC_ADDR_W]),
          .m_axi_arlen(m_axi_arlen[p*`CTC_AXI_LEN_W+:`CTC_AXI_LEN_W]),
          .m_axi_arsize(m_axi_arsize[p*3+:3]),
          .m_axi_arburst(m_axi_arburst[p*2+:2]),
          .m_axi_arcache(m_axi_arcache[p*4+:4]),
          .m_axi_arprot(m_axi_arprot[p*3+:3]),
          .m_axi_rvalid(m_axi_rvalid[p]),
          .m_axi_rready(m_axi_rready[p]),
          .m_axi_rid(m_axi_rid[p*`CTC_AXI_ID_W+:`CTC_AXI_ID_W]),
          .m_axi_rdata(m_axi_rdata[p*`CTC_AXI_DATA_W+:`CTC_AXI_DATA_W]),
          .m_axi_rresp(m_axi_rresp[p*2+:2]),
          .m_axi_rlast(m_axi_rlast[p]),
          .stat_hit(l2_stat_hit[p]),
          .stat_miss(l2_stat_miss[p]),
          .stat_ctx(l2_stat_ctx[p*`CTC_CTX_W+:`CTC_CTX_W]),
          .fill_stat_beat(fill_stat_beat[p]),
          .fill_stat_ctx(fill_stat_ctx[p*`CTC_CTX_W+:`CTC_CTX_W]),
          .err_decode(slice_err_decode[p]),
          .err_read(slice_err_read[p]),
          .err_meta_read(slice_err_meta_read[p]),
          .xlate_walk_valid(xlate_walk_valid[p]),
          .xlate_walk_ctx(xlate_walk_ctx[p*`CTC_CTX_W+:`CTC_CTX_W]),
          .xlate_fault_valid(xlate_fault_valid[p]),
          .xlate_fault_ctx(xlate_fault_ctx[p*`CTC_CTX_W+:`CTC_CTX_W]),
          .xlate_fault_page(xlate_fault_page[p*`CTC_XLATE_PAGE_W+:`CTC_XLATE_PAGE_W]),
          .xlate_fault_kind(xlate_fault_kind[p*`CTC_XLATE_KIND_W+:`CTC_XLATE_KIND_W])
      );
    end
  endgenerate

endmodule
