`timescale 1ns / 1ps
`include "ctc_defs.vh"

module netlist_x_tb;

  localparam RESET_CLOCKS = 8;
  localparam CHECK_CLOCKS = 2600;
  localparam STATUS_ADDR = 16'h0004;
  localparam STATUS_INIT_DONE = 32'd1;
  localparam ERR_IRQ_EN_ADDR = 16'h0010;
  localparam LANES = `CTC_LANES;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // inputs
  reg s_tex_req_valid = 1'b0;
  reg m_tex_rsp_ready = 1'b0;
  reg s_axil_awvalid = 1'b0;
  reg s_axil_wvalid = 1'b0;
  reg s_axil_bready = 1'b0;
  reg s_axil_arvalid = 1'b0;
  reg s_axil_rready = 1'b0;
  reg m_axi_arready = 1'b0;

  // outputs
  wire s_tex_req_ready;
  wire m_tex_rsp_valid;
  wire [LANES-1:0] m_tex_rsp_lane_valid;
  wire [LANES-1:0] m_tex_rsp_lane_error;
  wire [LANES*`CTC_SECTOR_W-1:0] m_tex_rsp_data;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [`CTC_AXIL_DATA_W-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire m_axi_arvalid;
  wire [`CTC_AXI_ID_W-1:0] m_axi_arid;
  wire [`CTC_ADDR_W-1:0] m_axi_araddr;
  wire [`CTC_AXI_LEN_W-1:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_rready;
  wire irq;

  ctc_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_tex_req_valid(s_tex_req_valid),
      .s_tex_req_ready(s_tex_req_ready),
      .s_tex_req_slot(`CTC_SLOT_W'd1),
      .s_tex_req_lane_valid({LANES{1'b1}}),
      .s_tex_req_x({LANES * `CTC_COORD_W{1'b0}}),
      .s_tex_req_y({LANES * `CTC_COORD_W{1'b0}}),
      .m_tex_rsp_valid(m_tex_rsp_valid),
      .m_tex_rsp_ready(m_tex_rsp_ready),
      .m_tex_rsp_lane_valid(m_tex_rsp_lane_valid),
      .m_tex_rsp_lane_error(m_tex_rsp_lane_error),
      .m_tex_rsp_data(m_tex_rsp_data),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(ERR_IRQ_EN_ADDR),
      .s_axil_awprot(3'd0),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(32'd0),
      .s_axil_wstrb(4'hf),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(STATUS_ADDR),
      .s_axil_arprot(3'd0),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid({`CTC_AXI_ID_W{1'b0}}),
      .m_axi_rdata({`CTC_AXI_DATA_W{1'b0}}),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .irq(irq)
  );

  always #1.5625 clk = ~clk;

  wire [9:0] control = {
    s_tex_req_ready,
    m_tex_rsp_valid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  // done flags, by their names in the netlist
  wire [6:0] init_flags = {
    dut.desc_init_done,
    dut.scrub_init_done,
    dut.\g_l1[0].u_l1.data_init_done ,
    dut.\g_slice[0].u_slice.tag_init_done ,
    dut.\g_slice[0].u_slice.meta_init_done ,
    dut.\g_slice[0].u_slice.mshr_init_done ,
    dut.enable_reg
  };
  wire [2:0] access_flags = {dut.commit_done, dut.dwr_done, dut.drd_done};

  integer clock = 0;
  integer errors = 0;
  integer ready_clock = -1;
  integer quad_clock = -1;
  integer read_clock = -1;
  integer write_clock = -1;

  task fail(input [8*64-1:0] what);
    begin
      if (errors < 10) $display("FAIL clock %0d: %0s", clock, what);
      errors = errors + 1;
    end
  endtask

  always @(posedge clk) clock <= clock + 1;

  // inputs change on the falling edge and outputs are checked once they settle
  reg tex_taken = 1'b0;
  reg aw_taken = 1'b0;
  reg w_taken = 1'b0;
  reg ar_taken = 1'b0;

  always @(negedge clk) begin
    if (tex_taken) s_tex_req_valid = 1'b0;
    if (aw_taken) s_axil_awvalid = 1'b0;
    if (w_taken) s_axil_wvalid = 1'b0;
    if (ar_taken) s_axil_arvalid = 1'b0;
    #0.5;

    if (clock >= 1) begin
      if (^control === 1'bx) begin
        fail("a control output is X or Z");
        $display("  control %b", control);
      end
      if (^{init_flags, access_flags} === 1'bx) begin
        fail("a done flag is X or Z");
        $display("  init %b, access %b", init_flags, access_flags);
      end
      if (!rst_n && control !== 10'd0) fail("a valid, ready or irq output is high in reset");
    end

    tex_taken = s_tex_req_valid && s_tex_req_ready === 1'b1;
    aw_taken  = s_axil_awvalid && s_axil_awready === 1'b1;
    w_taken   = s_axil_wvalid && s_axil_wready === 1'b1;
    ar_taken  = s_axil_arvalid && s_axil_arready === 1'b1;

    if (rst_n) begin
      if (ready_clock < 0 && (s_tex_req_ready === 1'b1 || s_axil_arready === 1'b1))
        ready_clock = clock;
      if (m_tex_rsp_valid === 1'b1) begin
        if (quad_clock >= 0) fail("a second texture response");
        if (m_tex_rsp_lane_valid !== 4'hf || m_tex_rsp_lane_error !== 4'hf)
          fail("the quad to a disabled slot did not return four lane errors");
        quad_clock = clock;
      end
      if (s_axil_rvalid === 1'b1) begin
        if (read_clock >= 0) fail("a second read response");
        if (s_axil_rresp !== 2'd0 || s_axil_rdata !== STATUS_INIT_DONE)
          fail("STATUS read did not return INIT_DONE alone");
        read_clock = clock;
      end
      if (s_axil_bvalid === 1'b1) begin
        if (write_clock >= 0) fail("a second write response");
        if (s_axil_bresp !== 2'd0) fail("ERR_IRQ_EN write was not answered OKAY");
        write_clock = clock;
      end
      if (m_axi_arvalid === 1'b1) fail("a memory read without a descriptor");
    end
  end

  // an access on every port from the first clock after reset
  initial begin
    repeat (RESET_CLOCKS) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    s_tex_req_valid = 1'b1;
    m_tex_rsp_ready = 1'b1;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_bready = 1'b1;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    m_axi_arready = 1'b1;

    repeat (CHECK_CLOCKS) @(posedge clk);
    @(negedge clk);
    #1;
    if (ready_clock < 0) fail("no port ready after reset");
    if (init_flags !== 7'h7f) fail("a done flag of the init walk is low");
    if (quad_clock < 0) fail("the quad was not answered");
    if (read_clock < 0) fail("the STATUS read was not answered");
    if (write_clock < 0) fail("the ERR_IRQ_EN write was not answered");
    $display("reset %0d clocks, checked %0d clocks after reset", RESET_CLOCKS, CHECK_CLOCKS);
    $display(
        "first ready in clock %0d after reset, quad answered in %0d, read in %0d, write in %0d",
        ready_clock - RESET_CLOCKS, quad_clock - RESET_CLOCKS, read_clock - RESET_CLOCKS,
        write_clock - RESET_CLOCKS);
    if (errors == 0) $display("PASS netlist-x");
    else $display("FAIL netlist-x: %0d errors", errors);
    $finish;
  end

endmodule
