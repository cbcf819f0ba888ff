`include "ctc_defs.vh"

module ctc_mshr_service #(
    parameter ENTRIES  = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W  = `CTC_MSHR_IDX_W,
    parameter TARGETS  = `CTC_TARGET_POOL,
    parameter TARGET_W = 8,
    parameter SLOTS    = 4,
    parameter SLOT_W   = 2
) (
    input                                    clk,
    input                                    rst_n,
    // targets added by the decision stage
    input                                    add_valid,
    input  [                    ENTRY_W+1:0] add_list,
    input  [`CTC_L1_ID_W+`CTC_MISS_ID_W-1:0] add_payload,
    input                                    add_merge,
    input  [                    ENTRY_W+1:0] merge_list,
    output [                  4*ENTRIES-1:0] list_nonempty,
    output                                   node_available,
    // line pick
    input  [                  2*ENTRIES-1:0] line_ready,
    output [                      ENTRY_W:0] pick_line,
    input                                    pick_failed,
    input                                    pick_inst,
    output                                   pick_inst_taken,
    input  [                    ENTRIES-1:0] entry_failed,
    // sector reads and decoded sectors
    output                                   read_valid,
    output [                    ENTRY_W-1:0] read_entry,
    output [                            1:0] read_sector,
    output [                       SLOT_W:0] read_list,
    input                                    decoded_valid,
    input  [                       SLOT_W:0] decoded_list,
    input  [              `CTC_SECTOR_W-1:0] decoded_data,
    input                                    decoded_error,
    // fills and installs
    output                                   m_fill_valid,
    input                                    m_fill_ready,
    output [                `CTC_FILL_W-1:0] m_fill_data,
    output                                   fill_done_valid,
    output [                    ENTRY_W-1:0] fill_done_entry,
    output                                   m_inst_valid,
    input                                    m_inst_ready,
    output [                    ENTRY_W-1:0] m_inst_entry,
    output                                   m_inst_line,
    output [                `CTC_LINE_W-1:0] m_inst_data,
    output                                   inst_drop_valid,
    output [                    ENTRY_W-1:0] inst_drop_entry
);

  localparam LINES = 2 * ENTRIES;
  localparam PAYLOAD_W = `CTC_L1_ID_W + `CTC_MISS_ID_W;
  localparam LISTS = 2 * SLOTS;
  localparam LIST_W = SLOT_W + 1;
  localparam IW = ENTRY_W;
  localparam LINE_IDX_W = ENTRY_W + 1;
  localparam SW = `CTC_SECTOR_W;

  // line slots, allocated in ring order; lists are indexed {slot, half}
  reg [SLOTS-1:0] busy_reg;
  reg [IW-1:0] entry_reg[0:SLOTS-1];
  reg [SLOTS-1:0] line_reg;
  reg [SLOTS-1:0] failed_reg;
  reg [SLOTS-1:0] inst_reg;
  reg [LISTS-1:0] present_reg;
  reg [TARGET_W-1:0] head_reg[0:LISTS-1];
  reg [LISTS-1:0] loaded_reg;
  reg [LISTS-1:0] bad_reg;
  reg [SW-1:0] buffer_reg[0:LISTS-1];
  reg [SLOT_W-1:0] oldest_reg;
  reg [SLOT_W-1:0] next_reg;

  // install choice
  reg [SLOT_W-1:0] inst_slot_reg;
  reg inst_valid_reg;
  reg inst_drop_reg;
  reg [IW-1:0] inst_entry_reg;
  reg inst_line_reg;

  // sector reads
  reg second_valid_reg;
  reg [SLOT_W-1:0] second_slot_reg;

  // fill output
  reg fill_valid_reg;
  reg [`CTC_L1_ID_W-1:0] fill_l1_reg;
  reg [`CTC_MISS_ID_W-1:0] fill_miss_reg;
  reg fill_error_reg;
  reg [IW-1:0] fill_entry_reg;
  reg [LIST_W-1:0] fill_list_reg;

  reg [LINES-1:0] ready_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // the index alone selects the line
  wire [LINES-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LINE_IDX_W-1:0] grant_idx;
  wire grant_valid;
  integer s;
  integer k;

  // target lists
  wire [1:0] detach_present;
  wire [2*TARGET_W-1:0] detach_head;
  wire [TARGET_W-1:0] walk_node;
  wire [TARGET_W-1:0] walk_next;
  wire [PAYLOAD_W-1:0] walk_payload;
  wire walk_fire;
  wire pick_fire;

  ctc_mshr_targets #(
      .ENTRIES (ENTRIES),
      .ENTRY_W (ENTRY_W),
      .TARGETS (TARGETS),
      .TARGET_W(TARGET_W)
  ) u_targets (
      .clk           (clk),
      .rst_n         (rst_n),
      .add_valid     (add_valid),
      .add_list      (add_list),
      .add_payload   (add_payload),
      .add_merge     (add_merge),
      .merge_list    (merge_list),
      .detach_valid  (pick_fire),
      .detach_line   (pick_line),
      .detach_present(detach_present),
      .detach_head   (detach_head),
      .walk_node     (walk_node),
      .walk_next     (walk_next),
      .walk_payload  (walk_payload),
      .release_valid (walk_fire),
      .release_node  (walk_node),
      .list_nonempty (list_nonempty),
      .node_available(node_available)
  );

  // line pick into the next slot of the ring
  wire [SLOT_W-1:0] free_slot = next_reg;
  wire slot_free = !busy_reg[free_slot];
  assign pick_fire = grant_valid && slot_free && !second_valid_reg;
  wire has_work = detach_present[0] || detach_present[1] || pick_inst;
  wire slot_alloc = pick_fire && has_work;
  wire [1:0] need_read = {2{!pick_failed}} & (detach_present | {2{pick_inst}});

  ctc_rr_arb #(
      .N    (LINES),
      .IDX_W(LINE_IDX_W)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ready_reg),
      .advance    (pick_fire),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  // the ready vector is a clock old, so the line picked now is masked until its detach shows
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= {LINES{1'b0}};
    end else begin
      ready_reg <= line_ready & ~({{(LINES - 1) {1'b0}}, pick_fire} << grant_idx);
    end
  end

  assign pick_line = grant_idx;
  assign pick_inst_taken = slot_alloc && pick_inst;

  // walk choice, oldest slot first
  reg [LIST_W-1:0] walk_list;
  reg walk_any;
  reg [SLOT_W-1:0] walk_age;
  always @(*) begin
    walk_any  = 1'b0;
    walk_list = {oldest_reg, 1'b0};
    for (k = SLOTS - 1; k >= 0; k = k - 1) begin
      walk_age = oldest_reg + k[SLOT_W-1:0];
      if (busy_reg[walk_age] && present_reg[{walk_age, 1'b1}] && loaded_reg[{walk_age, 1'b1}]) begin
        walk_any  = 1'b1;
        walk_list = {walk_age, 1'b1};
      end
      if (busy_reg[walk_age] && present_reg[{walk_age, 1'b0}] && loaded_reg[{walk_age, 1'b0}]) begin
        walk_any  = 1'b1;
        walk_list = {walk_age, 1'b0};
      end
    end
  end

  wire [SLOT_W-1:0] walk_slot = walk_list[LIST_W-1:1];
  wire fill_free = !fill_valid_reg || m_fill_ready;
  assign walk_fire = walk_any && fill_free;
  wire walk_error = failed_reg[walk_slot] || entry_failed[entry_reg[walk_slot]] || bad_reg[walk_list];

  assign walk_node = head_reg[walk_list];

  // slot release
  reg [SLOTS-1:0] release_slot;
  reg [SLOTS-1:0] busy_kept;
  reg [SLOTS-1:0] busy_next;
  reg [SLOT_W-1:0] oldest_next;
  reg oldest_found;
  reg [SLOT_W-1:0] release_age;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      release_slot[s] = busy_reg[s] && (present_reg[2*s+:2] == 2'b00) && !inst_reg[s] &&
          (loaded_reg[2*s+:2] == 2'b11) &&
          !(fill_valid_reg && (fill_list_reg[LIST_W-1:1] == s[SLOT_W-1:0]));
    end
    busy_kept = busy_reg & ~release_slot;
    busy_next = busy_kept | ({{(SLOTS - 1) {1'b0}}, slot_alloc} << free_slot);

    // A slot is allocated at next_reg, behind every busy slot in ring order, so the oldest
    // slot is searched among the slots that stay busy and the line pick is kept off this path.
    oldest_next = next_reg;
    oldest_found = 1'b0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      release_age = oldest_reg + k[SLOT_W-1:0];
      if (busy_kept[release_age] && !oldest_found) begin
        oldest_found = 1'b1;
        oldest_next  = release_age;
      end
    end
  end

  // install port
  wire inst_take = (inst_valid_reg && m_inst_ready) || inst_drop_reg;

  assign m_inst_valid = inst_valid_reg;
  assign m_inst_entry = inst_entry_reg;
  assign m_inst_line = inst_line_reg;
  assign m_inst_data = {buffer_reg[{inst_slot_reg, 1'b1}], buffer_reg[{inst_slot_reg, 1'b0}]};
  assign inst_drop_valid = inst_drop_reg;
  assign inst_drop_entry = inst_entry_reg;

  // sectors decoded this clock
  reg [LISTS-1:0] decoded_hit;
  reg [LISTS-1:0] loaded_kept;
  reg [LISTS-1:0] bad_kept;
  always @(*) begin
    decoded_hit = {{(LISTS - 1) {1'b0}}, decoded_valid} << decoded_list;
    loaded_kept = loaded_reg | decoded_hit;
    bad_kept = (bad_reg & ~decoded_hit) | (decoded_hit & {LISTS{decoded_error}});
  end

  // The install choice is made a clock ahead from the next slot state, so m_inst leaves
  // from flops. A slot allocated now is the youngest, so it is chosen only when no slot
  // that stays busy keeps an install.
  reg [SLOTS-1:0] inst_kept;
  reg inst_older;
  reg [SLOT_W-1:0] inst_older_slot;
  reg [SLOT_W-1:0] inst_age;
  always @(*) begin
    inst_kept = busy_kept & inst_reg & ~({{(SLOTS - 1) {1'b0}}, inst_take} << inst_slot_reg);
    inst_older = 1'b0;
    inst_older_slot = oldest_reg;
    for (k = SLOTS - 1; k >= 0; k = k - 1) begin
      inst_age = oldest_reg + k[SLOT_W-1:0];
      if (inst_kept[inst_age]) begin
        inst_older = 1'b1;
        inst_older_slot = inst_age;
      end
    end
  end

  wire older_show = loaded_kept[{inst_older_slot, 1'b0}] && loaded_kept[{inst_older_slot, 1'b1}];
  wire older_bad = bad_kept[{inst_older_slot, 1'b0}] || bad_kept[{inst_older_slot, 1'b1}];
  wire [1:0] new_hit = {decoded_hit[{free_slot, 1'b1}], decoded_hit[{free_slot, 1'b0}]};
  wire new_show = pick_inst_taken && ((~need_read | new_hit) == 2'b11);
  wire new_bad = decoded_error && (new_hit != 2'b00);

  always @(posedge clk) begin
    if (!rst_n) begin
      inst_valid_reg <= 1'b0;
      inst_drop_reg  <= 1'b0;
    end else if (inst_older) begin
      inst_valid_reg <= older_show && !older_bad;
      inst_drop_reg  <= older_show && older_bad;
    end else begin
      inst_valid_reg <= new_show && !new_bad;
      inst_drop_reg  <= new_show && new_bad;
    end
  end

  always @(posedge clk) begin
    inst_slot_reg  <= inst_older ? inst_older_slot : free_slot;
    inst_entry_reg <= inst_older ? entry_reg[inst_older_slot] : grant_idx[LINE_IDX_W-1:1];
    inst_line_reg  <= inst_older ? line_reg[inst_older_slot] : grant_idx[0];
  end

  // slot state
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg         <= {SLOTS{1'b0}};
      inst_reg         <= {SLOTS{1'b0}};
      present_reg      <= {LISTS{1'b0}};
      loaded_reg       <= {LISTS{1'b0}};
      oldest_reg       <= {SLOT_W{1'b0}};
      next_reg         <= {SLOT_W{1'b0}};
      second_valid_reg <= 1'b0;
    end else begin
      busy_reg   <= busy_next;
      oldest_reg <= oldest_next;

      if (slot_alloc) begin
        next_reg <= next_reg + 1'b1;
        inst_reg[free_slot] <= pick_inst;
        present_reg[{free_slot, 1'b0}] <= detach_present[0];
        present_reg[{free_slot, 1'b1}] <= detach_present[1];
        loaded_reg[{free_slot, 1'b0}] <= !need_read[0];
        loaded_reg[{free_slot, 1'b1}] <= !need_read[1];
      end

      if (walk_fire) begin
        present_reg[walk_list] <= (walk_next != walk_node);
      end

      if (inst_take) begin
        inst_reg[inst_slot_reg] <= 1'b0;
      end

      if (decoded_valid) begin
        loaded_reg[decoded_list] <= 1'b1;
      end

      second_valid_reg <= slot_alloc && need_read[0] && need_read[1];
    end
  end

  always @(posedge clk) begin
    if (slot_alloc) begin
      entry_reg[free_slot] <= grant_idx[LINE_IDX_W-1:1];
      line_reg[free_slot] <= grant_idx[0];
      failed_reg[free_slot] <= pick_failed;
      head_reg[{free_slot, 1'b0}] <= detach_head[TARGET_W-1:0];
      head_reg[{free_slot, 1'b1}] <= detach_head[2*TARGET_W-1:TARGET_W];
      second_slot_reg <= free_slot;
      bad_reg[{free_slot, 1'b0}] <= 1'b0;
      bad_reg[{free_slot, 1'b1}] <= 1'b0;
    end
    if (walk_fire) begin
      head_reg[walk_list] <= walk_next;
    end
    if (decoded_valid) begin
      buffer_reg[decoded_list] <= decoded_data;
      bad_reg[decoded_list] <= decoded_error;
    end
  end

  assign read_valid = second_valid_reg || (slot_alloc && (need_read != 2'b00));
  assign read_entry = second_valid_reg ? entry_reg[second_slot_reg] : grant_idx[LINE_IDX_W-1:1];
  assign read_sector = second_valid_reg ? {line_reg[second_slot_reg], 1'b1} :
      {grant_idx[0], !need_read[0]};
  assign read_list = second_valid_reg ? {second_slot_reg, 1'b1} : {free_slot, !need_read[0]};

  // fill output
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= 1'b0;
    end else if (fill_free) begin
      fill_valid_reg <= walk_fire;
    end
  end

  always @(posedge clk) begin
    if (walk_fire) begin
      {fill_l1_reg, fill_miss_reg} <= walk_payload;
      fill_error_reg <= walk_error;
      fill_entry_reg <= entry_reg[walk_slot];
      fill_list_reg <= walk_list;
    end
  end

  assign m_fill_valid = fill_valid_reg;
  assign m_fill_data = {buffer_reg[fill_list_reg], fill_error_reg, fill_miss_reg, fill_l1_reg};
  assign fill_done_valid = fill_valid_reg && m_fill_ready;
  assign fill_done_entry = fill_entry_reg;

endmodule
