`include "ctc_defs.vh"

module ctc_ctrl_chk #(
    parameter NUM_SLICE = `CTC_NUM_SLICE,
    parameter NUM_CTX   = `CTC_NUM_CTX
) (
    input                                 clk,
    input                                 rst_n,
    input                                 enable,
    input                                 commit_held,
    input                                 s_axil_awvalid,
    input                                 s_axil_awready,
    input [         `CTC_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input                                 s_axil_wvalid,
    input                                 s_axil_wready,
    input [         `CTC_AXIL_DATA_W-1:0] s_axil_wdata,
    input [                          3:0] s_axil_wstrb,
    input                                 s_axil_bvalid,
    input                                 s_axil_bready,
    input [                          1:0] s_axil_bresp,
    input                                 s_axil_arvalid,
    input                                 s_axil_arready,
    input [         `CTC_AXIL_ADDR_W-1:0] s_axil_araddr,
    input                                 s_axil_rvalid,
    input                                 s_axil_rready,
    input [         `CTC_AXIL_DATA_W-1:0] s_axil_rdata,
    input [                          1:0] s_axil_rresp,
    input                                 m_dwr_valid,
    input                                 m_dwr_ready,
    input [              `CTC_SLOT_W-1:0] m_dwr_slot,
    input [                          2:0] m_dwr_word,
    input [                         31:0] m_dwr_data,
    input [                          3:0] m_dwr_strb,
    input                                 s_dwr_done,
    input                                 s_dwr_error,
    input                                 m_drd_valid,
    input                                 m_drd_ready,
    input [              `CTC_SLOT_W-1:0] m_drd_slot,
    input [                          2:0] m_drd_word,
    input                                 s_drd_done,
    input [                         31:0] s_drd_data,
    input [         `CTC_PART_MODE_W-1:0] cfg_part_mode,
    input [               `CTC_CTX_W-1:0] cfg_stereo_a,
    input [               `CTC_CTX_W-1:0] cfg_stereo_b,
    input [  NUM_CTX*`CTC_WAY_MASK_W-1:0] cfg_way_mask,
    input [                  NUM_CTX-1:0] cfg_xlate_enable,
    input [NUM_CTX*`CTC_XLATE_BASE_W-1:0] cfg_xlate_base,
    input                                 xlate_inval_valid,
    input [                  NUM_CTX-1:0] xlate_inval_mask,
    input [                NUM_SLICE-1:0] xlate_inval_done
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // transfers accepted and not yet answered
  reg [3:0] aw_open_reg;
  reg [3:0] w_open_reg;
  reg [3:0] ar_open_reg;
  reg dwr_open_reg;
  reg drd_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_open_reg  <= 4'd0;
      w_open_reg   <= 4'd0;
      ar_open_reg  <= 4'd0;
      dwr_open_reg <= 1'b0;
      drd_open_reg <= 1'b0;
    end else begin
      aw_open_reg <= aw_open_reg + {3'd0, aw_fire} - {3'd0, b_fire};
      w_open_reg  <= w_open_reg + {3'd0, w_fire} - {3'd0, b_fire};
      ar_open_reg <= ar_open_reg + {3'd0, ar_fire} - {3'd0, r_fire};
      if (m_dwr_valid && m_dwr_ready) begin
        dwr_open_reg <= 1'b1;
      end else if (s_dwr_done) begin
        dwr_open_reg <= 1'b0;
      end
      if (m_drd_valid && m_drd_ready) begin
        drd_open_reg <= 1'b1;
      end else if (s_drd_done) begin
        drd_open_reg <= 1'b0;
      end
    end
  end

  // master side of the configuration port
  awvalid_held :
  assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid);
  awaddr_stable :
  assert property (s_axil_awvalid && !s_axil_awready |=> $stable(s_axil_awaddr));
  wvalid_held :
  assert property (s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid);
  wdata_stable :
  assert property (s_axil_wvalid && !s_axil_wready |=> $stable({s_axil_wdata, s_axil_wstrb}));
  arvalid_held :
  assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid);
  araddr_stable :
  assert property (s_axil_arvalid && !s_axil_arready |=> $stable(s_axil_araddr));

  // slave side of the configuration port
  bvalid_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  bresp_stable :
  assert property (s_axil_bvalid && !s_axil_bready |=> $stable(s_axil_bresp));
  rvalid_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid);
  rdata_stable :
  assert property (s_axil_rvalid && !s_axil_rready |=> $stable({s_axil_rdata, s_axil_rresp}));
  b_for_accepted_write :
  assert property (s_axil_bvalid |-> (aw_open_reg != 4'd0) && (w_open_reg != 4'd0));
  r_for_accepted_read :
  assert property (s_axil_rvalid |-> ar_open_reg != 4'd0);
  no_okay_exokay :
  assert property (s_axil_bvalid |-> s_axil_bresp != `CTC_AXI_RESP_EXOKAY);

  // ready low during the init walk and while a commit is held
  quiet_until_enable :
  assert property (!enable |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  write_closed_while_held :
  assert property (commit_held |-> !s_axil_awready && !s_axil_wready);

  // descriptor requests, one write and one read in flight
  dwr_valid_held :
  assert property (m_dwr_valid && !m_dwr_ready |=> m_dwr_valid);
  dwr_payload_stable :
  assert property (m_dwr_valid && !m_dwr_ready |=> $stable(
      {m_dwr_slot, m_dwr_word, m_dwr_data, m_dwr_strb}
  ));
  dwr_single :
  assert property (m_dwr_valid |-> !dwr_open_reg);
  dwr_done_owned :
  assert property (s_dwr_done |-> dwr_open_reg);
  b_after_done :
  assert property (s_dwr_done |-> !s_axil_bvalid ##1 s_axil_bvalid);
  drd_valid_held :
  assert property (m_drd_valid && !m_drd_ready |=> m_drd_valid);
  drd_payload_stable :
  assert property (m_drd_valid && !m_drd_ready |=> $stable({m_drd_slot, m_drd_word}));
  drd_single :
  assert property (m_drd_valid |-> !drd_open_reg);
  drd_done_owned :
  assert property (s_drd_done |-> drd_open_reg);

  // responses the clock after done
  b_after_dwr_done :
  assert property (s_dwr_done |=> s_axil_bvalid && (s_axil_bresp == ($past(
      s_dwr_error
  ) ? `CTC_AXI_RESP_SLVERR : `CTC_AXI_RESP_OKAY)));
  r_after_drd_done :
  assert property (s_drd_done |=> s_axil_rvalid && (s_axil_rresp == `CTC_AXI_RESP_OKAY) &&
                   (s_axil_rdata == $past(
      s_drd_data
  )));

  // invalidation handshake, one pulse in flight and B the clock after the last done
  localparam BASE_W = `CTC_XLATE_BASE_W;

  reg  [NUM_SLICE-1:0] inval_open_reg;
  wire [NUM_SLICE-1:0] inval_open_next = inval_open_reg & ~xlate_inval_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      inval_open_reg <= '0;
    end else if (xlate_inval_valid) begin
      inval_open_reg <= {NUM_SLICE{1'b1}} & ~xlate_inval_done;
    end else begin
      inval_open_reg <= inval_open_next;
    end
  end

  inval_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !xlate_inval_valid);
  inval_single :
  assert property (xlate_inval_valid |-> inval_open_reg == '0);
  inval_mask_nonzero :
  assert property (xlate_inval_valid |-> xlate_inval_mask != '0);
  inval_done_owned :
  assert property ((xlate_inval_done & ~(xlate_inval_valid ? {NUM_SLICE{1'b1}} : inval_open_reg)) == '0);
  b_not_before_dones :
  assert property (s_axil_bvalid |-> inval_open_reg == '0 && !xlate_inval_valid);
  b_after_last_done :
  assert property (inval_open_reg != '0 && inval_open_next == '0 |=>
                   s_axil_bvalid && s_axil_bresp == `CTC_AXI_RESP_OKAY);
  b_after_pulse_done :
  assert property (xlate_inval_valid && (xlate_inval_done == {NUM_SLICE{1'b1}}) |=>
                   s_axil_bvalid && s_axil_bresp == `CTC_AXI_RESP_OKAY);

  // a translation setting changes only at the edge that raises its context's pulse
  genvar x;
  generate
    for (x = 0; x < NUM_CTX; x = x + 1) begin : g_xlate
      xlate_config_with_pulse :
      assert property ($past(
          rst_n
      ) && $changed(
          {cfg_xlate_enable[x], cfg_xlate_base[x*BASE_W+:BASE_W]}
      ) |-> xlate_inval_valid && xlate_inval_mask[x]);
    end
  endgenerate

  // partition settings, modelled from the writes in the order of their B responses
  localparam int CONTROL_ADDR = 'h008;
  localparam int CONTEXT_BASE = 'h100;
  localparam int SETTLE_CLOCKS = 6;

  logic [`CTC_AXIL_ADDR_W-1:0] aw_queue[$];
  logic [`CTC_AXIL_DATA_W-1:0] w_queue[$];
  logic [3:0] strb_queue[$];
  logic [31:0] control_model;
  logic [15:0] mask_model[NUM_CTX];
  int settle_count;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) value[8*b+:8] = data[8*b+:8];
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      strb_queue.delete();
      control_model <= '0;
      for (int c = 0; c < NUM_CTX; c++) mask_model[c] <= 16'hffff;
      settle_count <= 0;
    end else begin
      logic [`CTC_AXIL_ADDR_W-1:0] address;
      logic [31:0] data;
      logic [3:0] strb;
      int word;
      if (aw_fire) aw_queue.push_back(s_axil_awaddr);
      if (w_fire) begin
        w_queue.push_back(s_axil_wdata);
        strb_queue.push_back(s_axil_wstrb);
      end
      if (settle_count < SETTLE_CLOCKS) settle_count <= settle_count + 1;
      if (b_fire && (aw_queue.size() > 0) && (w_queue.size() > 0)) begin
        address = aw_queue.pop_front();
        data = w_queue.pop_front();
        strb = strb_queue.pop_front();
        word = int'(address) & ~3;
        if (s_axil_bresp == `CTC_AXI_RESP_OKAY) begin
          if (word == CONTROL_ADDR) begin
            control_model <= merge(control_model, data, strb);
            settle_count  <= 0;
          end else if ((word >= CONTEXT_BASE) && (word < CONTEXT_BASE + 32 * NUM_CTX) &&
                       (word % 32 == 0)) begin
            mask_model[(word-CONTEXT_BASE)/32] <= 16'(merge(
                {16'h0000, mask_model[(word-CONTEXT_BASE)/32]}, data, strb
            ));
            settle_count <= 0;
          end
        end
      end
    end
  end

  // a write already accepted may have reached the registers before its B response, so the check waits
  // while any write is open
  logic partition_match;

  always_comb begin
    partition_match = (cfg_part_mode == control_model[`CTC_PART_MODE_W-1:0]) &&
        (cfg_stereo_a == control_model[4+:`CTC_CTX_W]) && (cfg_stereo_b == control_model[8+:`CTC_CTX_W]);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (cfg_way_mask[c*`CTC_WAY_MASK_W+:`CTC_WAY_MASK_W] != mask_model[c]) partition_match = 1'b0;
    end
  end

  partition_settled :
  assert property ((settle_count >= SETTLE_CLOCKS) && (aw_open_reg == 4'd0) && (w_open_reg == 4'd0) |->
                   partition_match);


  // cover points
  access_after_walk :
  cover property (enable && !$past(enable) && (aw_fire || ar_fire));
  reset_with_access_open :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && $past(
      rst_n
  ) && $past(
      (aw_open_reg != 4'd0) || (ar_open_reg != 4'd0)
  ));
  write_waits_while_held :
  cover property (commit_held && s_axil_awvalid);
  read_while_held :
  cover property (commit_held && r_fire);
  read_while_inval_open :
  cover property (inval_open_reg != '0 && r_fire);
  inval_dones_apart :
  cover property (inval_open_reg != '0 && inval_open_next != '0 && xlate_inval_done != '0);

endmodule

// the register file checker shares the unit's checker file
/* verilator lint_off DECLFILENAME */
module ctc_ctrl_regs_chk #(
    parameter NUM_CTX = `CTC_NUM_CTX
) (
    input                               clk,
    input                               rst_n,
    input [       `CTC_PART_MODE_W-1:0] cfg_part_mode,
    input [  NUM_CTX*`CTC_WEIGHT_W-1:0] cfg_weight,
    input [   NUM_CTX*`CTC_QUOTA_W-1:0] cfg_quota,
    input [   NUM_CTX*`CTC_QUOTA_W-1:0] cfg_floor,
    input [ NUM_CTX*`CTC_TB_RATE_W-1:0] cfg_tb_rate,
    input [NUM_CTX*`CTC_TB_DEPTH_W-1:0] cfg_tb_depth,
    input [        `CTC_BEAT_CAP_W-1:0] cfg_beat_cap,
    input [                        8:0] cfg_scrub_rate,
    input [                        7:0] reserve_sum,
    input [             `CTC_ERR_W-1:0] err_status,
    input [             `CTC_ERR_W-1:0] err_irq_en,
    input                               irq,
    input                               fault_valid,
    input                               fault_record_valid
);

  localparam QUOTA_W = `CTC_QUOTA_W;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // sum over contexts of max(floor, 1)
  reg [7:0] reserve_total;
  integer c;

  always @(*) begin
    reserve_total = 8'd0;
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      reserve_total = reserve_total + ((cfg_floor[c*QUOTA_W+:QUOTA_W] == '0) ? 8'd1 :
          {1'b0, cfg_floor[c*QUOTA_W+:QUOTA_W]});
    end
  end

  reserve_sum_exact :
  assert property (reserve_sum == reserve_total);
  reserve_sum_bound :
  assert property (reserve_total <= 8'd64);

  genvar k;
  generate
    for (k = 0; k < NUM_CTX; k = k + 1) begin : g_context
      weight_range :
      assert property (cfg_weight[k*`CTC_WEIGHT_W+:`CTC_WEIGHT_W] != '0);
      quota_range :
      assert property ((cfg_quota[k*QUOTA_W+:QUOTA_W] != '0) &&
                       (cfg_quota[k*QUOTA_W+:QUOTA_W] <= 7'd64));
      floor_below_quota :
      assert property (cfg_floor[k*QUOTA_W+:QUOTA_W] <= cfg_quota[k*QUOTA_W+:QUOTA_W]);
      tb_rate_range :
      assert property ((cfg_tb_rate[k*`CTC_TB_RATE_W+:`CTC_TB_RATE_W] != '0) &&
                       (cfg_tb_rate[k*`CTC_TB_RATE_W+:`CTC_TB_RATE_W] <= 9'd256));
      tb_depth_range :
      assert property (cfg_tb_depth[k*`CTC_TB_DEPTH_W+:`CTC_TB_DEPTH_W] >= 16'd8);
    end
  endgenerate

  part_mode_range :
  assert property (cfg_part_mode != 2'd3);
  beat_cap_range :
  assert property ((cfg_beat_cap >= 10'd8) && (cfg_beat_cap <= 10'd512));
  scrub_rate_range :
  assert property ((cfg_scrub_rate != 9'd0) && (cfg_scrub_rate <= 9'd256));
  irq_follows_status :
  assert property ($past(rst_n) |-> irq == $past(|(err_status & err_irq_en)));
  fault_record_with_status :
  assert property (fault_record_valid |-> err_status[`CTC_ERR_XLATE]);
  fault_recorded :
  assert property (fault_valid |=> fault_record_valid);

