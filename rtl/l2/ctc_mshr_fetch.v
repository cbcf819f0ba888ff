`include "ctc_defs.vh"

module ctc_mshr_fetch #(
    parameter ENTRIES     = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W     = `CTC_MSHR_IDX_W,
    parameter NUM_CTX     = `CTC_NUM_CTX,
    parameter LINE_W      = `CTC_ADDR_W - 5,
    parameter NIBBLE_W    = 6,
    parameter CODE_W      = 4,
    parameter META_SLOTS  = 8,
    parameter META_SLOT_W = 3
) (
    input                         clk,
    input                         rst_n,
    input                         enable,
    input                         bcast_apply,
    input  [     `CTC_SLOT_W-1:0] bcast_slot,
    // metadata lookup beside the compare stage
    input                         s_miss_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the metadata fields of the requests are read
    input  [      `CTC_REQ_W-1:0] s_miss_data,
    input                         s_miss_outdated,
    output                        m_look_valid,
    output [          LINE_W-1:0] m_look_line,
    output [     `CTC_SLOT_W-1:0] m_look_slot,
    output [      `CTC_VER_W-1:0] m_look_version,
    output [        NIBBLE_W-1:0] m_look_nibble,
    input                         s_look_valid,
    input                         s_look_hit,
    input  [          CODE_W-1:0] s_look_code,
    // decision stage
    input                         s2_valid,
    input  [      `CTC_REQ_W-1:0] s2_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input                         s2_alloc,
    input                         s2_stale,
    input  [         ENTRY_W-1:0] alloc_entry,
    // entry views
    input  [         ENTRIES-1:0] entry_outdated,
    input  [         ENTRIES-1:0] entry_comp,
    output [         ENTRIES-1:0] code_known,
    output [  ENTRIES*CODE_W-1:0] entry_code,
    output [         ENTRIES-1:0] meta_queued,
    output [         ENTRIES-1:0] meta_busy,
    output [         ENTRIES-1:0] meta_wait,
    output [         ENTRIES-1:0] meta_fail,
    // read queue and issue
    output                        push_valid,
    output [         ENTRY_W-1:0] push_entry,
    input  [         NUM_CTX-1:0] m_rd_ready,
    output                        m_rd_valid,
    output [         ENTRY_W-1:0] m_rd_id,
    input  [`CTC_TILE_ADDR_W-1:0] m_rd_tile,
    output [     `CTC_ADDR_W-1:0] m_rd_addr,
    output [  `CTC_AXI_LEN_W-1:0] m_rd_len,
    output [      `CTC_CTX_W-1:0] m_rd_ctx,
    output                        m_rd_meta,
    output                        issue_tile,
    // beats
    input                         s_beat_valid,
    input  [         ENTRY_W-1:0] s_beat_id,
    input  [ `CTC_AXI_DATA_W-1:0] s_beat_data,
    input                         s_beat_error,
    output                        beat_meta,
    // metadata install
    output                        m_meta_inst_valid,
    input                         m_meta_inst_ready,
    output [          LINE_W-1:0] m_meta_inst_line,
    output [     `CTC_SLOT_W-1:0] m_meta_inst_slot,
    output [      `CTC_VER_W-1:0] m_meta_inst_version,
    output [      `CTC_CTX_W-1:0] m_meta_inst_ctx,
    output [ `CTC_AXI_DATA_W-1:0] m_meta_inst_data,
    output [     META_SLOT_W-1:0] m_meta_inst_tag,
    input                         s_meta_inst_done_valid,
    input  [     META_SLOT_W-1:0] s_meta_inst_done_tag,
    output                        err_decode,
    output                        err_meta_read
);

  localparam IW = ENTRY_W;
  localparam CW = `CTC_CTX_W;
  localparam [`CTC_AXI_LEN_W-1:0] TILE_LEN = 8'd7;
  localparam [`CTC_AXI_LEN_W-1:0] META_LEN = 8'd0;
  localparam [CODE_W-1:0] CODE_CONSTANT = `CTC_META_CONSTANT;
  localparam [CODE_W-1:0] CODE_RAW = `CTC_META_RAW;

  wire [CW-1:0] s2_ctx = s2_data[`CTC_REQ_CTX];
  wire s2_comp = s2_data[`CTC_REQ_COMP];

  // resolve stage, where the metadata lookup of an allocation returns
  reg r_valid_reg;
  reg r_comp_reg;
  reg [IW-1:0] r_entry_reg;
  reg [CW-1:0] r_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= s2_alloc;
    end
    r_comp_reg  <= s2_comp;
    r_entry_reg <= alloc_entry;
    r_ctx_reg   <= s2_ctx;
  end

  // metadata lookups leave with the miss, beside the compare stage
  wire [`CTC_ADDR_W-1:0] miss_meta_addr = s_miss_data[`CTC_REQ_META_ADDR];
  wire [`CTC_ADDR_W-1:0] s2_meta_addr = s2_data[`CTC_REQ_META_ADDR];

  assign m_look_valid = s_miss_valid && s_miss_data[`CTC_REQ_COMP] && !s_miss_outdated &&
      !s_miss_data[`CTC_REQ_OUTDATED];
  assign m_look_line = miss_meta_addr[`CTC_ADDR_W-1:5];
  assign m_look_slot = s_miss_data[`CTC_REQ_SLOT];
  assign m_look_version = s_miss_data[`CTC_REQ_VERSION];
  assign m_look_nibble = {miss_meta_addr[4:0], s_miss_data[`CTC_REQ_META_NIBBLE]};

  wire meta_push;
  wire head_load;
  wire [IW-1:0] head_load_entry;
  wire head_push;
  wire issue_meta;
  wire [LINE_W-1:0] issue_line;
  wire [ENTRIES-1:0] long_read;

  ctc_mshr_meta #(
      .ENTRIES (ENTRIES),
      .ENTRY_W (ENTRY_W),
      .NUM_CTX (NUM_CTX),
      .LINE_W  (LINE_W),
      .NIBBLE_W(NIBBLE_W),
      .CODE_W  (CODE_W),
      .SLOTS   (META_SLOTS),
      .SLOT_W  (META_SLOT_W)
  ) u_meta (
      .clk              (clk),
      .rst_n            (rst_n),
      .bcast_apply      (bcast_apply),
      .bcast_slot       (bcast_slot),
      .d_valid          (s2_valid && s2_comp),
      .d_line           (s2_meta_addr[`CTC_ADDR_W-1:5]),
      .d_slot           (s2_data[`CTC_REQ_SLOT]),
      .d_version        (s2_data[`CTC_REQ_VERSION]),
      .d_alloc          (s2_alloc),
      .d_entry          (alloc_entry),
      .d_outdated       (s2_stale),
      .d_ctx            (s2_ctx),
      .d_nibble         ({s2_meta_addr[4:0], s2_data[`CTC_REQ_META_NIBBLE]}),
      .look_valid       (s_look_valid),
      .look_hit         (s_look_hit),
      .look_code        (s_look_code),
      .r_push           (meta_push),
      .entry_outdated   (entry_outdated),
      .code_known       (code_known),
      .code             (entry_code),
      .long_read        (long_read),
      .meta_queued      (meta_queued),
      .meta_busy        (meta_busy),
      .meta_wait        (meta_wait),
      .fail_set         (meta_fail),
      .issue_meta       (issue_meta),
      .issue_entry      (m_rd_id),
      .issue_line       (issue_line),
      .issue_ctx        (m_rd_ctx),
      .head_load        (head_load),
      .head_load_entry  (head_load_entry),
      .head_push        (head_push),
      .push_ctx         (r_ctx_reg),
      .s_beat_valid     (s_beat_valid),
      .s_beat_id        (s_beat_id),
      .s_beat_data      (s_beat_data),
      .s_beat_error     (s_beat_error),
      .beat_meta        (beat_meta),
      .m_inst_valid     (m_meta_inst_valid),
      .m_inst_ready     (m_meta_inst_ready),
      .m_inst_line      (m_meta_inst_line),
      .m_inst_slot      (m_meta_inst_slot),
      .m_inst_version   (m_meta_inst_version),
      .m_inst_ctx       (m_meta_inst_ctx),
      .m_inst_data      (m_meta_inst_data),
      .m_inst_tag       (m_meta_inst_tag),
      .s_inst_done_valid(s_meta_inst_done_valid),
      .s_inst_done_tag  (s_meta_inst_done_tag),
      .err_decode       (err_decode),
      .err_meta_read    (err_meta_read)
  );

  // memory reads
  // An entry whose metadata missed reads the metadata line first and the tile behind it, both
  // under its own ID, so the queue keeps the entry at its head for the second read.
  assign push_valid = r_valid_reg && (!r_comp_reg || meta_push);
  assign push_entry = r_entry_reg;

  ctc_mshr_reads #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .NUM_CTX(NUM_CTX)
  ) u_reads (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .push_valid     (push_valid),
      .push_entry     (r_entry_reg),
      .push_ctx       (r_ctx_reg),
      .m_rd_ready     (m_rd_ready),
      .pop_hold       (meta_queued[m_rd_id]),
      .m_rd_valid     (m_rd_valid),
      .m_rd_id        (m_rd_id),
      .m_rd_ctx       (m_rd_ctx),
      .head_load      (head_load),
      .head_load_entry(head_load_entry),
      .head_push      (head_push)
  );

  assign issue_meta = m_rd_valid && meta_queued[m_rd_id];
  assign issue_tile = m_rd_valid && !meta_queued[m_rd_id];
  assign m_rd_meta  = issue_meta;
  wire [CODE_W-1:0] issue_code = entry_code[m_rd_id*CODE_W+:CODE_W];
  wire issue_short = entry_comp[m_rd_id] && code_known[m_rd_id] && !long_read[m_rd_id] &&
      (issue_code != CODE_CONSTANT) && (issue_code < CODE_RAW);

  assign m_rd_addr = issue_meta ? {issue_line, 5'd0} : {m_rd_tile, 8'h00};
  assign m_rd_len = issue_meta ? META_LEN :
      issue_short ? {{(`CTC_AXI_LEN_W - CODE_W) {1'b0}}, issue_code - 1'b1} : TILE_LEN;

endmodule
