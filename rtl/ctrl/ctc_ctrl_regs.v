`include "ctc_defs.vh"

module ctc_ctrl_regs #(
    parameter NUM_CTX = `CTC_NUM_CTX
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 enable,
    input  wire                                 commit_held,
    input  wire [               `CTC_ERR_W-1:0] err_event,
    input  wire                                 config_error,
    // first translation fault of a clock, lowest slice first
    input  wire                                 fault_valid,
    input  wire [               `CTC_CTX_W-1:0] fault_ctx,
    input  wire [        `CTC_XLATE_PAGE_W-1:0] fault_page,
    input  wire [        `CTC_XLATE_KIND_W-1:0] fault_kind,
    // write port, answered in the same clock
    input  wire                                 write_valid,
    // verilator lint_off UNUSEDSIGNAL
    // byte address bits [1:0] are ignored
    input  wire [         `CTC_AXIL_ADDR_W-1:0] write_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [         `CTC_AXIL_DATA_W-1:0] write_data,
    input  wire [                          3:0] write_strb,
    output reg                                  write_error,
    output reg  [                  NUM_CTX-1:0] write_inval_mask,
    // read port, answered in the same clock
    // verilator lint_off UNUSEDSIGNAL
    // byte address bits [1:0] are ignored
    input  wire [         `CTC_AXIL_ADDR_W-1:0] read_addr,
    // verilator lint_on UNUSEDSIGNAL
    output wire [         `CTC_AXIL_DATA_W-1:0] read_data,
    output wire                                 read_error,
    output wire                                 stats_clear,
    output wire                                 irq,
    // configuration outputs
    output wire [         `CTC_PART_MODE_W-1:0] cfg_part_mode,
    output wire [               `CTC_CTX_W-1:0] cfg_stereo_a,
    output wire [               `CTC_CTX_W-1:0] cfg_stereo_b,
    output wire [  NUM_CTX*`CTC_WAY_MASK_W-1:0] cfg_way_mask,
    output wire [    NUM_CTX*`CTC_WEIGHT_W-1:0] cfg_weight,
    output wire [     NUM_CTX*`CTC_QUOTA_W-1:0] cfg_quota,
    output wire [     NUM_CTX*`CTC_QUOTA_W-1:0] cfg_floor,
    output wire [   NUM_CTX*`CTC_TB_RATE_W-1:0] cfg_tb_rate,
    output wire [  NUM_CTX*`CTC_TB_DEPTH_W-1:0] cfg_tb_depth,
    output wire [          `CTC_BEAT_CAP_W-1:0] cfg_beat_cap,
    output wire [                          8:0] cfg_scrub_rate,
    output wire [                  NUM_CTX-1:0] cfg_xlate_enable,
    output wire [NUM_CTX*`CTC_XLATE_BASE_W-1:0] cfg_xlate_base
);

  localparam ADDR_W = `CTC_AXIL_ADDR_W;
  localparam DATA_W = `CTC_AXIL_DATA_W;
  localparam CTX_W = `CTC_CTX_W;
  localparam ERR_W = `CTC_ERR_W;
  localparam MASK_W = `CTC_WAY_MASK_W;
  localparam WEIGHT_W = `CTC_WEIGHT_W;
  localparam QUOTA_W = `CTC_QUOTA_W;
  localparam RATE_W = `CTC_TB_RATE_W;
  localparam DEPTH_W = `CTC_TB_DEPTH_W;
  localparam CAP_W = `CTC_BEAT_CAP_W;
  localparam SCRUB_W = 9;
  localparam BASE_W = `CTC_XLATE_BASE_W;
  localparam PAGE_W = `CTC_XLATE_PAGE_W;
  localparam KIND_W = `CTC_XLATE_KIND_W;
  localparam SUM_W = 8;
  localparam CTX_SLOTS = 1 << CTX_W;

  // global words
  localparam [3:0] REG_ID = 4'd0;
  localparam [3:0] REG_STATUS = 4'd1;
  localparam [3:0] REG_CONTROL = 4'd2;
  localparam [3:0] REG_ERR_STATUS = 4'd3;
  localparam [3:0] REG_ERR_IRQ_EN = 4'd4;
  localparam [3:0] REG_BEAT_CAP = 4'd5;
  localparam [3:0] REG_SCRUB_RATE = 4'd6;
  localparam [3:0] REG_STATS_CTRL = 4'd7;
  localparam [3:0] REG_XLATE_INVAL = 4'd8;
  localparam [3:0] REG_XLATE_FAULT = 4'd9;
  localparam [3:0] GLOBAL_WORDS = 4'd10;

  // per-context words
  localparam [2:0] CTX_WAY_MASK = 3'd0;
  localparam [2:0] CTX_WEIGHT = 3'd1;
  localparam [2:0] CTX_QUOTA = 3'd2;
  localparam [2:0] CTX_FLOOR = 3'd3;
  localparam [2:0] CTX_TB_RATE = 3'd4;
  localparam [2:0] CTX_TB_DEPTH = 3'd5;
  localparam [2:0] CTX_XLATE = 3'd6;
  localparam [2:0] CTX_XLATE_HI = 3'd7;

  localparam [31:0] BLOCK_ID = 32'h4354_4331;
  localparam [QUOTA_W-1:0] MSHR_ENTRIES = `CTC_MSHR_ENTRIES;
  localparam [31:0] CTX_COUNT = NUM_CTX;
  localparam [SUM_W-1:0] RESET_RESERVE_SUM = CTX_COUNT[SUM_W-1:0];
  localparam [SUM_W-1:0] RESERVE_LIMIT = `CTC_MSHR_ENTRIES;

  // reset values
  localparam [MASK_W-1:0] RESET_WAY_MASK = 16'hffff;
  localparam [WEIGHT_W-1:0] RESET_WEIGHT = 4'd1;
  localparam [QUOTA_W-1:0] RESET_QUOTA = 7'd64;
  localparam [RATE_W-1:0] RESET_TB_RATE = 9'd256;
  localparam [DEPTH_W-1:0] RESET_TB_DEPTH = 16'd1024;
  localparam [CAP_W-1:0] RESET_BEAT_CAP = 10'd128;
  localparam [SCRUB_W-1:0] RESET_SCRUB_RATE = 9'd16;

  reg [`CTC_PART_MODE_W-1:0] part_mode_reg;
  reg [CTX_W-1:0] stereo_a_reg;
  reg [CTX_W-1:0] stereo_b_reg;
  reg [ERR_W-1:0] err_status_reg;
  reg [ERR_W-1:0] err_irq_en_reg;
  reg [CAP_W-1:0] beat_cap_reg;
  reg [SCRUB_W-1:0] scrub_rate_reg;
  reg stats_clear_reg;
  reg irq_reg;
  reg [NUM_CTX*MASK_W-1:0] way_mask_reg;
  reg [NUM_CTX*WEIGHT_W-1:0] weight_reg;
  reg [NUM_CTX*QUOTA_W-1:0] quota_reg;
  reg [NUM_CTX*QUOTA_W-1:0] floor_reg;
  reg [NUM_CTX*RATE_W-1:0] tb_rate_reg;
  reg [NUM_CTX*DEPTH_W-1:0] tb_depth_reg;
  // sum over contexts of max(floor, 1)
  reg [SUM_W-1:0] reserve_sum_reg;
  reg [NUM_CTX-1:0] xlate_enable_reg;
  reg [NUM_CTX*BASE_W-1:0] xlate_base_reg;
  reg fault_record_valid_reg;
  reg [CTX_W-1:0] fault_record_ctx_reg;
  reg [PAGE_W-1:0] fault_record_page_reg;
  reg [KIND_W-1:0] fault_record_kind_reg;

  // register words as read
  wire [DATA_W-1:0] global_word[0:15];
  wire [DATA_W-1:0] context_word[0:CTX_SLOTS*8-1];

  assign global_word[REG_ID] = BLOCK_ID;
  assign global_word[REG_STATUS] = {30'd0, commit_held, enable};
  assign global_word[REG_CONTROL] = {21'd0, stereo_b_reg, 1'b0, stereo_a_reg, 2'd0, part_mode_reg};
  assign global_word[REG_ERR_STATUS] = {{(DATA_W - ERR_W) {1'b0}}, err_status_reg};
  assign global_word[REG_ERR_IRQ_EN] = {{(DATA_W - ERR_W) {1'b0}}, err_irq_en_reg};
  assign global_word[REG_BEAT_CAP] = {{(DATA_W - CAP_W) {1'b0}}, beat_cap_reg};
  assign global_word[REG_SCRUB_RATE] = {{(DATA_W - SCRUB_W) {1'b0}}, scrub_rate_reg};
  assign global_word[REG_STATS_CTRL] = {DATA_W{1'b0}};
  assign global_word[REG_XLATE_INVAL] = {DATA_W{1'b0}};
  assign global_word[REG_XLATE_FAULT] = {
    fault_record_valid_reg,
    1'b0,
    fault_record_kind_reg,
    1'b0,
    fault_record_ctx_reg,
    fault_record_page_reg
  };

  genvar g;
  generate
    for (g = 10; g < 16; g = g + 1) begin : g_global_spare
      assign global_word[g] = {DATA_W{1'b0}};
    end
  endgenerate

  genvar c;
  generate
    for (c = 0; c < CTX_SLOTS; c = c + 1) begin : g_context_word
      if (c >= NUM_CTX) begin : g_absent
        assign context_word[c*8+0] = {DATA_W{1'b0}};
        assign context_word[c*8+1] = {DATA_W{1'b0}};
        assign context_word[c*8+2] = {DATA_W{1'b0}};
        assign context_word[c*8+3] = {DATA_W{1'b0}};
        assign context_word[c*8+4] = {DATA_W{1'b0}};
        assign context_word[c*8+5] = {DATA_W{1'b0}};
        assign context_word[c*8+6] = {DATA_W{1'b0}};
        assign context_word[c*8+7] = {DATA_W{1'b0}};
      end else begin : g_present
        assign context_word[c*8+0] = {{(DATA_W - MASK_W) {1'b0}}, way_mask_reg[c*MASK_W+:MASK_W]};
        assign context_word[c*8+1] = {
          {(DATA_W - WEIGHT_W) {1'b0}}, weight_reg[c*WEIGHT_W+:WEIGHT_W]
        };
        assign context_word[c*8+2] = {{(DATA_W - QUOTA_W) {1'b0}}, quota_reg[c*QUOTA_W+:QUOTA_W]};
        assign context_word[c*8+3] = {{(DATA_W - QUOTA_W) {1'b0}}, floor_reg[c*QUOTA_W+:QUOTA_W]};
        assign context_word[c*8+4] = {{(DATA_W - RATE_W) {1'b0}}, tb_rate_reg[c*RATE_W+:RATE_W]};
        assign context_word[c*8+5] = {
          {(DATA_W - DEPTH_W) {1'b0}}, tb_depth_reg[c*DEPTH_W+:DEPTH_W]
        };
        assign context_word[c*8+6] = {xlate_base_reg[c*BASE_W+:20], 11'd0, xlate_enable_reg[c]};
        assign context_word[c*8+7] = {24'd0, xlate_base_reg[c*BASE_W+20+:8]};
      end
    end
  endgenerate

  // address decode
  wire read_global = (read_addr[ADDR_W-1:6] == 10'h000) && (read_addr[5:2] < GLOBAL_WORDS);
  wire read_context = (read_addr[ADDR_W-1:8] == 8'h01) && ({1'b0, read_addr[7:5]} < CTX_COUNT[CTX_W:0]);
  wire [CTX_W+2:0] read_context_index = read_addr[7:2];

  assign read_data = read_global ? global_word[read_addr[5:2]] :
      read_context ? context_word[read_context_index] : {DATA_W{1'b0}};
  assign read_error = !read_global && !read_context;

  wire write_global = (write_addr[ADDR_W-1:6] == 10'h000) && (write_addr[5:2] < GLOBAL_WORDS);
  wire write_context = (write_addr[ADDR_W-1:8] == 8'h01) &&
      ({1'b0, write_addr[7:5]} < CTX_COUNT[CTX_W:0]);
  wire [3:0] write_word = write_addr[5:2];
  wire [2:0] write_ctx_word = write_addr[4:2];
  wire [CTX_W-1:0] write_ctx = write_addr[7:5];
  wire [CTX_W+2:0] write_context_index = write_addr[7:2];

  // byte strobes keep the old bytes
  wire [DATA_W-1:0] strobe_mask = {
    {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
  };
  wire [DATA_W-1:0] old_word = write_global ? global_word[write_word] :
      context_word[write_context_index];
  // bits 11:1 and 16 and above are unused outside XLATE
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] new_word = (old_word & ~strobe_mask) | (write_data & strobe_mask);
  /* verilator lint_on UNUSEDSIGNAL */

  // quota and floor rules
  wire [QUOTA_W-1:0] ctx_quota = quota_reg[write_ctx*QUOTA_W+:QUOTA_W];
  wire [QUOTA_W-1:0] ctx_floor = floor_reg[write_ctx*QUOTA_W+:QUOTA_W];
  wire [QUOTA_W-1:0] new_count = new_word[QUOTA_W-1:0];
  wire [SUM_W-1:0] old_reserve = (ctx_floor == {QUOTA_W{1'b0}}) ? 8'd1 : {1'b0, ctx_floor};
  wire [SUM_W-1:0] new_reserve = (new_count == {QUOTA_W{1'b0}}) ? 8'd1 : {1'b0, new_count};
  wire [SUM_W-1:0] new_reserve_sum = reserve_sum_reg - old_reserve + new_reserve;

  wire quota_ok = (new_count != {QUOTA_W{1'b0}}) && (new_count <= MSHR_ENTRIES) &&
      (ctx_floor <= new_count);
  wire floor_ok = (new_count <= ctx_quota) && (new_reserve_sum <= RESERVE_LIMIT);
  wire part_mode_ok = (new_word[1:0] != 2'd3);
  wire beat_cap_ok = (new_word[CAP_W-1:0] >= 10'd8) && (new_word[CAP_W-1:0] <= 10'd512);
  wire scrub_rate_ok = (new_word[SCRUB_W-1:0] != 9'd0) && (new_word[SCRUB_W-1:0] <= 9'd256);
  wire weight_ok = (new_word[WEIGHT_W-1:0] != {WEIGHT_W{1'b0}});
  wire tb_rate_ok = (new_word[RATE_W-1:0] != 9'd0) && (new_word[RATE_W-1:0] <= 9'd256);
  wire tb_depth_ok = (new_word[DEPTH_W-1:0] >= 16'd8);

  always @(*) begin
    write_error = 1'b0;
    if (write_global) begin
      case (write_word)
        REG_CONTROL:    write_error = !part_mode_ok;
        REG_BEAT_CAP:   write_error = !beat_cap_ok;
        REG_SCRUB_RATE: write_error = !scrub_rate_ok;
        default:        write_error = 1'b0;
      endcase
    end else if (write_context) begin
      case (write_ctx_word)
        CTX_WEIGHT:   write_error = !weight_ok;
        CTX_QUOTA:    write_error = !quota_ok;
        CTX_FLOOR:    write_error = !floor_ok;
        CTX_TB_RATE:  write_error = !tb_rate_ok;
        CTX_TB_DEPTH: write_error = !tb_depth_ok;
        default:      write_error = 1'b0;
      endcase
    end else begin
      write_error = 1'b1;
    end
  end

  wire write_ok = write_valid && !write_error;
  wire global_write = write_ok && write_global;
  wire context_write = write_ok && write_context;

  // contexts whose translation a write invalidates, any strobe of XLATE or XLATE_HI counts
  integer m;

  always @(*) begin
    write_inval_mask = {NUM_CTX{1'b0}};
    if (write_global && (write_word == REG_XLATE_INVAL) && write_strb[0]) begin
      write_inval_mask = write_data[NUM_CTX-1:0];
    end else if (write_context && ((write_ctx_word == CTX_XLATE) || (write_ctx_word == CTX_XLATE_HI))) begin
      for (m = 0; m < NUM_CTX; m = m + 1) begin
        write_inval_mask[m] = (write_ctx == m[CTX_W-1:0]);
      end
    end
  end

  // error status, a set in the same clock as a clear wins
  wire [ERR_W-1:0] err_clear = (global_write && (write_word == REG_ERR_STATUS) && write_strb[0]) ?
      write_data[ERR_W-1:0] : {ERR_W{1'b0}};
  wire [ERR_W-1:0] err_set = err_event | ({{(ERR_W - 1) {1'b0}}, config_error} << `CTC_ERR_CONFIG) |
      ({{(ERR_W - 1) {1'b0}}, fault_valid} << `CTC_ERR_XLATE);

  // the record follows ERR_STATUS.XLATE, so clearing that bit arms the next capture
  wire fault_clear = err_clear[`CTC_ERR_XLATE];
  wire fault_capture = fault_valid && (!fault_record_valid_reg || fault_clear);

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_record_valid_reg <= 1'b0;
      fault_record_ctx_reg   <= {CTX_W{1'b0}};
      fault_record_page_reg  <= {PAGE_W{1'b0}};
      fault_record_kind_reg  <= {KIND_W{1'b0}};
    end else begin
      fault_record_valid_reg <= fault_valid || (fault_record_valid_reg && !fault_clear);
      if (fault_capture) begin
        fault_record_ctx_reg  <= fault_ctx;
        fault_record_page_reg <= fault_page;
        fault_record_kind_reg <= fault_kind;
      end
    end
  end

  // global registers
  always @(posedge clk) begin
    if (!rst_n) begin
      part_mode_reg   <= `CTC_PART_SHARED;
      stereo_a_reg    <= {CTX_W{1'b0}};
      stereo_b_reg    <= {CTX_W{1'b0}};
      err_status_reg  <= {ERR_W{1'b0}};
      err_irq_en_reg  <= {ERR_W{1'b0}};
      beat_cap_reg    <= RESET_BEAT_CAP;
      scrub_rate_reg  <= RESET_SCRUB_RATE;
      stats_clear_reg <= 1'b0;
      irq_reg         <= 1'b0;
    end else begin
      if (global_write && (write_word == REG_CONTROL)) begin
        part_mode_reg <= new_word[1:0];
        stereo_a_reg  <= new_word[6:4];
        stereo_b_reg  <= new_word[10:8];
      end
      if (global_write && (write_word == REG_ERR_IRQ_EN)) begin
        err_irq_en_reg <= new_word[ERR_W-1:0];
      end
      if (global_write && (write_word == REG_BEAT_CAP)) begin
        beat_cap_reg <= new_word[CAP_W-1:0];
      end
      if (global_write && (write_word == REG_SCRUB_RATE)) begin
        scrub_rate_reg <= new_word[SCRUB_W-1:0];
      end
      err_status_reg <= (err_status_reg & ~err_clear) | err_set;
      stats_clear_reg <= global_write && (write_word == REG_STATS_CTRL) && write_strb[0] &&
          write_data[0];
      irq_reg <= |(err_status_reg & err_irq_en_reg);
    end
  end

  // per-context registers
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        way_mask_reg[i*MASK_W+:MASK_W]   <= RESET_WAY_MASK;
        weight_reg[i*WEIGHT_W+:WEIGHT_W] <= RESET_WEIGHT;
        quota_reg[i*QUOTA_W+:QUOTA_W]    <= RESET_QUOTA;
        floor_reg[i*QUOTA_W+:QUOTA_W]    <= {QUOTA_W{1'b0}};
        tb_rate_reg[i*RATE_W+:RATE_W]    <= RESET_TB_RATE;
        tb_depth_reg[i*DEPTH_W+:DEPTH_W] <= RESET_TB_DEPTH;
        xlate_enable_reg[i]              <= 1'b0;
        xlate_base_reg[i*BASE_W+:BASE_W] <= {BASE_W{1'b0}};
      end
      reserve_sum_reg <= RESET_RESERVE_SUM;
    end else if (context_write) begin
      for (i = 0; i < NUM_CTX; i = i + 1) begin
        if (write_ctx == i[CTX_W-1:0]) begin
          case (write_ctx_word)
            CTX_WAY_MASK: way_mask_reg[i*MASK_W+:MASK_W] <= new_word[MASK_W-1:0];
            CTX_WEIGHT:   weight_reg[i*WEIGHT_W+:WEIGHT_W] <= new_word[WEIGHT_W-1:0];
            CTX_QUOTA:    quota_reg[i*QUOTA_W+:QUOTA_W] <= new_count;
            CTX_FLOOR:    floor_reg[i*QUOTA_W+:QUOTA_W] <= new_count;
            CTX_TB_RATE:  tb_rate_reg[i*RATE_W+:RATE_W] <= new_word[RATE_W-1:0];
            CTX_TB_DEPTH: tb_depth_reg[i*DEPTH_W+:DEPTH_W] <= new_word[DEPTH_W-1:0];
            CTX_XLATE: begin
              xlate_enable_reg[i] <= new_word[0];
              xlate_base_reg[i*BASE_W+:20] <= new_word[31:12];
            end
            CTX_XLATE_HI: xlate_base_reg[i*BASE_W+20+:8] <= new_word[7:0];
            // verilator coverage_off
            default:      ;
            // verilator coverage_on
          endcase
        end
      end
      if (write_ctx_word == CTX_FLOOR) begin
        reserve_sum_reg <= new_reserve_sum;
      end
    end
  end

  assign stats_clear      = stats_clear_reg;
  assign irq              = irq_reg;
  assign cfg_part_mode    = part_mode_reg;
  assign cfg_stereo_a     = stereo_a_reg;
  assign cfg_stereo_b     = stereo_b_reg;
  assign cfg_way_mask     = way_mask_reg;
  assign cfg_weight       = weight_reg;
  assign cfg_quota        = quota_reg;
  assign cfg_floor        = floor_reg;
  assign cfg_tb_rate      = tb_rate_reg;
  assign cfg_tb_depth     = tb_depth_reg;
  assign cfg_beat_cap     = beat_cap_reg;
  assign cfg_scrub_rate   = scrub_rate_reg;
  assign cfg_xlate_enable = xlate_enable_reg;
  assign cfg_xlate_base   = xlate_base_reg;

endmodule