endmodule
/* verilator lint_on DECLFILENAME */

bind ctc_ctrl ctc_ctrl_chk #(
    .NUM_SLICE(NUM_SLICE),
    .NUM_CTX  (NUM_CTX)
) u_ctc_ctrl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .enable           (enable),
    .commit_held      (commit_held),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .m_dwr_valid      (m_dwr_valid),
    .m_dwr_ready      (m_dwr_ready),
    .m_dwr_slot       (m_dwr_slot),
    .m_dwr_word       (m_dwr_word),
    .m_dwr_data       (m_dwr_data),
    .m_dwr_strb       (m_dwr_strb),
    .s_dwr_done       (s_dwr_done),
    .s_dwr_error      (s_dwr_error),
    .m_drd_valid      (m_drd_valid),
    .m_drd_ready      (m_drd_ready),
    .m_drd_slot       (m_drd_slot),
    .m_drd_word       (m_drd_word),
    .s_drd_done       (s_drd_done),
    .s_drd_data       (s_drd_data),
    .cfg_part_mode    (cfg_part_mode),
    .cfg_stereo_a     (cfg_stereo_a),
    .cfg_stereo_b     (cfg_stereo_b),
    .cfg_way_mask     (cfg_way_mask),
    .cfg_xlate_enable (cfg_xlate_enable),
    .cfg_xlate_base   (cfg_xlate_base),
    .xlate_inval_valid(xlate_inval_valid),
    .xlate_inval_mask (xlate_inval_mask),
    .xlate_inval_done (xlate_inval_done)
);

bind ctc_ctrl_regs ctc_ctrl_regs_chk #(
    .NUM_CTX(NUM_CTX)
) u_ctc_ctrl_regs_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_part_mode     (cfg_part_mode),
    .cfg_weight        (cfg_weight),
    .cfg_quota         (cfg_quota),
    .cfg_floor         (cfg_floor),
    .cfg_tb_rate       (cfg_tb_rate),
    .cfg_tb_depth      (cfg_tb_depth),
    .cfg_beat_cap      (cfg_beat_cap),
    .cfg_scrub_rate    (cfg_scrub_rate),
    .reserve_sum       (reserve_sum_reg),
    .err_status        (err_status_reg),
    .err_irq_en        (err_irq_en_reg),
    .irq               (irq),
    .fault_valid       (fault_valid),
    .fault_record_valid(fault_record_valid_reg)
);
