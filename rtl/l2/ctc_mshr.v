`include "ctc_defs.vh"

module ctc_mshr #(
    parameter ENTRIES      = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W      = `CTC_MSHR_IDX_W,
    parameter TARGETS      = `CTC_TARGET_POOL,
    parameter TARGET_W     = 8,
    parameter NUM_CTX      = `CTC_NUM_CTX,
    parameter QUOTA_W      = `CTC_QUOTA_W,
    parameter TAG_STAGES   = 6,
    parameter XBAR_STAGES  = 2,
    parameter RETRY_DEPTH  = 16,
    parameter RETRY_PTR_W  = 4,
    parameter RETRY_WINDOW = 8,
    parameter LINE_W       = `CTC_ADDR_W - 5,
    parameter NIBBLE_W     = 6,
    parameter CODE_W       = 4,
    parameter META_SLOTS   = 8,
    parameter META_SLOT_W  = 3
) (
    input                         clk,
    input                         rst_n,
    input                         enable,
    output                        init_done,
    input  [ NUM_CTX*QUOTA_W-1:0] cfg_quota,
    input  [ NUM_CTX*QUOTA_W-1:0] cfg_floor,
    input                         bcast_valid,
    input  [     `CTC_SLOT_W-1:0] bcast_slot,
    input  [     `CTC_DESC_W-1:0] bcast_desc,
    input                         s_miss_valid,
    input  [      `CTC_REQ_W-1:0] s_miss_data,
    input                         s_miss_outdated,
    output                        m_retry_valid,
    input                         m_retry_ready,
    output [      `CTC_REQ_W-1:0] m_retry_data,
    output                        m_inst_valid,
    input                         m_inst_ready,
    output [         ENTRY_W-1:0] m_inst_entry,
    output [     `CTC_SLOT_W-1:0] m_inst_slot,
    output [      `CTC_VER_W-1:0] m_inst_version,
    output [      `CTC_CTX_W-1:0] m_inst_ctx,
    output [`CTC_TILE_ADDR_W-1:0] m_inst_tile,
    output                        m_inst_line,
    output [     `CTC_LINE_W-1:0] m_inst_data,
    input                         s_inst_done_valid,
    input  [         ENTRY_W-1:0] s_inst_done_entry,
    output                        m_fill_valid,
    input                         m_fill_ready,
    output [     `CTC_FILL_W-1:0] m_fill_data,
    output                        m_rd_valid,
    input  [         NUM_CTX-1:0] m_rd_ready,
    output [         ENTRY_W-1:0] m_rd_id,
    output [     `CTC_ADDR_W-1:0] m_rd_addr,
    output [  `CTC_AXI_LEN_W-1:0] m_rd_len,
    output [      `CTC_CTX_W-1:0] m_rd_ctx,
    output                        m_rd_meta,
    input                         s_beat_valid,
    input  [         ENTRY_W-1:0] s_beat_id,
    input  [ `CTC_AXI_DATA_W-1:0] s_beat_data,
    input                         s_beat_error,
    input                         s_beat_last,
    input                         s_fault_valid,
    input  [         ENTRY_W-1:0] s_fault_id,
    input  [         ENTRIES-1:0] id_hold,
    output                        m_look_valid,
    output [          LINE_W-1:0] m_look_line,
    output [     `CTC_SLOT_W-1:0] m_look_slot,
    output [      `CTC_VER_W-1:0] m_look_version,
    output [        NIBBLE_W-1:0] m_look_nibble,
    input                         s_look_valid,
    input                         s_look_hit,
    input  [          CODE_W-1:0] s_look_code,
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
    output [         NUM_CTX-1:0] ctx_blocked,
    output                        err_decode,
    output                        err_read,
    output                        err_meta_read
);

  localparam IW = ENTRY_W;
  localparam CW = `CTC_CTX_W;
  localparam QW = QUOTA_W;
  localparam KEY_W = `CTC_SLOT_W + `CTC_VER_W + `CTC_TILE_ADDR_W;
  localparam PENDING_W = TARGET_W + 1;
  localparam PAYLOAD_W = `CTC_L1_ID_W + `CTC_MISS_ID_W;
  localparam BEAT_W = 4;
  localparam [CODE_W-1:0] CODE_CONSTANT = `CTC_META_CONSTANT;
  localparam [CODE_W-1:0] CODE_RAW = `CTC_META_RAW;
  localparam [1:0] RAW_LINE0_LAST = 2'd3;

  // four line slots cover the decompressor latency at one beat per clock
  localparam SERVICE_SLOTS = 4;
  localparam SERVICE_SLOT_W = 2;

  // a blocked context can still park every request it has between the crossbar's
  // arbiter and the decision stage, including one clock of block delay and the retry path
  localparam RETRY_NEED = XBAR_STAGES + 1 + TAG_STAGES + 2 + 3;

  generate
    if (RETRY_DEPTH < RETRY_NEED) begin : g_retry_check
      ctc_mshr_retry_store_too_small u_error ();
    end
  endgenerate

  // the slot alone is matched, so the descriptor itself is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CTC_DESC_W-1:0] unused_desc = bcast_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // broadcast, applied one clock after it arrives
  wire bcast_apply;
  wire [`CTC_SLOT_W-1:0] bcast_apply_slot;

  // entry state
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] outdated_reg;
  reg [ENTRIES-1:0] failed_reg;
  reg [ENTRIES-1:0] read_queued_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // read and metadata activity for the bound checker
  reg [ENTRIES-1:0] read_busy_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ENTRIES-1:0] read_done_reg;
  reg [ENTRIES-1:0] comp_reg;
  reg [1:0] read_count_reg[0:ENTRIES-1];
  wire [3*ENTRIES-1:0] line0_last;
  reg [2*ENTRIES-1:0] inst_need_reg;
  reg [1:0] inst_busy_reg[0:ENTRIES-1];
  reg [BEAT_W-1:0] beats_reg[0:ENTRIES-1];
  reg [PENDING_W-1:0] pending_reg[0:ENTRIES-1];

  reg [`CTC_SLOT_W-1:0] entry_slot_reg[0:ENTRIES-1];
  reg [`CTC_VER_W-1:0] entry_version_reg[0:ENTRIES-1];
  reg [`CTC_TILE_ADDR_W-1:0] entry_tile_reg[0:ENTRIES-1];
  reg [CW-1:0] entry_ctx_reg[0:ENTRIES-1];

  reg [IW-1:0] free_idx_reg;
  reg free_any_reg;

  reg init_done_reg;
  reg err_decode_reg;
  reg err_read_reg;

  // install completion
  // Completion is applied two clocks late, because a miss delivered just before it is still in
  // the compare and decision stages and must find the entry visible.
  reg [1:0] inst_done_valid_reg;
  reg [IW-1:0] inst_done_entry_reg[0:1];
  wire inst_done_valid = inst_done_valid_reg[1];
  wire [IW-1:0] inst_done_entry = inst_done_entry_reg[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      inst_done_valid_reg <= 2'b00;
    end else begin
      inst_done_valid_reg <= {inst_done_valid_reg[0], s_inst_done_valid};
    end
    inst_done_entry_reg[0] <= s_inst_done_entry;
    inst_done_entry_reg[1] <= inst_done_entry_reg[0];
  end

  // metadata state of the entries
  wire [ENTRIES-1:0] code_known;
  wire [ENTRIES*CODE_W-1:0] entry_code;
  /* verilator lint_off UNUSEDSIGNAL */
  // read state for the bound checker
  wire [ENTRIES-1:0] meta_queued;
  wire [ENTRIES-1:0] meta_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENTRIES-1:0] meta_wait;
  wire [ENTRIES-1:0] meta_fail;

  // derived entry views
  reg [ENTRIES-1:0] cam_visible;
  reg [ENTRIES*KEY_W-1:0] entry_key;
  reg [ENTRIES-1:0] freeable;
  reg [ENTRIES-1:0] kind_raw;
  reg [ENTRIES-1:0] kind_constant;
  reg [ENTRIES-1:0] kind_coded;
  reg [ENTRIES-1:0] data_complete;
  reg [2*ENTRIES-1:0] line_data;
  reg [2*ENTRIES-1:0] inst_ready;
  reg [2*ENTRIES-1:0] line_ready;
  wire [4*ENTRIES-1:0] list_nonempty;
  reg [CODE_W-1:0] code_view;
  integer i;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      cam_visible[i] = valid_reg[i] && !outdated_reg[i] && !failed_reg[i] &&
          ((inst_need_reg[2*i+:2] != 2'b00) || (inst_busy_reg[i] != 2'b00));
      entry_key[i*KEY_W+:KEY_W] = {entry_slot_reg[i], entry_version_reg[i], entry_tile_reg[i]};
      freeable[i] = valid_reg[i] && (pending_reg[i] == {PENDING_W{1'b0}}) &&
          !read_queued_reg[i] && (read_count_reg[i] == 2'd0) && !meta_wait[i] &&
          (inst_busy_reg[i] == 2'b00) && !id_hold[i] &&
          ((inst_need_reg[2*i+:2] == 2'b00) || outdated_reg[i] || failed_reg[i]);

      // kind of tile, once its code is known
      code_view = entry_code[i*CODE_W+:CODE_W];
      kind_raw[i] = !comp_reg[i] || (code_known[i] && (code_view == CODE_RAW));
      kind_constant[i] = comp_reg[i] && code_known[i] && (code_view == CODE_CONSTANT);
      kind_coded[i] = comp_reg[i] && code_known[i] && (code_view != CODE_CONSTANT) &&
          (code_view < CODE_RAW);
      data_complete[i] = kind_constant[i] ?
          (!read_queued_reg[i] && (read_count_reg[i] == 2'd0)) :
          ((kind_raw[i] || kind_coded[i]) && read_done_reg[i]);

      // a line's bits have arrived
      line_data[2*i] = kind_constant[i] ||
          (kind_raw[i] && (beats_reg[i] > {2'b00, RAW_LINE0_LAST})) ||
          (kind_coded[i] && (beats_reg[i] > {1'b0, line0_last[3*i+:3]})) ||
          ((kind_raw[i] || kind_coded[i]) && read_done_reg[i]);
      line_data[2*i+1] = kind_constant[i] || ((kind_raw[i] || kind_coded[i]) && read_done_reg[i]);
    end
  end

  // installs wait for the whole tile, so an error on a later beat still installs nothing
  always @(*) begin
    for (i = 0; i < 2 * ENTRIES; i = i + 1) begin
      inst_ready[i] = inst_need_reg[i] && data_complete[i/2] && !outdated_reg[i/2] &&
          !failed_reg[i/2];
      line_ready[i] = valid_reg[i/2] && (
          (failed_reg[i/2] && (list_nonempty[2*i+:2] != 2'b00)) ||
          (!failed_reg[i/2] && line_data[i] &&
           ((list_nonempty[2*i+:2] != 2'b00) || inst_ready[i])));
    end
  end

  // compare stage
  wire s2_valid;
  wire [`CTC_REQ_W-1:0] s2_data;
  wire s2_outdated;
  wire [ENTRIES-1:0] s2_match;
  wire fwd_valid;

  ctc_mshr_cam #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .KEY_W  (KEY_W)
  ) u_cam (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_miss_valid    (s_miss_valid),
      .s_miss_data     (s_miss_data),
      .s_miss_outdated (s_miss_outdated),
      .bcast_valid     (bcast_valid),
      .bcast_slot      (bcast_slot),
      .bcast_apply     (bcast_apply),
      .bcast_apply_slot(bcast_apply_slot),
      .entry_key       (entry_key),
      .entry_visible   (cam_visible),
      .fwd_valid       (fwd_valid),
      .fwd_entry       (free_idx_reg),
      .s2_valid        (s2_valid),
      .s2_data         (s2_data),
      .s2_outdated     (s2_outdated),
      .s2_match        (s2_match)
  );

  // decision stage
  wire [CW-1:0] s2_ctx = s2_data[`CTC_REQ_CTX];
  wire s2_comp = s2_data[`CTC_REQ_COMP];
  wire s2_stale;
  wire s2_merge;
  wire s2_alloc;
  wire s2_add;
  wire [IW-1:0] match_idx;
  wire [IW-1:0] s2_entry;
  wire [IW-1:0] first_free;
  wire first_any;
  wire [IW-1:0] second_free;
  wire second_any;
  wire free_fire;
  wire [IW-1:0] free_pick;
  /* verilator lint_off UNUSEDSIGNAL */
  // decision and occupancy views for the bound checker
  wire [ENTRIES-1:0] s2_match_live;
  wire s2_park;
  wire [NUM_CTX-1:0] may_alloc;
  wire [NUM_CTX*QW-1:0] ctx_used;
  wire [NUM_CTX*QW-1:0] ctx_quota;
  wire [NUM_CTX*QW-1:0] ctx_reserve;
  wire [QW-1:0] free_count;
  wire [NUM_CTX*(RETRY_PTR_W+1)-1:0] retry_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CW-1:0] free_ctx = entry_ctx_reg[free_pick];

  ctc_mshr_decide #(
      .ENTRIES     (ENTRIES),
      .ENTRY_W     (ENTRY_W),
      .NUM_CTX     (NUM_CTX),
      .QUOTA_W     (QUOTA_W),
      .RETRY_DEPTH (RETRY_DEPTH),
      .RETRY_PTR_W (RETRY_PTR_W),
      .RETRY_WINDOW(RETRY_WINDOW)
  ) u_decide (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .cfg_quota     (cfg_quota),
      .cfg_floor     (cfg_floor),
      .bcast_apply   (bcast_apply),
      .bcast_slot    (bcast_apply_slot),
      .s2_valid      (s2_valid),
      .s2_data       (s2_data),
      .s2_outdated   (s2_outdated),
      .s2_match      (s2_match),
      .entry_visible (cam_visible),
      .entry_valid   (valid_reg),
      .entry_freeable(freeable),
      .free_entry    (free_idx_reg),
      .free_any      (free_any_reg),
      .free_ctx      (free_ctx),
      .s2_stale      (s2_stale),
      .s2_match_live (s2_match_live),
      .s2_merge      (s2_merge),
      .s2_alloc      (s2_alloc),
      .s2_park       (s2_park),
      .s2_add        (s2_add),
      .match_entry   (match_idx),
      .s2_entry      (s2_entry),
      .first_free    (first_free),
      .first_any     (first_any),
      .second_free   (second_free),
      .second_any    (second_any),
      .free_fire     (free_fire),
      .free_pick     (free_pick),
      .may_alloc     (may_alloc),
      .ctx_used      (ctx_used),
      .ctx_quota     (ctx_quota),
      .ctx_reserve   (ctx_reserve),
      .free_count    (free_count),
      .m_retry_valid (m_retry_valid),
      .m_retry_ready (m_retry_ready),
      .m_retry_data  (m_retry_data),
      .ctx_blocked   (ctx_blocked),
      .retry_count   (retry_count)
  );

  wire [IW+1:0] s2_list = {s2_entry, s2_data[`CTC_REQ_LINE], s2_data[`CTC_REQ_SECTOR]};
  wire [IW+1:0] s2_merge_list = {match_idx, s2_data[`CTC_REQ_LINE], s2_data[`CTC_REQ_SECTOR]};
  wire [PAYLOAD_W-1:0] s2_payload = {s2_data[`CTC_REQ_L1], s2_data[`CTC_REQ_MISS_ID]};

  assign fwd_valid = s2_alloc && !s2_stale;

  // metadata and memory reads
  wire r_push;
  wire [IW-1:0] r_entry;
  wire issue_tile;
  wire beat_meta;
  wire meta_err_decode;

  ctc_mshr_fetch #(
      .ENTRIES    (ENTRIES),
      .ENTRY_W    (ENTRY_W),
      .NUM_CTX    (NUM_CTX),
      .LINE_W     (LINE_W),
      .NIBBLE_W   (NIBBLE_W),
      .CODE_W     (CODE_W),
      .META_SLOTS (META_SLOTS),
      .META_SLOT_W(META_SLOT_W)
  ) u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .enable                (enable),
      .bcast_apply           (bcast_apply),
      .bcast_slot            (bcast_apply_slot),
      .s_miss_valid          (s_miss_valid),
      .s_miss_data           (s_miss_data),
      .s_miss_outdated       (s_miss_outdated),
      .m_look_valid          (m_look_valid),
      .m_look_line           (m_look_line),
      .m_look_slot           (m_look_slot),
      .m_look_version        (m_look_version),
      .m_look_nibble         (m_look_nibble),
      .s_look_valid          (s_look_valid),
      .s_look_hit            (s_look_hit),
      .s_look_code           (s_look_code),
      .s2_valid              (s2_valid),
      .s2_data               (s2_data),
      .s2_alloc              (s2_alloc),
      .s2_stale              (s2_stale),
      .alloc_entry           (free_idx_reg),
      .entry_outdated        (outdated_reg),
      .entry_comp            (comp_reg),
      .code_known            (code_known),
      .entry_code            (entry_code),
      .meta_queued           (meta_queued),
      .meta_busy             (meta_busy),
      .meta_wait             (meta_wait),
      .meta_fail             (meta_fail),
      .push_valid            (r_push),
      .push_entry            (r_entry),
      .m_rd_ready            (m_rd_ready),
      .m_rd_valid            (m_rd_valid),
      .m_rd_id               (m_rd_id),
      .m_rd_tile             (entry_tile_reg[m_rd_id]),
      .m_rd_addr             (m_rd_addr),
      .m_rd_len              (m_rd_len),
      .m_rd_ctx              (m_rd_ctx),
      .m_rd_meta             (m_rd_meta),
      .issue_tile            (issue_tile),
      .s_beat_valid          (s_beat_valid),
      .s_beat_id             (s_beat_id),
      .s_beat_data           (s_beat_data),
      .s_beat_error          (s_beat_error),
      .beat_meta             (beat_meta),
      .m_meta_inst_valid     (m_meta_inst_valid),
      .m_meta_inst_ready     (m_meta_inst_ready),
      .m_meta_inst_line      (m_meta_inst_line),
      .m_meta_inst_slot      (m_meta_inst_slot),
      .m_meta_inst_version   (m_meta_inst_version),
      .m_meta_inst_ctx       (m_meta_inst_ctx),
      .m_meta_inst_data      (m_meta_inst_data),
      .m_meta_inst_tag       (m_meta_inst_tag),
      .s_meta_inst_done_valid(s_meta_inst_done_valid),
      .s_meta_inst_done_tag  (s_meta_inst_done_tag),
      .err_decode            (meta_err_decode),
      .err_meta_read         (err_meta_read)
  );

  // tile beats
  wire [BEAT_W-1:0] beat_count = beats_reg[s_beat_id];
  wire beat_tile = s_beat_valid && !beat_meta;

  // sector window for the decompressor
  wire read_valid;
  wire [IW-1:0] read_entry;
  wire [1:0] read_sector;
  wire [SERVICE_SLOT_W:0] read_list;
  wire [IW-1:0] window_entry;
  wire decoded_valid;
  wire [`CTC_SECTOR_W-1:0] decoded_data;
  wire decoded_error;
  wire [SERVICE_SLOT_W+1:0] decoded_tag;
  wire [`CTC_TEXEL_W-1:0] window_clear;
  /* verilator lint_off UNUSEDSIGNAL */
  // checked by the bound checker
  wire decomp_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // clear values
  // The table is read with the sector request, so the value is out when the window's request
  // register looks up the entry. A flop limit of zero puts it in a register file on ASAP7.
  ctc_ram_1r1w #(
      .WIDTH     (`CTC_TEXEL_W),
      .DEPTH     (ENTRIES),
      .ADDR_W    (ENTRY_W),
      .FLOP_LIMIT(0)
  ) u_clear (
      .clk  (clk),
      .we   (s2_alloc),
      .waddr(free_idx_reg),
      .wdata(s2_data[`CTC_REQ_CLEAR]),
      .re   (read_valid),
      .raddr(read_entry),
      .rdata(window_clear)
  );

  ctc_mshr_window #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .CODE_W (CODE_W),
      .TAG_W  (SERVICE_SLOT_W + 1)
  ) u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_valid  (beat_tile),
      .write_entry  (s_beat_id),
      .write_beat   (beat_count[2:0]),
      .write_data   (s_beat_data),
      .s_req_valid  (read_valid),
      .s_req_entry  (read_entry),
      .s_req_sector (read_sector),
      .s_req_tag    (read_list),
      .look_entry   (window_entry),
      .look_failed  (failed_reg[window_entry]),
      .look_constant(kind_constant[window_entry]),
      .look_code    (entry_code[window_entry*CODE_W+:CODE_W]),
      .look_clear   (window_clear),
      .look_raw     (kind_raw[window_entry]),
      .line0_last   (line0_last),
      .m_valid      (decoded_valid),
      .m_data       (decoded_data),
      .m_error      (decoded_error),
      .m_tag        (decoded_tag),
      .s_ready      (decomp_ready)
  );

  // targets and service
  wire [IW:0] pick_line;
  wire pick_inst_taken;
  wire fill_done_valid;
  wire [IW-1:0] fill_done_entry;
  wire inst_drop_valid;
  wire [IW-1:0] inst_drop_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // checked by the bound checker
  wire node_available;
  /* verilator lint_on UNUSEDSIGNAL */

  ctc_mshr_service #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .TARGETS(TARGETS),
      .TARGET_W(TARGET_W),
      .SLOTS(SERVICE_SLOTS),
      .SLOT_W(SERVICE_SLOT_W)
  ) u_service (
      .clk            (clk),
      .rst_n          (rst_n),
      .add_valid      (s2_add),
      .add_list       (s2_list),
      .add_payload    (s2_payload),
      .add_merge      (s2_merge),
      .merge_list     (s2_merge_list),
      .list_nonempty  (list_nonempty),
      .node_available (node_available),
      .line_ready     (line_ready),
      .pick_line      (pick_line),
      .pick_failed    (failed_reg[pick_line[IW:1]]),
      .pick_inst      (inst_ready[pick_line]),
      .pick_inst_taken(pick_inst_taken),
      .entry_failed   (failed_reg),
      .read_valid     (read_valid),
      .read_entry     (read_entry),
      .read_sector    (read_sector),
      .read_list      (read_list),
      .decoded_valid  (decoded_valid),
      .decoded_list   (decoded_tag[SERVICE_SLOT_W:0]),
      .decoded_data   (decoded_data),
      .decoded_error  (decoded_error),
      .m_fill_valid   (m_fill_valid),
      .m_fill_ready   (m_fill_ready),
      .m_fill_data    (m_fill_data),
      .fill_done_valid(fill_done_valid),
      .fill_done_entry(fill_done_entry),
      .m_inst_valid   (m_inst_valid),
      .m_inst_ready   (m_inst_ready),
      .m_inst_entry   (m_inst_entry),
      .m_inst_line    (m_inst_line),
      .m_inst_data    (m_inst_data),
      .inst_drop_valid(inst_drop_valid),
      .inst_drop_entry(inst_drop_entry)
  );

  assign m_inst_slot    = entry_slot_reg[m_inst_entry];
  assign m_inst_version = entry_version_reg[m_inst_entry];
  assign m_inst_ctx     = entry_ctx_reg[m_inst_entry];
  assign m_inst_tile    = entry_tile_reg[m_inst_entry];

  // entry control
  wire [IW-1:0] pick_entry = pick_line[IW:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {ENTRIES{1'b0}};
      outdated_reg    <= {ENTRIES{1'b0}};
      failed_reg      <= {ENTRIES{1'b0}};
      read_queued_reg <= {ENTRIES{1'b0}};
      read_busy_reg   <= {ENTRIES{1'b0}};
      read_done_reg   <= {ENTRIES{1'b0}};
      comp_reg        <= {ENTRIES{1'b0}};
      inst_need_reg   <= {2 * ENTRIES{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        inst_busy_reg[i]  <= 2'b00;
        beats_reg[i]      <= {BEAT_W{1'b0}};
        pending_reg[i]    <= {PENDING_W{1'b0}};
        read_count_reg[i] <= 2'd0;
      end
      free_idx_reg <= {IW{1'b0}};
      free_any_reg <= 1'b0;
    end else begin
      // broadcast
      if (bcast_apply) begin
        for (i = 0; i < ENTRIES; i = i + 1) begin
          if (entry_slot_reg[i] == bcast_apply_slot) begin
            outdated_reg[i] <= 1'b1;
          end
        end
      end

      // metadata failures, ahead of the per-entry writes below
      failed_reg <= failed_reg | meta_fail;

      // release
      if (free_fire) begin
        valid_reg[free_pick] <= 1'b0;
      end

      // allocation
      if (s2_alloc) begin
        valid_reg[free_idx_reg] <= 1'b1;
        outdated_reg[free_idx_reg] <= s2_stale;
        failed_reg[free_idx_reg] <= 1'b0;
        comp_reg[free_idx_reg] <= s2_comp;
        read_done_reg[free_idx_reg] <= 1'b0;
        inst_need_reg[2*free_idx_reg+:2] <= s2_stale ? 2'b00 : 2'b11;
        beats_reg[free_idx_reg] <= {BEAT_W{1'b0}};
      end

      // read queue and issue
      if (r_push) begin
        read_queued_reg[r_entry] <= 1'b1;
      end
      if (issue_tile) begin
        read_queued_reg[m_rd_id] <= 1'b0;
        read_busy_reg[m_rd_id]   <= 1'b1;
      end
      // a translation fault ends the tile read as its last beat would
      for (i = 0; i < ENTRIES; i = i + 1) begin
        read_count_reg[i] <= read_count_reg[i] + {1'b0, m_rd_valid && (m_rd_id == i[IW-1:0])} -
            {1'b0, s_beat_valid && s_beat_last && (s_beat_id == i[IW-1:0])} -
            {1'b0, s_fault_valid && (s_fault_id == i[IW-1:0])};
      end

      // beats
      if (s_beat_valid && s_beat_error) begin
        failed_reg[s_beat_id] <= 1'b1;
      end
      if (beat_tile) begin
        beats_reg[s_beat_id] <= beat_count + 1'b1;
        if (s_beat_last) begin
          read_busy_reg[s_beat_id] <= 1'b0;
          read_done_reg[s_beat_id] <= 1'b1;
        end
      end
      if (s_fault_valid) begin
        failed_reg[s_fault_id]    <= 1'b1;
        read_busy_reg[s_fault_id] <= 1'b0;
      end

      // installs
      if (pick_inst_taken) begin
        inst_need_reg[pick_line] <= 1'b0;
      end
      for (i = 0; i < ENTRIES; i = i + 1) begin
        inst_busy_reg[i] <= inst_busy_reg[i] +
            {1'b0, pick_inst_taken && (pick_entry == i[IW-1:0])} -
            {1'b0, inst_done_valid && (inst_done_entry == i[IW-1:0])} -
            {1'b0, inst_drop_valid && (inst_drop_entry == i[IW-1:0])};
      end

      // targets
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (s2_alloc && free_idx_reg == i[IW-1:0]) begin
          pending_reg[i] <= {{(PENDING_W - 1) {1'b0}}, 1'b1};
        end else if ((s2_merge && s2_entry == i[IW-1:0]) &&
                     !(fill_done_valid && fill_done_entry == i[IW-1:0])) begin
          pending_reg[i] <= pending_reg[i] + 1'b1;
        end else if (!(s2_merge && s2_entry == i[IW-1:0]) &&
                     (fill_done_valid && fill_done_entry == i[IW-1:0])) begin
          pending_reg[i] <= pending_reg[i] - 1'b1;
        end
      end

      // next free entry
      free_idx_reg <= s2_alloc ? second_free : first_free;
      free_any_reg <= s2_alloc ? second_any : first_any;
    end
  end

  always @(posedge clk) begin
    if (s2_alloc) begin
      entry_slot_reg[free_idx_reg]    <= s2_data[`CTC_REQ_SLOT];
      entry_version_reg[free_idx_reg] <= s2_data[`CTC_REQ_VERSION];
      entry_tile_reg[free_idx_reg]    <= s2_data[`CTC_REQ_TILE];
      entry_ctx_reg[free_idx_reg]     <= s2_ctx;
    end
  end

  // status and error pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg  <= 1'b0;
      err_decode_reg <= 1'b0;
      err_read_reg   <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
      err_decode_reg <= meta_err_decode || (decoded_valid && decoded_error && decoded_tag[SERVICE_SLOT_W+1]);
      err_read_reg <= beat_tile && s_beat_error;
    end
  end

  assign init_done  = init_done_reg;
  assign err_decode = err_decode_reg;
  assign err_read   = err_read_reg;

endmodule
