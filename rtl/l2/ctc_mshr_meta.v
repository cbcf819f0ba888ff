`include "ctc_defs.vh"

module ctc_mshr_meta #(
    parameter ENTRIES  = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W  = `CTC_MSHR_IDX_W,
    parameter NUM_CTX  = `CTC_NUM_CTX,
    parameter LINE_W   = `CTC_ADDR_W - 5,
    parameter NIBBLE_W = 6,
    parameter CODE_W   = 4,
    parameter SLOTS    = 8,
    parameter SLOT_W   = 3
) (
    input                            clk,
    input                            rst_n,
    input                            bcast_apply,
    input      [    `CTC_SLOT_W-1:0] bcast_slot,
    // decision stage
    input                            d_valid,
    input      [         LINE_W-1:0] d_line,
    input      [    `CTC_SLOT_W-1:0] d_slot,
    input      [     `CTC_VER_W-1:0] d_version,
    input                            d_alloc,
    input      [        ENTRY_W-1:0] d_entry,
    input                            d_outdated,
    input      [     `CTC_CTX_W-1:0] d_ctx,
    input      [       NIBBLE_W-1:0] d_nibble,
    // resolve stage, one clock after the decision
    input                            look_valid,
    input                            look_hit,
    input      [         CODE_W-1:0] look_code,
    output                           r_push,
    // entry views
    input      [        ENTRIES-1:0] entry_outdated,
    output     [        ENTRIES-1:0] code_known,
    output     [ ENTRIES*CODE_W-1:0] code,
    output     [        ENTRIES-1:0] long_read,
    output     [        ENTRIES-1:0] meta_queued,
    output     [        ENTRIES-1:0] meta_busy,
    output     [        ENTRIES-1:0] meta_wait,
    output reg [        ENTRIES-1:0] fail_set,
    // read issue and beats
    input                            issue_meta,
    input      [        ENTRY_W-1:0] issue_entry,
    output     [         LINE_W-1:0] issue_line,
    input      [     `CTC_CTX_W-1:0] issue_ctx,
    input                            head_load,
    input      [        ENTRY_W-1:0] head_load_entry,
    input                            head_push,
    input      [     `CTC_CTX_W-1:0] push_ctx,
    input                            s_beat_valid,
    input      [        ENTRY_W-1:0] s_beat_id,
    input      [`CTC_AXI_DATA_W-1:0] s_beat_data,
    input                            s_beat_error,
    output                           beat_meta,
    // install into the metadata cache
    output                           m_inst_valid,
    input                            m_inst_ready,
    output     [         LINE_W-1:0] m_inst_line,
    output     [    `CTC_SLOT_W-1:0] m_inst_slot,
    output     [     `CTC_VER_W-1:0] m_inst_version,
    output     [     `CTC_CTX_W-1:0] m_inst_ctx,
    output     [`CTC_AXI_DATA_W-1:0] m_inst_data,
    output     [         SLOT_W-1:0] m_inst_tag,
    input                            s_inst_done_valid,
    input      [         SLOT_W-1:0] s_inst_done_tag,
    // errors
    output reg                       err_decode,
    output reg                       err_meta_read
);

  localparam IW = ENTRY_W;
  localparam CW = `CTC_CTX_W;
  localparam KEY_W = LINE_W + `CTC_SLOT_W + `CTC_VER_W;
  localparam [CODE_W-1:0] CODE_RAW = `CTC_META_RAW;
  localparam [CODE_W-1:0] CODE_CONSTANT = `CTC_META_CONSTANT;

  integer i;
  integer t;
  integer c;

  // per-entry state
  reg [ENTRIES-1:0] known_reg;
  reg [ENTRIES-1:0] long_reg;
  reg [ENTRIES-1:0] queued_reg;
  reg [ENTRIES-1:0] busy_reg;
  reg [ENTRIES-1:0] wait_reg;
  reg [ENTRIES-1:0] owner_reg;
  reg [CODE_W-1:0] code_reg[0:ENTRIES-1];
  reg [SLOT_W-1:0] table_of_reg[0:ENTRIES-1];
  reg [NIBBLE_W-1:0] nibble_reg[0:ENTRIES-1];

  // lines in flight
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS-1:0] slot_dead_reg;
  reg [SLOTS-1:0] slot_data_reg;
  reg [SLOTS-1:0] slot_error_reg;
  reg [SLOTS-1:0] slot_inst_reg;
  reg [KEY_W-1:0] slot_key_reg[0:SLOTS-1];
  reg [`CTC_CTX_W-1:0] slot_ctx_reg[0:SLOTS-1];
  reg [`CTC_AXI_DATA_W-1:0] slot_line_reg[0:SLOTS-1];

  // resolve stage registers
  reg r_valid_reg;
  reg r_outdated_reg;
  reg [IW-1:0] r_entry_reg;
  reg [KEY_W-1:0] r_key_reg;
  reg [`CTC_CTX_W-1:0] r_ctx_reg;
  reg r_match_reg;
  reg [SLOT_W-1:0] r_match_slot_reg;

  wire [KEY_W-1:0] d_key = {d_line, d_slot, d_version};

  // resolve stage
  wire r_stale = r_outdated_reg || (bcast_apply && (r_key_reg[`CTC_VER_W+:`CTC_SLOT_W] == bcast_slot));
  wire r_hit = look_valid && look_hit && !r_stale;
  wire r_join = !r_hit && !r_stale && r_match_reg;
  reg [SLOT_W-1:0] free_slot;
  reg free_any;
  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    free_any  = 1'b0;
    for (t = SLOTS - 1; t >= 0; t = t - 1) begin
      if (!slot_valid_reg[t]) begin
        free_slot = t[SLOT_W-1:0];
        free_any  = 1'b1;
      end
    end
  end
  wire r_own = !r_hit && !r_join;
  wire r_register = r_valid_reg && r_own && !r_stale && free_any;
  wire r_reserved = r_hit && (look_code > CODE_RAW);
  wire r_fetch = !r_hit || ((look_code != CODE_CONSTANT) && !r_reserved);

  assign r_push = r_valid_reg && r_fetch;

  // lookup against the lines in flight, with the registration of this clock forwarded
  reg [SLOTS-1:0] d_match_vec;
  reg d_match;
  reg [SLOT_W-1:0] d_match_slot;
  always @(*) begin
    d_match_vec  = {SLOTS{1'b0}};
    d_match      = 1'b0;
    d_match_slot = {SLOT_W{1'b0}};
    for (t = 0; t < SLOTS; t = t + 1) begin
      d_match_vec[t] = slot_valid_reg[t] && !slot_dead_reg[t] && (slot_key_reg[t] == d_key);
      if (d_match_vec[t]) begin
        d_match      = 1'b1;
        d_match_slot = t[SLOT_W-1:0];
      end
    end
    if (r_register && (r_key_reg == d_key)) begin
      d_match_vec[free_slot] = 1'b1;
      d_match = 1'b1;
      d_match_slot = free_slot;
    end
    if (!d_valid) begin
      d_match_vec = {SLOTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= d_valid && d_alloc;
    end
    r_outdated_reg   <= d_outdated || (bcast_apply && (d_slot == bcast_slot));
    r_entry_reg      <= d_entry;
    r_key_reg        <= d_key;
    r_ctx_reg        <= d_ctx;
    r_match_reg      <= d_match;
    r_match_slot_reg <= d_match_slot;
  end

  // owner beat, registered before it is used
  assign beat_meta = s_beat_valid && busy_reg[s_beat_id];
  reg o_valid_reg;
  reg o_error_reg;
  reg [IW-1:0] o_entry_reg;
  reg [`CTC_AXI_DATA_W-1:0] o_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      o_valid_reg <= 1'b0;
    end else begin
      o_valid_reg <= beat_meta;
    end
    o_error_reg <= s_beat_error;
    o_entry_reg <= s_beat_id;
    o_data_reg  <= s_beat_data;
  end

  wire [CODE_W-1:0] o_code = o_data_reg[nibble_reg[o_entry_reg]*CODE_W+:CODE_W];
  wire o_owner = owner_reg[o_entry_reg];
  wire [SLOT_W-1:0] o_slot = table_of_reg[o_entry_reg];
  wire o_install = o_valid_reg && o_owner && !o_error_reg && !slot_dead_reg[o_slot] &&
      !entry_outdated[o_entry_reg] &&
      !(bcast_apply && (slot_key_reg[o_slot][`CTC_VER_W+:`CTC_SLOT_W] == bcast_slot));

  assign m_inst_valid = o_install;
  assign m_inst_line = slot_key_reg[o_slot][KEY_W-1-:LINE_W];
  assign m_inst_slot = slot_key_reg[o_slot][`CTC_VER_W+:`CTC_SLOT_W];
  assign m_inst_version = slot_key_reg[o_slot][`CTC_VER_W-1:0];
  assign m_inst_ctx = slot_ctx_reg[o_slot];
  assign m_inst_data = o_data_reg;
  assign m_inst_tag = o_slot;

  // waiters resolve one per clock from the line held in their slot
  reg [ENTRIES-1:0] resolvable;
  reg [IW-1:0] res_pick;
  reg res_any;
  reg res_valid_reg;
  reg [IW-1:0] res_entry_reg;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      resolvable[i] = wait_reg[i] && slot_data_reg[table_of_reg[i]] &&
          !(res_valid_reg && (res_entry_reg == i[IW-1:0]));
    end
    res_pick = {IW{1'b0}};
    res_any  = 1'b0;
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (resolvable[i]) begin
        res_pick = i[IW-1:0];
        res_any  = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= res_any;
    end
    res_entry_reg <= res_pick;
  end

  wire [SLOT_W-1:0] res_slot = table_of_reg[res_entry_reg];
  wire res_error = slot_error_reg[res_slot];
  wire [CODE_W-1:0] res_code = slot_line_reg[res_slot][nibble_reg[res_entry_reg]*CODE_W+:CODE_W];

  // a slot is kept until its line is visible in the cache and no waiter or joiner needs it
  reg [SLOTS-1:0] slot_waited;
  reg [SLOTS-1:0] slot_release;
  always @(*) begin
    for (t = 0; t < SLOTS; t = t + 1) begin
      slot_waited[t] = 1'b0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (wait_reg[i] && (table_of_reg[i] == t[SLOT_W-1:0])) begin
          slot_waited[t] = 1'b1;
        end
      end
      slot_release[t] = slot_valid_reg[t] && slot_data_reg[t] && !slot_inst_reg[t] &&
          !slot_waited[t] && !d_match_vec[t] &&
          !(r_valid_reg && r_join && (r_match_slot_reg == t[SLOT_W-1:0])) &&
          !(o_valid_reg && o_owner && (o_slot == t[SLOT_W-1:0]));
    end
  end

  // slot state
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      slot_dead_reg  <= {SLOTS{1'b0}};
      slot_data_reg  <= {SLOTS{1'b0}};
      slot_error_reg <= {SLOTS{1'b0}};
      slot_inst_reg  <= {SLOTS{1'b0}};
    end else begin
      for (t = 0; t < SLOTS; t = t + 1) begin
        if (slot_release[t]) begin
          slot_valid_reg[t] <= 1'b0;
        end
        if (bcast_apply && (slot_key_reg[t][`CTC_VER_W+:`CTC_SLOT_W] == bcast_slot)) begin
          slot_dead_reg[t] <= 1'b1;
        end
        if (s_inst_done_valid && (s_inst_done_tag == t[SLOT_W-1:0])) begin
          slot_inst_reg[t] <= 1'b0;
        end
      end
      if (o_valid_reg && o_owner) begin
        slot_data_reg[o_slot]  <= 1'b1;
        slot_error_reg[o_slot] <= o_error_reg;
        if (o_error_reg) begin
          slot_dead_reg[o_slot] <= 1'b1;
        end
        if (o_install) begin
          slot_inst_reg[o_slot] <= 1'b1;
        end
      end
      if (r_register) begin
        slot_valid_reg[free_slot] <= 1'b1;
        slot_dead_reg[free_slot]  <= 1'b0;
        slot_data_reg[free_slot]  <= 1'b0;
        slot_error_reg[free_slot] <= 1'b0;
        slot_inst_reg[free_slot]  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (r_register) begin
      slot_key_reg[free_slot] <= r_key_reg;
      slot_ctx_reg[free_slot] <= r_ctx_reg;
    end
    if (o_valid_reg && o_owner) begin
      slot_line_reg[o_slot] <= o_data_reg;
    end
  end

  // entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg  <= {ENTRIES{1'b0}};
      long_reg   <= {ENTRIES{1'b0}};
      queued_reg <= {ENTRIES{1'b0}};
      busy_reg   <= {ENTRIES{1'b0}};
      wait_reg   <= {ENTRIES{1'b0}};
      owner_reg  <= {ENTRIES{1'b0}};
    end else begin
      if (d_valid && d_alloc) begin
        known_reg[d_entry]  <= 1'b0;
        queued_reg[d_entry] <= 1'b0;
        busy_reg[d_entry]   <= 1'b0;
        wait_reg[d_entry]   <= 1'b0;
        owner_reg[d_entry]  <= 1'b0;
      end

      if (r_valid_reg) begin
        known_reg[r_entry_reg]  <= r_hit;
        long_reg[r_entry_reg]   <= !r_hit;
        queued_reg[r_entry_reg] <= r_own;
        busy_reg[r_entry_reg]   <= r_own;
        wait_reg[r_entry_reg]   <= r_join;
        owner_reg[r_entry_reg]  <= r_register;
      end

      if (issue_meta) begin
        queued_reg[issue_entry] <= 1'b0;
      end

      if (beat_meta) begin
        busy_reg[s_beat_id] <= 1'b0;
      end

      if (o_valid_reg) begin
        known_reg[o_entry_reg] <= !o_error_reg;
      end

      if (res_valid_reg) begin
        wait_reg[res_entry_reg]  <= 1'b0;
        known_reg[res_entry_reg] <= !res_error;
      end
    end
  end

  always @(posedge clk) begin
    if (d_valid && d_alloc) begin
      nibble_reg[d_entry] <= d_nibble;
    end
    if (r_valid_reg) begin
      code_reg[r_entry_reg] <= look_code;
      table_of_reg[r_entry_reg] <= r_register ? free_slot : r_match_slot_reg;
    end
    if (o_valid_reg) begin
      code_reg[o_entry_reg] <= o_code;
    end
    if (res_valid_reg) begin
      code_reg[res_entry_reg] <= res_code;
    end
  end

  // metadata line of every entry, and of every read queue head
  // The table is read when an entry moves up to the head of its queue. The head can issue in the
  // next clock, when the registered read returns, so the line is taken from the read data in that
  // clock and from the context's head register after it. A push into an empty queue takes the
  // line from the resolve stage, where the table write of the decision stage has just landed.
  wire [LINE_W-1:0] loaded_line;
  wire [LINE_W-1:0] r_line = r_key_reg[KEY_W-1-:LINE_W];
  reg load_valid_reg;
  reg [CW-1:0] load_ctx_reg;
  reg [LINE_W-1:0] head_line_reg[0:NUM_CTX-1];

  ctc_ram_1r1w #(
      .WIDTH     (LINE_W),
      .DEPTH     (ENTRIES),
      .ADDR_W    (ENTRY_W),
      .FLOP_LIMIT(0)
  ) u_lines (
      .clk  (clk),
      .we   (d_valid && d_alloc),
      .waddr(d_entry),
      .wdata(d_line),
      .re   (head_load),
      .raddr(head_load_entry),
      .rdata(loaded_line)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid_reg <= 1'b0;
    end else begin
      load_valid_reg <= head_load;
    end
    load_ctx_reg <= issue_ctx;
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (head_push && (push_ctx == c[CW-1:0])) begin
        head_line_reg[c] <= r_line;
      end else if (load_valid_reg && (load_ctx_reg == c[CW-1:0])) begin
        head_line_reg[c] <= loaded_line;
      end
    end
  end

  wire load_bypass = load_valid_reg && (load_ctx_reg == issue_ctx);

  // failures and error pulses
  wire o_reserved = o_valid_reg && !o_error_reg && (o_code > CODE_RAW);
  wire res_reserved = res_valid_reg && !res_error && (res_code > CODE_RAW);

  always @(*) begin
    fail_set = {ENTRIES{1'b0}};
    if (r_valid_reg && r_reserved) begin
      fail_set[r_entry_reg] = 1'b1;
    end
    if (o_valid_reg && (o_error_reg || o_reserved)) begin
      fail_set[o_entry_reg] = 1'b1;
    end
    if (res_valid_reg && (res_error || res_reserved)) begin
      fail_set[res_entry_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_decode    <= 1'b0;
      err_meta_read <= 1'b0;
    end else begin
      err_decode    <= (r_valid_reg && r_reserved) || o_reserved || res_reserved;
      err_meta_read <= o_valid_reg && o_error_reg;
    end
  end

  // views
  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_code
      assign code[g*CODE_W+:CODE_W] = code_reg[g];
    end
  endgenerate

  assign code_known  = known_reg;
  assign long_read   = long_reg;
  assign meta_queued = queued_reg;
  assign meta_busy   = busy_reg;
  assign meta_wait   = wait_reg;
  assign issue_line  = load_bypass ? loaded_line : head_line_reg[issue_ctx];

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ready = m_inst_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
