`include "ctc_defs.vh"

module ctc_l2_xlate #(
    parameter NUM_CTX   = `CTC_NUM_CTX,
    parameter ENTRIES   = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W   = `CTC_MSHR_IDX_W,
    parameter TLB_WAYS  = 8,
    parameter TLB_WAY_W = 3
) (
    input                        clk,
    input                        rst_n,
    input                        enable,
    input  [        NUM_CTX-1:0] cfg_xlate_enable,
    input  [     NUM_CTX*28-1:0] cfg_xlate_base,
    input                        inval_valid,
    input  [        NUM_CTX-1:0] inval_mask,
    output                       inval_done,
    input                        s_rd_valid,
    output [        NUM_CTX-1:0] s_rd_ready,
    input  [        ENTRY_W-1:0] s_rd_id,
    input  [    `CTC_ADDR_W-1:0] s_rd_addr,
    input  [ `CTC_AXI_LEN_W-1:0] s_rd_len,
    input  [     `CTC_CTX_W-1:0] s_rd_ctx,
    input                        s_rd_meta,
    output                       m_rd_valid,
    input  [        NUM_CTX-1:0] m_rd_ready,
    output [        ENTRY_W-1:0] m_rd_id,
    output [    `CTC_ADDR_W-1:0] m_rd_addr,
    output [ `CTC_AXI_LEN_W-1:0] m_rd_len,
    output [     `CTC_CTX_W-1:0] m_rd_ctx,
    input                        s_beat_valid,
    input  [        ENTRY_W-1:0] s_beat_id,
    input  [`CTC_AXI_DATA_W-1:0] s_beat_data,
    input                        s_beat_error,
    input                        s_beat_last,
    output                       m_beat_valid,
    output [        ENTRY_W-1:0] m_beat_id,
    output [`CTC_AXI_DATA_W-1:0] m_beat_data,
    output                       m_beat_error,
    output                       m_beat_last,
    output                       m_fault_valid,
    output [        ENTRY_W-1:0] m_fault_id,
    output [        ENTRIES-1:0] id_hold,
    output                       walk_valid,
    output [     `CTC_CTX_W-1:0] walk_ctx,
    output                       fault_valid,
    output [     `CTC_CTX_W-1:0] fault_ctx,
    output [               23:0] fault_page,
    output [                1:0] fault_kind
);

  localparam CW = `CTC_CTX_W;
  localparam IW = ENTRY_W;
  localparam LEN_W = `CTC_AXI_LEN_W;
  localparam TILE_W = `CTC_TILE_ADDR_W;
  localparam VPN_W = 24;
  localparam TABLE_W = 28;
  localparam PARK_W = TILE_W + LEN_W;

  generate
    if (ENTRIES != (1 << ENTRY_W)) begin : g_entry_check
      ctc_l2_xlate_entry_count_unsupported u_error ();
    end
  endgenerate

  // enable is taken a clock late and gates every port
  reg enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= enable;
    end
  end

  // port sharing
  // the reads of this unit are chosen a clock ahead, and the clock they use is withheld from the
  // MSHR file, so a read shown on s_rd is always passed or taken in its own clock
  reg own_use_reg;

  assign s_rd_ready = m_rd_ready & {NUM_CTX{enable_reg && !own_use_reg}};

  wire s_translate = cfg_xlate_enable[s_rd_ctx] && !s_rd_meta;
  wire pass_valid = s_rd_valid && !s_translate;
  wire accept = s_rd_valid && s_translate;

  // per-id state of held tile reads
  reg [CW-1:0] ctx_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] go_reg;
  reg [ENTRIES-1:0] prio_reg;
  reg [ENTRIES-1:0] wait_reg;
  reg [ENTRIES-1:0] wait_slot_reg;
  reg [ENTRIES-1:0] fail_reg;
  integer i;

  // held reads looked up again, picked among contexts whose port queue is ready
  // A read whose id still has a walk read to send, left by a discarded walk, is not picked, so the
  // walk reads of an id always leave ahead of its tile read.
  wire [ENTRIES-1:0] read_wait;
  reg [ENTRIES-1:0] go_request;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      go_request[i] = go_reg[i] && m_rd_ready[ctx_reg[i]] && !read_wait[i];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the index alone names the read
  wire [ENTRIES-1:0] go_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IW-1:0] go_idx;
  wire go_any;
  wire go_take;
  wire read_req;
  wire read_take;

  ctc_rr_arb #(
      .N    (ENTRIES),
      .IDX_W(IW)
  ) u_go_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (go_request & {ENTRIES{enable_reg}}),
      .advance    (go_take),
      .grant      (go_grant),
      .grant_idx  (go_idx),
      .grant_valid(go_any)
  );

  // a lookup and a walk read alternate when both wait
  reg  turn_reg;
  wire pick_free = enable_reg && !accept;

  assign go_take   = pick_free && go_any && (!read_req || !turn_reg);
  assign read_take = pick_free && read_req && !go_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      own_use_reg <= 1'b0;
      turn_reg    <= 1'b0;
    end else begin
      own_use_reg <= accept || go_take || read_take;
      if (go_take) begin
        turn_reg <= 1'b1;
      end else if (read_take) begin
        turn_reg <= 1'b0;
      end
    end
  end

  // held read fields
  wire [PARK_W-1:0] park_rdata;

  // a register file macro, because in flops the array and its read mux take about 13,000 cells
  ctc_ram_1r1w #(
      .WIDTH     (PARK_W),
      .DEPTH     (ENTRIES),
      .ADDR_W    (IW),
      .FLOP_LIMIT(0)
  ) u_park (
      .clk  (clk),
      .we   (accept),
      .waddr(s_rd_id),
      .wdata({s_rd_addr[`CTC_ADDR_W-1:8], s_rd_len}),
      .re   (go_take),
      .raddr(go_idx),
      .rdata(park_rdata)
  );

  // lookup stage
  reg stage_valid_reg;
  reg stage_held_reg;
  reg [IW-1:0] stage_id_reg;
  reg [CW-1:0] stage_ctx_reg;
  reg [TILE_W-1:0] stage_tile_reg;
  reg [LEN_W-1:0] stage_len_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= accept || go_take;
    end
    stage_held_reg <= !accept;
    if (accept) begin
      stage_id_reg   <= s_rd_id;
      stage_ctx_reg  <= s_rd_ctx;
      stage_tile_reg <= s_rd_addr[`CTC_ADDR_W-1:8];
      stage_len_reg  <= s_rd_len;
    end else if (go_take) begin
      stage_id_reg  <= go_idx;
      stage_ctx_reg <= ctx_reg[go_idx];
    end
  end

  wire [TILE_W-1:0] stage_tile = stage_held_reg ? park_rdata[PARK_W-1:LEN_W] : stage_tile_reg;
  wire [LEN_W-1:0] stage_len = stage_held_reg ? park_rdata[LEN_W-1:0] : stage_len_reg;
  wire [VPN_W-1:0] stage_vpn = stage_tile[TILE_W-1:8];
  wire stage_translate = cfg_xlate_enable[stage_ctx_reg];
  wire tlb_hit;
  wire [VPN_W-1:0] tlb_page;
  /* verilator lint_off UNUSEDSIGNAL */
  // the hit way and the victim are read by the bound checker
  wire [TLB_WAYS-1:0] tlb_way;
  wire [TLB_WAY_W-1:0] tlb_victim;
  /* verilator lint_on UNUSEDSIGNAL */
  wire inst_valid;
  wire [CW-1:0] inst_ctx;
  wire [VPN_W-1:0] inst_vpn;
  wire [VPN_W-1:0] inst_page;

  ctc_l2_xlate_tlb #(
      .NUM_CTX(NUM_CTX),
      .WAYS   (TLB_WAYS),
      .WAY_W  (TLB_WAY_W),
      .VPN_W  (VPN_W),
      .PAGE_W (VPN_W)
  ) u_tlb (
      .clk        (clk),
      .rst_n      (rst_n),
      .look_ctx   (stage_ctx_reg),
      .look_vpn   (stage_vpn),
      .look_hit   (tlb_hit),
      .look_page  (tlb_page),
      .look_way   (tlb_way),
      .inst_valid (inst_valid),
      .inst_ctx   (inst_ctx),
      .inst_vpn   (inst_vpn),
      .inst_page  (inst_page),
      .inst_way   (tlb_victim),
      .inval_valid(inval_valid),
      .inval_mask (inval_mask)
  );

  // The micro-TLB drops the entries of an invalidated context only at the end of the pulse, so a
  // read of that context in the stage during the pulse is looked up again instead of issued.
  wire stage_inval = inval_valid && inval_mask[stage_ctx_reg];
  wire stage_hit = !stage_translate || tlb_hit;
  wire [VPN_W-1:0] stage_page = stage_translate ? tlb_page : stage_vpn;
  wire stage_ready = m_rd_ready[stage_ctx_reg];
  wire stage_issue = stage_valid_reg && stage_hit && stage_ready && !stage_inval;
  wire stage_retry = stage_valid_reg && ((stage_hit && !stage_ready) || stage_inval);
  wire look_valid = stage_valid_reg && !stage_hit && !stage_inval;
  wire stage_prio = prio_reg[stage_id_reg];

  // walks
  wire look_go;
  wire look_fail;
  wire look_wait;
  wire look_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // a start is seen by the bound checker
  wire look_start;
  /* verilator lint_on UNUSEDSIGNAL */
  wire look_queue;
  wire [NUM_CTX-1:0] queue_nonempty;
  wire [NUM_CTX-1:0] pop_ok;
  wire pop_valid;
  wire [CW-1:0] pop_ctx;
  wire [IW-1:0] pop_id;
  wire resolve_valid = stage_valid_reg && stage_prio && (stage_issue || (look_valid && !look_go));
  wire walk_rd_valid;
  wire [IW-1:0] walk_rd_id;
  wire [CW-1:0] walk_rd_ctx;
  wire [`CTC_ADDR_W-1:0] walk_rd_addr;
  wire walk_beat;
  wire done_valid;
  wire [CW-1:0] done_ctx;
  wire done_slot;
  wire done_fault;

  ctc_l2_xlate_walk #(
      .NUM_CTX(NUM_CTX),
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .VPN_W  (VPN_W),
      .TABLE_W(TABLE_W)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_xlate_base(cfg_xlate_base),
      .inval_valid   (inval_valid),
      .inval_mask    (inval_mask),
      .m_rd_ready    (m_rd_ready),
      .look_valid    (look_valid),
      .look_ctx      (stage_ctx_reg),
      .look_vpn      (stage_vpn),
      .look_id       (stage_id_reg),
      .look_prio     (stage_prio),
      .queue_nonempty(queue_nonempty),
      .look_go       (look_go),
      .look_fail     (look_fail),
      .look_wait     (look_wait),
      .look_slot     (look_slot),
      .look_start    (look_start),
      .look_queue    (look_queue),
      .pop_ok        (pop_ok),
      .pop_valid     (pop_valid),
      .pop_ctx       (pop_ctx),
      .resolve_valid (resolve_valid),
      .resolve_ctx   (stage_ctx_reg),
      .read_req      (read_req),
      .read_take     (read_take),
      .rd_valid      (walk_rd_valid),
      .rd_id         (walk_rd_id),
      .rd_ctx        (walk_rd_ctx),
      .rd_addr       (walk_rd_addr),
      .read_wait     (read_wait),
      .walk_beat     (walk_beat),
      .s_beat_id     (s_beat_id),
      .s_beat_data   (s_beat_data),
      .s_beat_error  (s_beat_error),
      .inst_valid    (inst_valid),
      .inst_ctx      (inst_ctx),
      .inst_vpn      (inst_vpn),
      .inst_page     (inst_page),
      .done_valid    (done_valid),
      .done_ctx      (done_ctx),
      .done_slot     (done_slot),
      .done_fault    (done_fault),
      .walk_valid    (walk_valid),
      .walk_ctx      (walk_ctx),
      .fault_valid   (fault_valid),
      .fault_ctx     (fault_ctx),
      .fault_page    (fault_page),
      .fault_kind    (fault_kind)
  );

  // reads waiting for a walk slot, in arrival order per context
  reg [CW-1:0] pop_pick;

  always @(*) begin
    pop_pick = {CW{1'b0}};
    for (i = NUM_CTX - 1; i >= 0; i = i - 1) begin
      if (pop_ok[i]) begin
        pop_pick = i[CW-1:0];
      end
    end
  end

  assign pop_valid = |pop_ok;
  assign pop_ctx   = pop_pick;

  ctc_l2_xlate_queue #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .NUM_CTX(NUM_CTX)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(look_queue),
      .push_id   (stage_id_reg),
      .push_ctx  (stage_ctx_reg),
      .pop_valid (pop_valid),
      .pop_ctx   (pop_ctx),
      .pop_id    (pop_id),
      .nonempty  (queue_nonempty)
  );

  // failed reads, reported one per clock
  reg [IW-1:0] fail_pick;
  reg m_fault_valid_reg;
  reg [IW-1:0] m_fault_id_reg;
  wire fail_any = |fail_reg;

  always @(*) begin
    fail_pick = {IW{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (fail_reg[i]) begin
        fail_pick = i[IW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_fault_valid_reg <= 1'b0;
    end else begin
      m_fault_valid_reg <= fail_any;
    end
    m_fault_id_reg <= fail_pick;
  end

  // per-id state
  reg [ENTRIES-1:0] stage_here;
  reg [ENTRIES-1:0] done_here;
  reg [ENTRIES-1:0] discard_here;
  reg [ENTRIES-1:0] go_next;
  reg [ENTRIES-1:0] prio_next;
  reg [ENTRIES-1:0] wait_next;
  reg [ENTRIES-1:0] wait_slot_next;
  reg [ENTRIES-1:0] fail_next;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      stage_here[i] = stage_valid_reg && (stage_id_reg == i[IW-1:0]);
      done_here[i] = wait_reg[i] && done_valid && (ctx_reg[i] == done_ctx) &&
          (wait_slot_reg[i] == done_slot);
      discard_here[i] = wait_reg[i] && inval_valid && inval_mask[ctx_reg[i]];

      go_next[i] = (go_reg[i] && !(go_take && (go_idx == i[IW-1:0]))) ||
          (stage_here[i] && (stage_retry || look_go)) || (done_here[i] && !done_fault) ||
          discard_here[i] || (pop_valid && (pop_id == i[IW-1:0]));
      prio_next[i] = (prio_reg[i] && !(stage_here[i] && resolve_valid)) ||
          (pop_valid && (pop_id == i[IW-1:0]));
      wait_next[i] = (wait_reg[i] && !done_here[i] && !discard_here[i]) ||
          (stage_here[i] && look_wait);
      wait_slot_next[i] = (stage_here[i] && look_wait) ? look_slot : wait_slot_reg[i];
      fail_next[i] = (fail_reg[i] && !(fail_pick == i[IW-1:0])) ||
          (done_here[i] && done_fault) || (stage_here[i] && look_fail);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      go_reg        <= {ENTRIES{1'b0}};
      prio_reg      <= {ENTRIES{1'b0}};
      wait_reg      <= {ENTRIES{1'b0}};
      wait_slot_reg <= {ENTRIES{1'b0}};
      fail_reg      <= {ENTRIES{1'b0}};
    end else begin
      go_reg        <= go_next;
      prio_reg      <= prio_next;
      wait_reg      <= wait_next;
      wait_slot_reg <= wait_slot_next;
      fail_reg      <= fail_next;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      ctx_reg[s_rd_id] <= s_rd_ctx;
    end
  end

  // memory port reads
  assign m_rd_valid = pass_valid || stage_issue || walk_rd_valid;
  assign m_rd_id = stage_issue ? stage_id_reg : walk_rd_valid ? walk_rd_id : s_rd_id;
  assign m_rd_ctx = stage_issue ? stage_ctx_reg : walk_rd_valid ? walk_rd_ctx : s_rd_ctx;
  assign m_rd_addr = stage_issue ? {stage_page, stage_tile[7:0], 8'h00} :
      walk_rd_valid ? walk_rd_addr : s_rd_addr;
  assign m_rd_len = stage_issue ? stage_len : walk_rd_valid ? {LEN_W{1'b0}} : s_rd_len;

  // beats and the invalidation drain
  wire [ENTRIES-1:0] walk_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // drain state for the bound checker
  wire [ENTRIES-1:0] translated_out;
  wire [ENTRIES-1:0] drain_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  ctc_l2_xlate_track #(
      .ENTRIES(ENTRIES),
      .ENTRY_W(ENTRY_W),
      .NUM_CTX(NUM_CTX)
  ) u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_valid     (m_rd_valid),
      .issue_id        (m_rd_id),
      .issue_ctx       (m_rd_ctx),
      .issue_walk      (walk_rd_valid),
      .issue_translated(stage_issue && stage_translate),
      .s_beat_valid    (s_beat_valid),
      .s_beat_id       (s_beat_id),
      .s_beat_last     (s_beat_last),
      .walk_beat       (walk_beat),
      .walk_out        (walk_out),
      .translated_out  (translated_out),
      .drain_wait      (drain_wait),
      .inval_valid     (inval_valid),
      .inval_mask      (inval_mask),
      .inval_done      (inval_done)
  );

  assign m_beat_valid = s_beat_valid && !walk_beat;
  assign m_beat_id = s_beat_id;
  assign m_beat_data = s_beat_data;
  assign m_beat_error = s_beat_error;
  assign m_beat_last = s_beat_last;

  assign m_fault_valid = m_fault_valid_reg;
  assign m_fault_id = m_fault_id_reg;
  assign id_hold = walk_out | read_wait;

endmodule
