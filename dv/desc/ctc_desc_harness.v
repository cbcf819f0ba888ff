`include "ctc_defs.vh"

module ctc_desc_harness #(
    parameter NUM_L1    = `CTC_NUM_L1,
    parameter NUM_SLICE = `CTC_NUM_SLICE,
    parameter NUM_CTX   = `CTC_NUM_CTX
) (
    input  wire                               clk,
    input  wire                               rst_n,
    output wire                               enable,
    // configuration port
    input  wire                               s_axil_awvalid,
    output wire                               s_axil_awready,
    input  wire [       `CTC_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                               s_axil_wvalid,
    output wire                               s_axil_wready,
    input  wire [       `CTC_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                        3:0] s_axil_wstrb,
    output wire                               s_axil_bvalid,
    input  wire                               s_axil_bready,
    output wire [                        1:0] s_axil_bresp,
    input  wire                               s_axil_arvalid,
    output wire                               s_axil_arready,
    input  wire [       `CTC_AXIL_ADDR_W-1:0] s_axil_araddr,
    output wire                               s_axil_rvalid,
    input  wire                               s_axil_rready,
    output wire [       `CTC_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                        1:0] s_axil_rresp,
    // scrubber hold
    input  wire                               commit_hold,
    output wire                               commit_held,
    // broadcast and refills
    output wire                               bcast_valid,
    output wire [            `CTC_SLOT_W-1:0] bcast_slot,
    output wire [            `CTC_DESC_W-1:0] bcast_desc,
    output wire                               l1_bcast_valid,
    output wire [            `CTC_SLOT_W-1:0] l1_bcast_slot,
    output wire [            `CTC_DESC_W-1:0] l1_bcast_desc,
    output wire [            `CTC_DESC_W-1:0] l1_bcast_old_desc,
    input  wire [                 NUM_L1-1:0] refill_valid,
    output wire [                 NUM_L1-1:0] refill_ready,
    input  wire [     NUM_L1*`CTC_SLOT_W-1:0] refill_slot,
    output wire [                 NUM_L1-1:0] refill_rsp_valid,
    output wire [            `CTC_SLOT_W-1:0] refill_rsp_slot,
    output wire [            `CTC_DESC_W-1:0] refill_rsp_desc,
    // configuration outputs
    output wire [       `CTC_PART_MODE_W-1:0] cfg_part_mode,
    output wire [             `CTC_CTX_W-1:0] cfg_stereo_a,
    output wire [             `CTC_CTX_W-1:0] cfg_stereo_b,
    output wire [NUM_CTX*`CTC_WAY_MASK_W-1:0] cfg_way_mask,
    output wire [  NUM_CTX*`CTC_WEIGHT_W-1:0] cfg_weight,
    output wire [   NUM_CTX*`CTC_QUOTA_W-1:0] cfg_quota,
    output wire [   NUM_CTX*`CTC_QUOTA_W-1:0] cfg_floor,
    output wire [ NUM_CTX*`CTC_TB_RATE_W-1:0] cfg_tb_rate,
    output wire [NUM_CTX*`CTC_TB_DEPTH_W-1:0] cfg_tb_depth,
    output wire [        `CTC_BEAT_CAP_W-1:0] cfg_beat_cap,
    output wire [                        8:0] cfg_scrub_rate,
    // translation settings, and slices that answer an invalidation after 1 + delay clocks
    output wire [                NUM_CTX-1:0] cfg_xlate_enable,
    output wire [NUM_CTX*`CTC_XLATE_BASE_W-1:0] cfg_xlate_base,
    output wire                               xlate_inval_valid,
    output wire [                NUM_CTX-1:0] xlate_inval_mask,
    input  wire [            NUM_SLICE*4-1:0] xlate_inval_delay,
    output wire [              NUM_SLICE-1:0] xlate_inval_done,
    input  wire [              NUM_SLICE-1:0] xlate_fault_valid,
    input  wire [   NUM_SLICE*`CTC_CTX_W-1:0] xlate_fault_ctx,
    input  wire [NUM_SLICE*`CTC_XLATE_PAGE_W-1:0] xlate_fault_page,
    input  wire [NUM_SLICE*`CTC_XLATE_KIND_W-1:0] xlate_fault_kind,
    input  wire [              NUM_SLICE-1:0] xlate_walk_valid,
    input  wire [   NUM_SLICE*`CTC_CTX_W-1:0] xlate_walk_ctx,
    // statistics and errors
    input  wire [                 NUM_L1-1:0] l1_stat_valid,
    input  wire [      NUM_L1*`CTC_CTX_W-1:0] l1_stat_ctx,
    input  wire [               NUM_L1*3-1:0] l1_stat_hits,
    input  wire [               NUM_L1*3-1:0] l1_stat_misses,
    input  wire [              NUM_SLICE-1:0] l2_stat_hit,
    input  wire [              NUM_SLICE-1:0] l2_stat_miss,
    input  wire [   NUM_SLICE*`CTC_CTX_W-1:0] l2_stat_ctx,
    input  wire [              NUM_SLICE-1:0] fill_stat_beat,
    input  wire [   NUM_SLICE*`CTC_CTX_W-1:0] fill_stat_ctx,
    input  wire [      NUM_SLICE*NUM_CTX-1:0] ctx_blocked,
    input  wire [             `CTC_ERR_W-1:0] err_event,
    output wire                               irq
);

  // enable follows the table walk, as at the top
  wire init_done;
  reg  enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= init_done;
    end
  end

  assign enable = enable_reg;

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

  // slice side of the invalidation
  reg [NUM_SLICE-1:0] inval_busy_reg;
  reg [NUM_SLICE*4-1:0] inval_count_reg;
  integer p;

  always @(posedge clk) begin
    if (!rst_n) begin
      inval_busy_reg <= {NUM_SLICE{1'b0}};
    end else begin
      for (p = 0; p < NUM_SLICE; p = p + 1) begin
        if (xlate_inval_valid) begin
          inval_busy_reg[p] <= 1'b1;
          inval_count_reg[p*4+:4] <= xlate_inval_delay[p*4+:4];
        end else if (inval_busy_reg[p]) begin
          if (inval_count_reg[p*4+:4] == 4'd0) begin
            inval_busy_reg[p] <= 1'b0;
          end else begin
            inval_count_reg[p*4+:4] <= inval_count_reg[p*4+:4] - 4'd1;
          end
        end
      end
    end
  end

  genvar s;
  generate
    for (s = 0; s < NUM_SLICE; s = s + 1) begin : g_inval_done
      assign xlate_inval_done[s] = inval_busy_reg[s] && (inval_count_reg[s*4+:4] == 4'd0);
    end
  endgenerate

  ctc_ctrl #(
      .NUM_L1   (NUM_L1),
      .NUM_SLICE(NUM_SLICE),
      .NUM_CTX  (NUM_CTX)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable_reg),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'd0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_dwr_valid   (dwr_valid),
      .m_dwr_ready   (dwr_ready),
      .m_dwr_slot    (dwr_slot),
      .m_dwr_word    (dwr_word),
      .m_dwr_data    (dwr_data),
      .m_dwr_strb    (dwr_strb),
      .s_dwr_done    (dwr_done),
      .s_dwr_error   (dwr_error),
      .m_drd_valid   (drd_valid),
      .m_drd_ready   (drd_ready),
      .m_drd_slot    (drd_slot),
      .m_drd_word    (drd_word),
      .s_drd_done    (drd_done),
      .s_drd_data    (drd_data),
      .commit_held   (commit_held),
      .cfg_part_mode (cfg_part_mode),
      .cfg_stereo_a  (cfg_stereo_a),
      .cfg_stereo_b  (cfg_stereo_b),
      .cfg_way_mask  (cfg_way_mask),
      .cfg_weight    (cfg_weight),
      .cfg_quota     (cfg_quota),
      .cfg_floor     (cfg_floor),
      .cfg_tb_rate   (cfg_tb_rate),
      .cfg_tb_depth  (cfg_tb_depth),
      .cfg_beat_cap  (cfg_beat_cap),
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
      .l1_stat_valid (l1_stat_valid),
      .l1_stat_ctx   (l1_stat_ctx),
      .l1_stat_hits  (l1_stat_hits),
      .l1_stat_misses(l1_stat_misses),
      .l2_stat_hit   (l2_stat_hit),
      .l2_stat_miss  (l2_stat_miss),
      .l2_stat_ctx   (l2_stat_ctx),
      .fill_stat_beat(fill_stat_beat),
      .fill_stat_ctx (fill_stat_ctx),
      .ctx_blocked   (ctx_blocked),
      .err_event     (err_event),
      .irq           (irq)
  );

  // scrubber side of the hold, checked by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire pending_valid;
  wire [`CTC_SLOT_W-1:0] pending_slot;
  wire [`CTC_VER_W-1:0] pending_version;
  wire commit_done;
  wire [`CTC_SLOT_W-1:0] commit_slot;
  wire [`CTC_VER_W-1:0] commit_version;
  /* verilator lint_on UNUSEDSIGNAL */

  ctc_desc_table #(
      .NUM_L1(NUM_L1)
  ) u_desc_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .s_dwr_valid        (dwr_valid),
      .s_dwr_ready        (dwr_ready),
      .s_dwr_slot         (dwr_slot),
      .s_dwr_word         (dwr_word),
      .s_dwr_data         (dwr_data),
      .s_dwr_strb         (dwr_strb),
      .m_dwr_done         (dwr_done),
      .m_dwr_error        (dwr_error),
      .s_drd_valid        (drd_valid),
      .s_drd_ready        (drd_ready),
      .s_drd_slot         (drd_slot),
      .s_drd_word         (drd_word),
      .m_drd_done         (drd_done),
      .m_drd_data         (drd_data),
      .pending_valid      (pending_valid),
      .pending_slot       (pending_slot),
      .pending_version    (pending_version),
      .commit_hold        (commit_hold),
      .commit_held        (commit_held),
      .commit_done        (commit_done),
      .commit_slot        (commit_slot),
      .commit_version     (commit_version),
      .m_bcast_valid      (bcast_valid),
      .m_bcast_slot       (bcast_slot),
      .m_bcast_desc       (bcast_desc),
      .m_l1_bcast_valid   (l1_bcast_valid),
      .m_l1_bcast_slot    (l1_bcast_slot),
      .m_l1_bcast_desc    (l1_bcast_desc),
      .m_l1_bcast_old_desc(l1_bcast_old_desc),
      .s_refill_valid     (refill_valid),
      .s_refill_ready     (refill_ready),
      .s_refill_slot      (refill_slot),
      .m_refill_rsp_valid (refill_rsp_valid),
      .m_refill_rsp_slot  (refill_rsp_slot),
      .m_refill_rsp_desc  (refill_rsp_desc)
  );

endmodule
