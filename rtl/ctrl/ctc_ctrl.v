`include "ctc_defs.vh"

module ctc_ctrl #(
    parameter NUM_L1    = `CTC_NUM_L1,
    parameter NUM_SLICE = `CTC_NUM_SLICE,
    parameter NUM_CTX   = `CTC_NUM_CTX
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   enable,
    // configuration port
    input  wire                                   s_axil_awvalid,
    output wire                                   s_axil_awready,
    input  wire [           `CTC_AXIL_ADDR_W-1:0] s_axil_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    // protection is ignored
    input  wire [                            2:0] s_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                                   s_axil_wvalid,
    output wire                                   s_axil_wready,
    input  wire [           `CTC_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                            3:0] s_axil_wstrb,
    output wire                                   s_axil_bvalid,
    input  wire                                   s_axil_bready,
    output wire [                            1:0] s_axil_bresp,
    input  wire                                   s_axil_arvalid,
    output wire                                   s_axil_arready,
    input  wire [           `CTC_AXIL_ADDR_W-1:0] s_axil_araddr,
    // verilator lint_off UNUSEDSIGNAL
    // protection is ignored
    input  wire [                            2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    output wire                                   s_axil_rvalid,
    input  wire                                   s_axil_rready,
    output wire [           `CTC_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                            1:0] s_axil_rresp,
    // descriptor table
    output wire                                   m_dwr_valid,
    input  wire                                   m_dwr_ready,
    output wire [                `CTC_SLOT_W-1:0] m_dwr_slot,
    output wire [                            2:0] m_dwr_word,
    output wire [                           31:0] m_dwr_data,
    output wire [                            3:0] m_dwr_strb,
    input  wire                                   s_dwr_done,
    input  wire                                   s_dwr_error,
    output wire                                   m_drd_valid,
    input  wire                                   m_drd_ready,
    output wire [                `CTC_SLOT_W-1:0] m_drd_slot,
    output wire [                            2:0] m_drd_word,
    input  wire                                   s_drd_done,
    input  wire [                           31:0] s_drd_data,
    input  wire                                   commit_held,
    // configuration outputs
    output wire [           `CTC_PART_MODE_W-1:0] cfg_part_mode,
    output wire [                 `CTC_CTX_W-1:0] cfg_stereo_a,
    output wire [                 `CTC_CTX_W-1:0] cfg_stereo_b,
    output wire [    NUM_CTX*`CTC_WAY_MASK_W-1:0] cfg_way_mask,
    output wire [      NUM_CTX*`CTC_WEIGHT_W-1:0] cfg_weight,
    output wire [       NUM_CTX*`CTC_QUOTA_W-1:0] cfg_quota,
    output wire [       NUM_CTX*`CTC_QUOTA_W-1:0] cfg_floor,
    output wire [     NUM_CTX*`CTC_TB_RATE_W-1:0] cfg_tb_rate,
    output wire [    NUM_CTX*`CTC_TB_DEPTH_W-1:0] cfg_tb_depth,
    output wire [            `CTC_BEAT_CAP_W-1:0] cfg_beat_cap,
    output wire [                            8:0] cfg_scrub_rate,
    // address translation
    output wire [                    NUM_CTX-1:0] cfg_xlate_enable,
    output wire [  NUM_CTX*`CTC_XLATE_BASE_W-1:0] cfg_xlate_base,
    output wire                                   xlate_inval_valid,
    output wire [                    NUM_CTX-1:0] xlate_inval_mask,
    input  wire [                  NUM_SLICE-1:0] xlate_inval_done,
    input  wire [                  NUM_SLICE-1:0] xlate_fault_valid,
    input  wire [       NUM_SLICE*`CTC_CTX_W-1:0] xlate_fault_ctx,
    input  wire [NUM_SLICE*`CTC_XLATE_PAGE_W-1:0] xlate_fault_page,
    input  wire [NUM_SLICE*`CTC_XLATE_KIND_W-1:0] xlate_fault_kind,
    input  wire [                  NUM_SLICE-1:0] xlate_walk_valid,
    input  wire [       NUM_SLICE*`CTC_CTX_W-1:0] xlate_walk_ctx,
    // statistics events
    input  wire [                     NUM_L1-1:0] l1_stat_valid,
    input  wire [          NUM_L1*`CTC_CTX_W-1:0] l1_stat_ctx,
    input  wire [                   NUM_L1*3-1:0] l1_stat_hits,
    input  wire [                   NUM_L1*3-1:0] l1_stat_misses,
    input  wire [                  NUM_SLICE-1:0] l2_stat_hit,
    input  wire [                  NUM_SLICE-1:0] l2_stat_miss,
    input  wire [       NUM_SLICE*`CTC_CTX_W-1:0] l2_stat_ctx,
    input  wire [                  NUM_SLICE-1:0] fill_stat_beat,
    input  wire [       NUM_SLICE*`CTC_CTX_W-1:0] fill_stat_ctx,
    input  wire [          NUM_SLICE*NUM_CTX-1:0] ctx_blocked,
    input  wire [                 `CTC_ERR_W-1:0] err_event,
    output wire                                   irq
);

  localparam ADDR_W = `CTC_AXIL_ADDR_W;
  localparam DATA_W = `CTC_AXIL_DATA_W;
  localparam SLOT_W = `CTC_SLOT_W;
  localparam CTX_W = `CTC_CTX_W;
  localparam PAGE_W = `CTC_XLATE_PAGE_W;
  localparam KIND_W = `CTC_XLATE_KIND_W;
  localparam [ADDR_W-10:0] STATS_PAGE = 7'h08;

  // channel queues
  wire write_open = enable && !commit_held;
  wire aw_queue_ready;
  wire w_queue_ready;
  wire ar_queue_ready;
  wire aw_head_valid;
  wire w_head_valid;
  wire ar_head_valid;
  wire [ADDR_W-1:0] aw_head_addr;
  wire [DATA_W-1:0] w_head_data;
  wire [3:0] w_head_strb;
  wire [ADDR_W-1:0] ar_head_addr;
  wire write_go;
  wire read_go;
  // queue occupancy is visible through ready and valid alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] aw_queue_count;
  wire [1:0] w_queue_count;
  wire [1:0] ar_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_axil_awready = aw_queue_ready && write_open;
  assign s_axil_wready  = w_queue_ready && write_open;
  assign s_axil_arready = ar_queue_ready && enable;

  ctc_fifo #(
      .WIDTH  (ADDR_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_aw_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_axil_awvalid && s_axil_awready),
      .s_ready(aw_queue_ready),
      .s_data (s_axil_awaddr),
      .m_valid(aw_head_valid),
      .m_ready(write_go),
      .m_data (aw_head_addr),
      .count  (aw_queue_count)
  );

  ctc_fifo #(
      .WIDTH  (DATA_W + 4),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_w_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_axil_wvalid && s_axil_wready),
      .s_ready(w_queue_ready),
      .s_data ({s_axil_wstrb, s_axil_wdata}),
      .m_valid(w_head_valid),
      .m_ready(write_go),
      .m_data ({w_head_strb, w_head_data}),
      .count  (w_queue_count)
  );

  ctc_fifo #(
      .WIDTH  (ADDR_W),
      .DEPTH  (2),
      .COUNT_W(2)
  ) u_ar_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_axil_arvalid && s_axil_arready),
      .s_ready(ar_queue_ready),
      .s_data (s_axil_araddr),
      .m_valid(ar_head_valid),
      .m_ready(read_go),
      .m_data (ar_head_addr),
      .count  (ar_queue_count)
  );

  // write engine
  reg bvalid_reg;
  reg [1:0] bresp_reg;
  reg dwr_busy_reg;
  reg dwr_valid_reg;
  reg [SLOT_W-1:0] dwr_slot_reg;
  reg [2:0] dwr_word_reg;
  reg [31:0] dwr_data_reg;
  reg [3:0] dwr_strb_reg;
  reg inval_busy_reg;
  reg inval_valid_reg;
  reg [NUM_CTX-1:0] inval_mask_reg;
  reg [NUM_SLICE-1:0] inval_wait_reg;

  wire b_free = !bvalid_reg || s_axil_bready;
  wire write_desc = aw_head_addr[ADDR_W-1];
  assign write_go = aw_head_valid && w_head_valid && b_free && !dwr_busy_reg && !inval_busy_reg;
  wire reg_write = write_go && !write_desc;
  wire desc_write = write_go && write_desc;
  wire reg_write_error;

  // a write that invalidates translations answers once every slice is done with it
  wire [NUM_CTX-1:0] reg_inval_mask;
  wire inval_write = reg_write && (reg_inval_mask != {NUM_CTX{1'b0}});
  wire [NUM_SLICE-1:0] inval_wait_next = inval_wait_reg & ~xlate_inval_done;
  wire inval_complete = inval_busy_reg && (inval_wait_next == {NUM_SLICE{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid_reg    <= 1'b0;
      bresp_reg     <= `CTC_AXI_RESP_OKAY;
      dwr_busy_reg  <= 1'b0;
      dwr_valid_reg <= 1'b0;
    end else begin
      if (reg_write && !inval_write) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= reg_write_error ? `CTC_AXI_RESP_SLVERR : `CTC_AXI_RESP_OKAY;
      end else if (inval_complete) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= `CTC_AXI_RESP_OKAY;
      end else if (s_dwr_done) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= s_dwr_error ? `CTC_AXI_RESP_SLVERR : `CTC_AXI_RESP_OKAY;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end

      if (desc_write) begin
        dwr_busy_reg  <= 1'b1;
        dwr_valid_reg <= 1'b1;
      end else begin
        if (m_dwr_ready) begin
          dwr_valid_reg <= 1'b0;
        end
        if (s_dwr_done) begin
          dwr_busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inval_busy_reg  <= 1'b0;
      inval_valid_reg <= 1'b0;
      inval_wait_reg  <= {NUM_SLICE{1'b0}};
    end else begin
      inval_valid_reg <= inval_write;
      if (inval_write) begin
        inval_busy_reg <= 1'b1;
        inval_wait_reg <= {NUM_SLICE{1'b1}};
      end else begin
        if (inval_complete) begin
          inval_busy_reg <= 1'b0;
        end
        inval_wait_reg <= inval_wait_next;
      end
    end
  end

  always @(posedge clk) begin
    if (inval_write) begin
      inval_mask_reg <= reg_inval_mask;
    end
  end

  always @(posedge clk) begin
    if (desc_write) begin
      dwr_slot_reg <= aw_head_addr[ADDR_W-2:5];
      dwr_word_reg <= aw_head_addr[4:2];
      dwr_data_reg <= w_head_data;
      dwr_strb_reg <= w_head_strb;
    end
  end

  // read engine
  reg rvalid_reg;
  reg [1:0] rresp_reg;
  reg [DATA_W-1:0] rdata_reg;
  reg drd_busy_reg;
  reg drd_valid_reg;
  reg [SLOT_W-1:0] drd_slot_reg;
  reg [2:0] drd_word_reg;

  wire r_free = !rvalid_reg || s_axil_rready;
  wire read_desc = ar_head_addr[ADDR_W-1];
  wire read_stats = (ar_head_addr[ADDR_W-1:9] == STATS_PAGE);
  assign read_go = ar_head_valid && r_free && !drd_busy_reg;
  wire reg_read = read_go && !read_desc;
  wire desc_read = read_go && read_desc;

  wire [DATA_W-1:0] regs_read_data;
  wire regs_read_error;
  wire [DATA_W-1:0] stats_read_data;
  wire stats_read_error;
  wire reg_read_error = read_stats ? stats_read_error : regs_read_error;
  wire [DATA_W-1:0] reg_read_data = read_stats ? stats_read_data : regs_read_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg    <= 1'b0;
      rresp_reg     <= `CTC_AXI_RESP_OKAY;
      drd_busy_reg  <= 1'b0;
      drd_valid_reg <= 1'b0;
    end else begin
      if (reg_read) begin
        rvalid_reg <= 1'b1;
        rresp_reg  <= reg_read_error ? `CTC_AXI_RESP_SLVERR : `CTC_AXI_RESP_OKAY;
      end else if (s_drd_done) begin
        rvalid_reg <= 1'b1;
        rresp_reg  <= `CTC_AXI_RESP_OKAY;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end

      if (desc_read) begin
        drd_busy_reg  <= 1'b1;
        drd_valid_reg <= 1'b1;
      end else begin
        if (m_drd_ready) begin
          drd_valid_reg <= 1'b0;
        end
        if (s_drd_done) begin
          drd_busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (reg_read) begin
      rdata_reg <= reg_read_error ? {DATA_W{1'b0}} : reg_read_data;
    end else if (s_drd_done) begin
      rdata_reg <= s_drd_data;
    end
    if (desc_read) begin
      drd_slot_reg <= ar_head_addr[ADDR_W-2:5];
      drd_word_reg <= ar_head_addr[4:2];
    end
  end

  // translation faults, the lowest slice of a clock is recorded
  reg fault_valid_reg;
  reg [CTX_W-1:0] fault_ctx_reg;
  reg [PAGE_W-1:0] fault_page_reg;
  reg [KIND_W-1:0] fault_kind_reg;
  reg [CTX_W-1:0] fault_pick_ctx;
  reg [PAGE_W-1:0] fault_pick_page;
  reg [KIND_W-1:0] fault_pick_kind;
  integer p;

  always @(*) begin
    fault_pick_ctx  = {CTX_W{1'b0}};
    fault_pick_page = {PAGE_W{1'b0}};
    fault_pick_kind = {KIND_W{1'b0}};
    for (p = NUM_SLICE - 1; p >= 0; p = p - 1) begin
      if (xlate_fault_valid[p]) begin
        fault_pick_ctx  = xlate_fault_ctx[p*CTX_W+:CTX_W];
        fault_pick_page = xlate_fault_page[p*PAGE_W+:PAGE_W];
        fault_pick_kind = xlate_fault_kind[p*KIND_W+:KIND_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_reg <= 1'b0;
    end else begin
      fault_valid_reg <= |xlate_fault_valid;
    end
    fault_ctx_reg  <= fault_pick_ctx;
    fault_page_reg <= fault_pick_page;
    fault_kind_reg <= fault_pick_kind;
  end

  // every slverr sets err_status.config
  wire config_error = (reg_write && reg_write_error) || (reg_read && reg_read_error) ||
      (s_dwr_done && s_dwr_error);
  wire stats_clear;

  ctc_ctrl_regs #(
      .NUM_CTX(NUM_CTX)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .commit_held     (commit_held),
      .err_event       (err_event),
      .config_error    (config_error),
      .fault_valid     (fault_valid_reg),
      .fault_ctx       (fault_ctx_reg),
      .fault_page      (fault_page_reg),
      .fault_kind      (fault_kind_reg),
      .write_valid     (reg_write),
      .write_addr      (aw_head_addr),
      .write_data      (w_head_data),
      .write_strb      (w_head_strb),
      .write_error     (reg_write_error),
      .write_inval_mask(reg_inval_mask),
      .read_addr       (ar_head_addr),
      .read_data       (regs_read_data),
      .read_error      (regs_read_error),
      .stats_clear     (stats_clear),
      .irq             (irq),
      .cfg_part_mode   (cfg_part_mode),
      .cfg_stereo_a    (cfg_stereo_a),
      .cfg_stereo_b    (cfg_stereo_b),
      .cfg_way_mask    (cfg_way_mask),
      .cfg_weight      (cfg_weight),
      .cfg_quota       (cfg_quota),
      .cfg_floor       (cfg_floor),
      .cfg_tb_rate     (cfg_tb_rate),
      .cfg_tb_depth    (cfg_tb_depth),
      .cfg_beat_cap    (cfg_beat_cap),
      .cfg_scrub_rate  (cfg_scrub_rate),
      .cfg_xlate_enable(cfg_xlate_enable),
      .cfg_xlate_base  (cfg_xlate_base)
  );

  ctc_ctrl_stats #(
      .NUM_L1   (NUM_L1),
      .NUM_SLICE(NUM_SLICE),
      .NUM_CTX  (NUM_CTX)
  ) u_stats (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (stats_clear),
      .l1_stat_valid    (l1_stat_valid),
      .l1_stat_ctx      (l1_stat_ctx),
      .l1_stat_hits     (l1_stat_hits),
      .l1_stat_misses   (l1_stat_misses),
      .l2_stat_hit      (l2_stat_hit),
      .l2_stat_miss     (l2_stat_miss),
      .l2_stat_ctx      (l2_stat_ctx),
      .fill_stat_beat   (fill_stat_beat),
      .fill_stat_ctx    (fill_stat_ctx),
      .ctx_blocked      (ctx_blocked),
      .xlate_walk_valid (xlate_walk_valid),
      .xlate_walk_ctx   (xlate_walk_ctx),
      .xlate_fault_valid(xlate_fault_valid),
      .xlate_fault_ctx  (xlate_fault_ctx),
      .read_valid       (reg_read && read_stats),
      .read_addr        (ar_head_addr[8:0]),
      .read_data        (stats_read_data),
      .read_error       (stats_read_error)
  );

  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp  = bresp_reg;
  assign s_axil_rvalid = rvalid_reg;
  assign s_axil_rresp  = rresp_reg;
  assign s_axil_rdata  = rdata_reg;
  assign m_dwr_valid   = dwr_valid_reg;
  assign m_dwr_slot    = dwr_slot_reg;
  assign m_dwr_word    = dwr_word_reg;
  assign m_dwr_data    = dwr_data_reg;
  assign m_dwr_strb    = dwr_strb_reg;
  assign m_drd_valid   = drd_valid_reg;
  assign m_drd_slot    = drd_slot_reg;
  assign m_drd_word    = drd_word_reg;
  assign xlate_inval_valid = inval_valid_reg;
  assign xlate_inval_mask = inval_mask_reg;

endmodule
