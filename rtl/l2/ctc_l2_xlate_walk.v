`include "ctc_defs.vh"

module ctc_l2_xlate_walk #(
    parameter NUM_CTX = `CTC_NUM_CTX,
    parameter ENTRIES = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W = `CTC_MSHR_IDX_W,
    parameter VPN_W   = 24,
    parameter TABLE_W = 28
) (
    input                            clk,
    input                            rst_n,
    input      [NUM_CTX*TABLE_W-1:0] cfg_xlate_base,
    input                            inval_valid,
    input      [        NUM_CTX-1:0] inval_mask,
    input      [        NUM_CTX-1:0] m_rd_ready,
    // a tile read that missed its micro-TLB
    input                            look_valid,
    input      [     `CTC_CTX_W-1:0] look_ctx,
    input      [          VPN_W-1:0] look_vpn,
    input      [        ENTRY_W-1:0] look_id,
    input                            look_prio,
    input      [        NUM_CTX-1:0] queue_nonempty,
    output                           look_go,
    output                           look_fail,
    output                           look_wait,
    output                           look_slot,
    output                           look_start,
    output                           look_queue,
    // slots handed to the heads of the context queues
    output     [        NUM_CTX-1:0] pop_ok,
    input                            pop_valid,
    input      [     `CTC_CTX_W-1:0] pop_ctx,
    input                            resolve_valid,
    input      [     `CTC_CTX_W-1:0] resolve_ctx,
    // walk reads
    output                           read_req,
    input                            read_take,
    output                           rd_valid,
    output     [        ENTRY_W-1:0] rd_id,
    output     [     `CTC_CTX_W-1:0] rd_ctx,
    output     [    `CTC_ADDR_W-1:0] rd_addr,
    output reg [        ENTRIES-1:0] read_wait,
    // walk beats
    input                            walk_beat,
    input      [        ENTRY_W-1:0] s_beat_id,
    input      [`CTC_AXI_DATA_W-1:0] s_beat_data,
    input                            s_beat_error,
    // answers
    output                           inst_valid,
    output     [     `CTC_CTX_W-1:0] inst_ctx,
    output     [          VPN_W-1:0] inst_vpn,
    output     [          VPN_W-1:0] inst_page,
    output                           done_valid,
    output     [     `CTC_CTX_W-1:0] done_ctx,
    output                           done_slot,
    output                           done_fault,
    // statistics and fault record
    output                           walk_valid,
    output     [     `CTC_CTX_W-1:0] walk_ctx,
    output                           fault_valid,
    output     [     `CTC_CTX_W-1:0] fault_ctx,
    output     [          VPN_W-1:0] fault_page,
    output     [                1:0] fault_kind
);

  localparam CW = `CTC_CTX_W;
  localparam SLOTS = 2 * NUM_CTX;
  localparam SLOT_W = CW + 1;
  localparam BEAT_ADDR_W = `CTC_ADDR_W - 5;
  localparam TAG_W = 12;
  localparam PROMISE_W = 2;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SLOT_FREE = 2'd0;
  localparam [STATE_W-1:0] SLOT_READ = 2'd1;
  localparam [STATE_W-1:0] SLOT_WAIT = 2'd2;

  localparam [1:0] FAULT_LEVEL1 = 2'd0;
  localparam [1:0] FAULT_LEVEL2 = 2'd1;
  localparam [1:0] FAULT_READ = 2'd2;

  // page table entry fields
  localparam ENTRY_VALID = 0;
  localparam TABLE_LSB = 12;
  localparam PAGE_LSB = 16;

  generate
    if (NUM_CTX != (1 << CW)) begin : g_ctx_check
      ctc_l2_xlate_walk_ctx_count_unsupported u_error ();
    end
  endgenerate

  // slots, two per context, slot 2c+k
  reg [STATE_W-1:0] state_reg[0:SLOTS-1];
  reg [SLOTS-1:0] level_reg;
  reg [SLOTS-1:0] zombie_reg;
  reg [SLOTS-1:0] younger_reg;
  reg [VPN_W-1:0] vpn_reg[0:SLOTS-1];
  reg [ENTRY_W-1:0] id_reg[0:SLOTS-1];
  reg [BEAT_ADDR_W-1:0] addr_reg[0:SLOTS-1];

  // cached level-1 entry per context
  reg [NUM_CTX-1:0] l1_valid_reg;
  reg [TAG_W-1:0] l1_tag_reg[0:NUM_CTX-1];
  reg [TABLE_W-1:0] l1_table_reg[0:NUM_CTX-1];

  reg [PROMISE_W-1:0] promised_reg[0:NUM_CTX-1];

  reg pick_valid_reg;
  reg [SLOT_W-1:0] pick_reg;

  integer s;
  integer c;

  // walk read address, as a beat address, from a table base and the 10 upper bits of the entry index
  function automatic [BEAT_ADDR_W-1:0] table_addr;
    input [TABLE_W-1:0] base;
    input [9:0] index;
    begin
      table_addr = {base + {{(TABLE_W - 3) {1'b0}}, index[9:7]}, index[6:0]};
    end
  endfunction

  // slot views
  reg [SLOTS-1:0] slot_free;
  reg [SLOTS-1:0] slot_live;
  reg [SLOTS-1:0] blocked;
  reg [SLOTS-1:0] candidate;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_free[s] = state_reg[s] == SLOT_FREE;
      slot_live[s] = !slot_free[s] && !zombie_reg[s];
      // a walk read waits until an older one under the same id has returned
      blocked[s] = younger_reg[s] && !slot_free[s^1] && (id_reg[s^1] == id_reg[s]);
      candidate[s] = (state_reg[s] == SLOT_READ) && m_rd_ready[s/2] && !blocked[s] &&
          !(pick_valid_reg && (pick_reg == s[SLOT_W-1:0]));
    end
  end

  always @(*) begin
    read_wait = {ENTRIES{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (state_reg[s] == SLOT_READ) begin
        read_wait[id_reg[s]] = 1'b1;
      end
    end
  end

  // walk beat
  reg [ SLOTS-1:0] beat_match;
  reg [SLOT_W-1:0] beat_slot;

  always @(*) begin
    beat_slot = {SLOT_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      beat_match[s] = walk_beat && (state_reg[s] == SLOT_WAIT) && (id_reg[s] == s_beat_id);
      if (beat_match[s]) begin
        beat_slot = s[SLOT_W-1:0];
      end
    end
  end

  wire beat_any = |beat_match;
  wire [CW-1:0] beat_ctx = beat_slot[SLOT_W-1:1];
  wire [VPN_W-1:0] beat_vpn = vpn_reg[beat_slot];
  wire beat_level = level_reg[beat_slot];
  wire [1:0] beat_word = beat_level ? beat_vpn[1:0] : beat_vpn[13:12];
  wire [63:0] beat_entry = s_beat_data[beat_word*64+:64];
  wire beat_entry_valid = beat_entry[ENTRY_VALID];
  wire [TABLE_W-1:0] beat_table = beat_entry[TABLE_LSB+:TABLE_W];
  wire beat_discard = zombie_reg[beat_slot] || (inval_valid && inval_mask[beat_ctx]);
  wire beat_live = beat_any && !beat_discard;
  wire beat_next_level = beat_live && !s_beat_error && !beat_level && beat_entry_valid;

  assign done_valid = beat_live && !beat_next_level;
  assign done_fault = s_beat_error || !beat_entry_valid;
  assign done_ctx   = beat_ctx;
  assign done_slot  = beat_slot[0];

  assign inst_valid = done_valid && !done_fault;
  assign inst_ctx   = beat_ctx;
  assign inst_vpn   = beat_vpn;
  assign inst_page  = beat_entry[PAGE_LSB+:VPN_W];

  // lookup of a miss against its context's slots
  wire [SLOT_W-1:0] look_base = {look_ctx, 1'b0};
  wire [1:0] look_match;
  wire [1:0] look_free;

  assign look_match[0] = slot_live[look_base] && (vpn_reg[look_base] == look_vpn);
  assign look_match[1] = slot_live[look_base+1] && (vpn_reg[look_base+1] == look_vpn);
  assign look_free[0]  = slot_free[look_base];
  assign look_free[1]  = slot_free[look_base+1];

  wire look_inval = inval_valid && inval_mask[look_ctx];
  wire look_joins = |look_match;
  wire join_slot = look_match[1];
  wire join_done = done_valid && (done_ctx == look_ctx) && (done_slot == join_slot);
  wire [1:0] free_count = {1'b0, look_free[0]} + {1'b0, look_free[1]};
  wire can_start = look_prio ? (free_count != 2'd0) :
      (!queue_nonempty[look_ctx] && (free_count > promised_reg[look_ctx]));
  wire start_slot = !look_free[0];
  wire look_l1_hit = l1_valid_reg[look_ctx] && (l1_tag_reg[look_ctx] == look_vpn[23:12]);

  assign look_go = look_valid && (look_inval || (look_joins && join_done && !done_fault));
  assign look_fail = look_valid && !look_inval && look_joins && join_done && done_fault;
  assign look_start = look_valid && !look_inval && !look_joins && can_start;
  assign look_wait = look_valid && !look_inval && ((look_joins && !join_done) || (!look_joins && can_start));
  assign look_slot = look_joins ? join_slot : start_slot;
  assign look_queue = look_valid && !look_inval && !look_joins && !can_start;

  wire [SLOT_W-1:0] start_index = {look_ctx, start_slot};
  wire [BEAT_ADDR_W-1:0] start_addr = look_l1_hit ? table_addr(
      l1_table_reg[look_ctx], look_vpn[11:2]
  ) : table_addr(
      cfg_xlate_base[look_ctx*TABLE_W+:TABLE_W], look_vpn[23:14]
  );

  // walk read pick, a clock ahead of the read
  /* verilator lint_off UNUSEDSIGNAL */
  // the index alone names the slot
  wire [SLOTS-1:0] pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] pick_idx;
  wire pick_any;

  ctc_rr_arb #(
      .N    (SLOTS),
      .IDX_W(SLOT_W)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (candidate),
      .advance    (read_take),
      .grant      (pick_grant),
      .grant_idx  (pick_idx),
      .grant_valid(pick_any)
  );

  assign read_req = pick_any;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg <= read_take && pick_any;
    end
    if (read_take) begin
      pick_reg <= pick_idx;
    end
  end

  assign rd_valid = pick_valid_reg && (state_reg[pick_reg] == SLOT_READ) &&
      m_rd_ready[pick_reg[SLOT_W-1:1]] && !blocked[pick_reg];
  assign rd_id = id_reg[pick_reg];
  assign rd_ctx = pick_reg[SLOT_W-1:1];
  assign rd_addr = {addr_reg[pick_reg], 5'd0};

  // slot state
  reg [STATE_W-1:0] state_next  [0:SLOTS-1];
  reg [  SLOTS-1:0] level_next;
  reg [  SLOTS-1:0] zombie_next;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      state_next[s]  = state_reg[s];
      level_next[s]  = level_reg[s];
      zombie_next[s] = zombie_reg[s];
      if (look_start && (start_index == s[SLOT_W-1:0])) begin
        state_next[s]  = SLOT_READ;
        level_next[s]  = look_l1_hit;
        zombie_next[s] = 1'b0;
      end
      if (rd_valid && (pick_reg == s[SLOT_W-1:0])) begin
        state_next[s] = SLOT_WAIT;
      end
      if (beat_match[s]) begin
        if (beat_next_level) begin
          state_next[s] = SLOT_READ;
          level_next[s] = 1'b1;
        end else begin
          state_next[s]  = SLOT_FREE;
          zombie_next[s] = 1'b0;
        end
      end
      if (inval_valid && inval_mask[s/2] && (state_next[s] != SLOT_FREE)) begin
        zombie_next[s] = 1'b1;
      end
    end
  end

  // a walk started beside a discarded one of the same id is the younger of the two
  reg [SLOTS-1:0] younger_next;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (look_start && (start_index == s[SLOT_W-1:0])) begin
        younger_next[s] = (state_next[s^1] != SLOT_FREE) && (id_reg[s^1] == look_id);
      end else begin
        younger_next[s] = younger_reg[s] && (state_next[s^1] != SLOT_FREE);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg   <= {SLOTS{1'b0}};
      zombie_reg  <= {SLOTS{1'b0}};
      younger_reg <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        state_reg[s] <= SLOT_FREE;
      end
    end else begin
      level_reg   <= level_next;
      zombie_reg  <= zombie_next;
      younger_reg <= younger_next;
      for (s = 0; s < SLOTS; s = s + 1) begin
        state_reg[s] <= state_next[s];
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (look_start && (start_index == s[SLOT_W-1:0])) begin
        vpn_reg[s]  <= look_vpn;
        id_reg[s]   <= look_id;
        addr_reg[s] <= start_addr;
      end else if (beat_next_level && (beat_slot == s[SLOT_W-1:0])) begin
        addr_reg[s] <= table_addr(beat_table, beat_vpn[11:2]);
      end
    end
  end

  // cached level-1 entries
  wire [NUM_CTX-1:0] l1_fill = {{(NUM_CTX - 1) {1'b0}}, beat_next_level} << beat_ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_valid_reg <= {NUM_CTX{1'b0}};
    end else begin
      l1_valid_reg <= (l1_valid_reg | l1_fill) & ~(inval_mask &{NUM_CTX{inval_valid}});
    end
  end

  always @(posedge clk) begin
    if (beat_next_level) begin
      l1_tag_reg[beat_ctx]   <= beat_vpn[VPN_W-1:VPN_W-TAG_W];
      l1_table_reg[beat_ctx] <= beat_table;
    end
  end

  // slots promised to queue heads
  reg [NUM_CTX-1:0] pop_room;
  reg [1:0] ctx_free;

  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      ctx_free = {1'b0, slot_free[2*c]} + {1'b0, slot_free[2*c+1]};
      pop_room[c] = queue_nonempty[c] && (ctx_free > promised_reg[c]) &&
          !(look_valid && (look_ctx == c[CW-1:0]));
    end
  end

  assign pop_ok = pop_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        promised_reg[c] <= {PROMISE_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        promised_reg[c] <= promised_reg[c] + {1'b0, pop_valid && (pop_ctx == c[CW-1:0])} -
            {1'b0, resolve_valid && (resolve_ctx == c[CW-1:0])};
      end
    end
  end

  // walk and fault reports
  reg walk_valid_reg;
  reg [CW-1:0] walk_ctx_reg;
  reg fault_valid_reg;
  reg [CW-1:0] fault_ctx_reg;
  reg [VPN_W-1:0] fault_page_reg;
  reg [1:0] fault_kind_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_reg  <= 1'b0;
      fault_valid_reg <= 1'b0;
    end else begin
      walk_valid_reg  <= look_start;
      fault_valid_reg <= done_valid && done_fault;
    end
    walk_ctx_reg   <= look_ctx;
    fault_ctx_reg  <= beat_ctx;
    fault_page_reg <= beat_vpn;
    fault_kind_reg <= s_beat_error ? FAULT_READ : beat_level ? FAULT_LEVEL2 : FAULT_LEVEL1;
  end

  assign walk_valid  = walk_valid_reg;
  assign walk_ctx    = walk_ctx_reg;
  assign fault_valid = fault_valid_reg;
  assign fault_ctx   = fault_ctx_reg;
  assign fault_page  = fault_page_reg;
  assign fault_kind  = fault_kind_reg;

endmodule
