`timescale 1ns / 1ps
`include "ctc_defs.vh"

module netlist_replay_tb;

  localparam LANES = `CTC_LANES;
  localparam COORD_W = LANES * `CTC_COORD_W;
  localparam DATA_W = LANES * `CTC_SECTOR_W;
  localparam MISMATCH_LIMIT = 100;
  localparam LINE_CHARS = 1024;

  // vector fields, inputs first, in the order the data test writes them
  localparam INPUT_FIELDS = 24;
  localparam FIELDS = 47;

  function integer field_width(input integer index);
    begin
      case (index)
        2: field_width = `CTC_SLOT_W;
        3: field_width = LANES;
        4, 5: field_width = COORD_W;
        8, 15: field_width = `CTC_AXIL_ADDR_W;
        9, 16: field_width = 3;
        11: field_width = `CTC_AXIL_DATA_W;
        12: field_width = 4;
        20: field_width = `CTC_AXI_ID_W;
        21: field_width = `CTC_AXI_DATA_W;
        22: field_width = 2;
        26, 27: field_width = LANES;
        28: field_width = DATA_W;
        32, 36: field_width = 2;
        35: field_width = `CTC_AXIL_DATA_W;
        38: field_width = `CTC_AXI_ID_W;
        39: field_width = `CTC_ADDR_W;
        40: field_width = `CTC_AXI_LEN_W;
        41, 44: field_width = 3;
        42: field_width = 2;
        43: field_width = 4;
        default: field_width = 1;
      endcase
    end
  endfunction

  function [8*24-1:0] field_name(input integer index);
    begin
      case (index)
        0: field_name = "rst_n";
        1: field_name = "s_tex_req_valid";
        2: field_name = "s_tex_req_slot";
        3: field_name = "s_tex_req_lane_valid";
        4: field_name = "s_tex_req_x";
        5: field_name = "s_tex_req_y";
        6: field_name = "m_tex_rsp_ready";
        7: field_name = "s_axil_awvalid";
        8: field_name = "s_axil_awaddr";
        9: field_name = "s_axil_awprot";
        10: field_name = "s_axil_wvalid";
        11: field_name = "s_axil_wdata";
        12: field_name = "s_axil_wstrb";
        13: field_name = "s_axil_bready";
        14: field_name = "s_axil_arvalid";
        15: field_name = "s_axil_araddr";
        16: field_name = "s_axil_arprot";
        17: field_name = "s_axil_rready";
        18: field_name = "m_axi_arready";
        19: field_name = "m_axi_rvalid";
        20: field_name = "m_axi_rid";
        21: field_name = "m_axi_rdata";
        22: field_name = "m_axi_rresp";
        23: field_name = "m_axi_rlast";
        24: field_name = "s_tex_req_ready";
        25: field_name = "m_tex_rsp_valid";
        26: field_name = "m_tex_rsp_lane_valid";
        27: field_name = "m_tex_rsp_lane_error";
        28: field_name = "m_tex_rsp_data";
        29: field_name = "s_axil_awready";
        30: field_name = "s_axil_wready";
        31: field_name = "s_axil_bvalid";
        32: field_name = "s_axil_bresp";
        33: field_name = "s_axil_arready";
        34: field_name = "s_axil_rvalid";
        35: field_name = "s_axil_rdata";
        36: field_name = "s_axil_rresp";
        37: field_name = "m_axi_arvalid";
        38: field_name = "m_axi_arid";
        39: field_name = "m_axi_araddr";
        40: field_name = "m_axi_arlen";
        41: field_name = "m_axi_arsize";
        42: field_name = "m_axi_arburst";
        43: field_name = "m_axi_arcache";
        44: field_name = "m_axi_arprot";
        45: field_name = "m_axi_rready";
        46: field_name = "irq";
        default: field_name = "?";
      endcase
    end
  endfunction

  function integer width_sum(input integer first, input integer last);
    integer index;
    begin
      width_sum = 0;
      for (index = first; index <= last; index = index + 1) begin
        width_sum = width_sum + field_width(index);
      end
    end
  endfunction

  localparam INPUT_W = width_sum(0, INPUT_FIELDS - 1);
  localparam OUTPUT_W = width_sum(INPUT_FIELDS, FIELDS - 1);
  localparam VECTOR_W = INPUT_W + OUTPUT_W;

  reg clk = 1'b0;
  reg [INPUT_W-1:0] inputs = {INPUT_W{1'b0}};
  reg [OUTPUT_W-1:0] expected;
  wire [OUTPUT_W-1:0] outputs;

  // inputs
  wire rst_n;
  wire s_tex_req_valid;
  wire [`CTC_SLOT_W-1:0] s_tex_req_slot;
  wire [LANES-1:0] s_tex_req_lane_valid;
  wire [COORD_W-1:0] s_tex_req_x;
  wire [COORD_W-1:0] s_tex_req_y;
  wire m_tex_rsp_ready;
  wire s_axil_awvalid;
  wire [`CTC_AXIL_ADDR_W-1:0] s_axil_awaddr;
  wire [2:0] s_axil_awprot;
  wire s_axil_wvalid;
  wire [`CTC_AXIL_DATA_W-1:0] s_axil_wdata;
  wire [3:0] s_axil_wstrb;
  wire s_axil_bready;
  wire s_axil_arvalid;
  wire [`CTC_AXIL_ADDR_W-1:0] s_axil_araddr;
  wire [2:0] s_axil_arprot;
  wire s_axil_rready;
  wire m_axi_arready;
  wire m_axi_rvalid;
  wire [`CTC_AXI_ID_W-1:0] m_axi_rid;
  wire [`CTC_AXI_DATA_W-1:0] m_axi_rdata;
  wire [1:0] m_axi_rresp;
  wire m_axi_rlast;

  assign {rst_n, s_tex_req_valid, s_tex_req_slot, s_tex_req_lane_valid, s_tex_req_x, s_tex_req_y,
          m_tex_rsp_ready, s_axil_awvalid, s_axil_awaddr, s_axil_awprot, s_axil_wvalid,
          s_axil_wdata, s_axil_wstrb, s_axil_bready, s_axil_arvalid, s_axil_araddr,
          s_axil_arprot, s_axil_rready, m_axi_arready, m_axi_rvalid, m_axi_rid, m_axi_rdata,
          m_axi_rresp, m_axi_rlast} = inputs;

  // outputs
  wire s_tex_req_ready;
  wire m_tex_rsp_valid;
  wire [LANES-1:0] m_tex_rsp_lane_valid;
  wire [LANES-1:0] m_tex_rsp_lane_error;
  wire [DATA_W-1:0] m_tex_rsp_data;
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

  assign outputs = {
    s_tex_req_ready,
    m_tex_rsp_valid,
    m_tex_rsp_lane_valid,
    m_tex_rsp_lane_error,
    m_tex_rsp_data,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rdata,
    s_axil_rresp,
    m_axi_arvalid,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rready,
    irq
  };

  ctc_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_tex_req_valid(s_tex_req_valid),
      .s_tex_req_ready(s_tex_req_ready),
      .s_tex_req_slot(s_tex_req_slot),
      .s_tex_req_lane_valid(s_tex_req_lane_valid),
      .s_tex_req_x(s_tex_req_x),
      .s_tex_req_y(s_tex_req_y),
      .m_tex_rsp_valid(m_tex_rsp_valid),
      .m_tex_rsp_ready(m_tex_rsp_ready),
      .m_tex_rsp_lane_valid(m_tex_rsp_lane_valid),
      .m_tex_rsp_lane_error(m_tex_rsp_lane_error),
      .m_tex_rsp_data(m_tex_rsp_data),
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
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .irq(irq)
  );

  reg [8*LINE_CHARS-1:0] line;
  reg [1023:0] path;
  integer file;
  integer length;
  integer clock = 0;
  integer mismatches = 0;
  integer first_mismatch = -1;
  integer macro_count;
  integer recorded;

  task finish_fail(input [8*64-1:0] what);
    begin
      $display("FAIL netlist-replay: %0s", what);
      $finish(0);
      #1;
    end
  endtask

  function [7:0] char_at(input integer position);
    begin
      char_at = line[8*(length-1-position)+:8];
    end
  endfunction

  function [4:0] hex_digit(input [7:0] char);
    begin
      if (char >= "0" && char <= "9") hex_digit = {1'b0, char[3:0]};
      else if (char >= "a" && char <= "f") hex_digit = {1'b0, char[3:0] + 4'd9};
      else hex_digit = 5'h10;
    end
  endfunction

  // Every field must have exactly its own count of hex digits, with one space between fields
  // and a newline at the end, so that a cut or garbled line is never read as a vector.
  reg [VECTOR_W-1:0] vector;
  reg [VECTOR_W-1:0] field_value;
  reg [VECTOR_W-1:0] one = 1;

  task parse_line(output reg ok);
    integer index;
    integer digit;
    integer digits;
    integer position;
    integer width;
    reg [4:0] nibble;
    begin
      ok = 1'b1;
      position = 0;
      vector = {VECTOR_W{1'b0}};
      for (index = 0; index < FIELDS && ok; index = index + 1) begin
        width = field_width(index);
        digits = (width + 3) / 4;
        field_value = {VECTOR_W{1'b0}};
        for (digit = 0; digit < digits && ok; digit = digit + 1) begin
          nibble = position < length ? hex_digit(char_at(position)) : 5'h10;
          if (nibble[4]) ok = 1'b0;
          field_value = {field_value[VECTOR_W-5:0], nibble[3:0]};
          position = position + 1;
        end
        if (ok && (field_value >> width) != 0) ok = 1'b0;
        if (ok && position >= length) ok = 1'b0;
        if (ok && char_at(position) != (index == FIELDS - 1 ? "\n" : " ")) ok = 1'b0;
        position = position + 1;
        vector   = (vector << width) | field_value;
      end
      if (position != length) ok = 1'b0;
    end
  endtask

  task report(input integer clock_index);
    integer index;
    integer offset;
    integer width;
    integer bad;
    reg [VECTOR_W-1:0] mask;
    reg [VECTOR_W-1:0] seen;
    reg [VECTOR_W-1:0] wanted;
    begin
      offset = OUTPUT_W;
      for (index = INPUT_FIELDS; index < FIELDS; index = index + 1) begin
        width  = field_width(index);
        offset = offset - width;
        mask   = (one << width) - 1;
        seen   = (outputs >> offset) & mask;
        wanted = (expected >> offset) & mask;
        if (seen !== wanted) begin
          if (width > 64) begin
            bad = count_bad(seen ^ wanted);
            $display("  clock %0d %0s: %0d bits differ or are unknown", clock_index, field_name(
                     index), bad);
          end else begin
            $display("  clock %0d %0s: netlist %h, RTL %h", clock_index, field_name(index),
                     seen[63:0], wanted[63:0]);
          end
        end
      end
    end
  endtask

  function integer count_bad(input [VECTOR_W-1:0] difference);
    integer bit_index;
    begin
      count_bad = 0;
      for (bit_index = 0; bit_index < VECTOR_W; bit_index = bit_index + 1) begin
        if (difference[bit_index] !== 1'b0) count_bad = count_bad + 1;
      end
    end
  endfunction

`ifdef CTC_REPLAY_RTL
  defparam dut.NUM_L1 = 1, dut.NUM_SLICE = 1;
`endif

  // Every flop and macro starts at zero, as every variable of the RTL build does, so the two
  // runs can be compared from the first clock. The flop model of the netlist starts at zero
  // by itself.
  initial begin : replay
    reg ok;
`ifdef CTC_REPLAY_RTL
    if ($ctc_zero_state(dut, "ctc_top") != 1) finish_fail("the RTL was not zeroed");
`endif
    macro_count = $ctc_zero_state(
        dut,
        "fakeram7_64x256",
        "fakeram7_256x256",
        "fakeram7_128x64",
        "fakeram_256x128",
        "fakeregfile_128x64",
        "fakeregfile_64x64",
        "fakeregfile_32x46"
    );
    $display("zeroed %0d macros", macro_count);
    if (macro_count == 0) finish_fail("no macro was zeroed");

    if (!$value$plusargs("vectors=%s", path)) finish_fail("no +vectors=<file>");
    file = $fopen(path, "r");
    if (file == 0) finish_fail("cannot open the vector file");
    length = $fgets(line, file);
    if (length != 16 || line[8*16-1:0] != "ctc_top vectors\n") finish_fail("no vector file header");

    forever begin
      length = $fgets(line, file);
      if (length == 0) begin
        $display("vector file ends after %0d clocks without its closing line", clock);
        finish_fail("short vector file");
      end
      if (length >= LINE_CHARS - 1) finish_fail("vector line too long");

      if (length > 4 && line[8*length-1-:32] == "end ") begin
        if ($sscanf(line, "end %d", recorded) != 1 || recorded != clock)
          finish_fail("closing line does not match the clock count");
        if ($fgets(line, file) != 0) finish_fail("lines after the closing line");
        $display("%0d clocks replayed, %0d with a mismatch", clock, mismatches);
        if (mismatches == 0) begin
          $display("PASS netlist-replay");
        end else begin
          $display("FAIL netlist-replay: first mismatch in clock %0d", first_mismatch);
        end
        $finish(0);
      end

      parse_line(ok);
      if (!ok) begin
        $display("clock %0d: %0s", clock, line);
        finish_fail("vector line does not parse");
      end

      // inputs while the clock is low, outputs checked before the rising edge
      inputs   = vector[VECTOR_W-1-:INPUT_W];
      expected = vector[OUTPUT_W-1:0];
      #1;
      if (outputs !== expected) begin
        if (mismatches < 10) report(clock);
        if (first_mismatch < 0) first_mismatch = clock;
        mismatches = mismatches + 1;
        if (mismatches == MISMATCH_LIMIT) begin
          $display("stopped at clock %0d after %0d mismatching clocks", clock, mismatches);
          finish_fail("too many mismatches");
        end
      end
      if (clock % 500 == 0) $display("clock %0d, %0d mismatching", clock, mismatches);
      #0.5625 clk = 1'b1;
      #1.5625 clk = 1'b0;
      clock = clock + 1;
    end
  end

endmodule
