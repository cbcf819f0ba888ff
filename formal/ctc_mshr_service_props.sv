`include "ctc_defs.vh"

// 2 entries and 8 nodes, because the induction step grows quickly with the pool
module ctc_mshr_service_props #(
    parameter ENTRIES  = 2,
    parameter ENTRY_W  = 1,
    parameter TARGETS  = 8,
    parameter TARGET_W = 3,
    parameter SLOTS    = 4,
    parameter SLOT_W   = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   add_valid,
    input logic [                    ENTRY_W+1:0] add_list,
    input logic [`CTC_L1_ID_W+`CTC_MISS_ID_W-1:0] add_payload,
    input logic                                   add_merge,
    input logic [                    ENTRY_W+1:0] merge_list,
    input logic [                  2*ENTRIES-1:0] line_ready,
    input logic                                   pick_failed,
    input logic                                   pick_inst,
    input logic [                    ENTRIES-1:0] entry_failed,
    input logic                                   decoded_valid,
    input logic [                       SLOT_W:0] decoded_list,
    input logic [              `CTC_SECTOR_W-1:0] decoded_data,
    input logic                                   decoded_error,
    input logic                                   m_fill_ready,
    input logic                                   m_inst_ready
);

  localparam POOL = TARGETS;
  localparam NODE_W = TARGET_W;
  localparam PAYLOAD_W = `CTC_L1_ID_W + `CTC_MISS_ID_W;
  localparam POOL_LIST_W = ENTRY_W + 2;
  localparam SLOT_LIST_W = SLOT_W + 1;
  localparam LIST_ID_W = (POOL_LIST_W > SLOT_LIST_W) ? POOL_LIST_W : SLOT_LIST_W;
  localparam PLACE_W = NODE_W + 1;

  logic [  4*ENTRIES-1:0] list_nonempty;
  logic                   node_available;
  logic [      ENTRY_W:0] pick_line;
  logic                   pick_inst_taken;
  logic                   read_valid;
  logic [    ENTRY_W-1:0] read_entry;
  logic [            1:0] read_sector;
  logic [       SLOT_W:0] read_list;
  logic                   m_fill_valid;
  logic [`CTC_FILL_W-1:0] m_fill_data;
  logic                   fill_done_valid;
  logic [    ENTRY_W-1:0] fill_done_entry;
  logic                   m_inst_valid;
  logic [    ENTRY_W-1:0] m_inst_entry;
  logic                   m_inst_line;
  logic [`CTC_LINE_W-1:0] m_inst_data;
  logic                   inst_drop_valid;
  logic [    ENTRY_W-1:0] inst_drop_entry;

  ctc_mshr_service #(
      .ENTRIES (ENTRIES),
      .ENTRY_W (ENTRY_W),
      .TARGETS (TARGETS),
      .TARGET_W(TARGET_W),
      .SLOTS   (SLOTS),
      .SLOT_W  (SLOT_W)
  ) u_service (
      .clk            (clk),
      .rst_n          (rst_n),
      .add_valid      (add_valid),
      .add_list       (add_list),
      .add_payload    (add_payload),
      .add_merge      (add_merge),
      .merge_list     (merge_list),
      .list_nonempty  (list_nonempty),
      .node_available (node_available),
      .line_ready     (line_ready),
      .pick_line      (pick_line),
      .pick_failed    (pick_failed),
      .pick_inst      (pick_inst),
      .pick_inst_taken(pick_inst_taken),
      .entry_failed   (entry_failed),
      .read_valid     (read_valid),
      .read_entry     (read_entry),
      .read_sector    (read_sector),
      .read_list      (read_list),
      .decoded_valid  (decoded_valid),
      .decoded_list   (decoded_list),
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

  // reset in the first clock
  logic started = 1'b0;
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // what ctc_mshr presents: a node for every add, a merge into the list it names, and an
  // allocation into an entry whose lists are empty
  always_comb begin
    if (rst_n && add_valid) begin
      assume (node_available);
      if (add_merge) begin
        assume (merge_list == add_list);
      end else begin
        assume (!list_nonempty[add_list]);
      end
    end
  end

  // pool and service state
  wire [POOL-1:0] free = u_service.u_targets.free_reg;
  wire pick_valid = u_service.u_targets.pick_valid_reg;
  wire [NODE_W-1:0] pick = u_service.u_targets.pick_reg;
  wire [NODE_W-1:0] new_node = u_service.u_targets.new_node;
  wire detach = u_service.pick_fire;
  wire [SLOT_W-1:0] free_slot = u_service.free_slot;
  wire walk = u_service.walk_fire;
  wire [SLOT_LIST_W-1:0] walk_list = u_service.walk_list;
  wire [NODE_W-1:0] walk_node = u_service.walk_node;

  function automatic logic [NODE_W-1:0] next_of(input logic [NODE_W-1:0] node);
    return u_service.u_targets.pool_reg[node][NODE_W+PAYLOAD_W-1:PAYLOAD_W];
  endfunction

  // a list is named {in a slot, index}
  function automatic logic list_active(input logic in_slot, input logic [LIST_ID_W-1:0] list);
    if (in_slot) begin
      return u_service.busy_reg[list[SLOT_LIST_W-1:1]] &&
          u_service.present_reg[list[SLOT_LIST_W-1:0]];
    end
    return u_service.u_targets.nonempty_reg[list[POOL_LIST_W-1:0]];
  endfunction

  function automatic logic [NODE_W-1:0] list_head(input logic in_slot,
                                                  input logic [LIST_ID_W-1:0] list);
    if (in_slot) return u_service.head_reg[list[SLOT_LIST_W-1:0]];
    return u_service.u_targets.head_reg[list[POOL_LIST_W-1:0]];
  endfunction

  // The list of every node in use and its place counted from the end of the list, which
  // is 0 at the node that points to itself.
  logic [POOL-1:0] used;
  logic [POOL-1:0] in_slot;
  logic [LIST_ID_W-1:0] list_of[POOL];
  logic [PLACE_W-1:0] place[POOL];

  wire add_to_slot = detach && add_list[POOL_LIST_W-1:1] == pick_line;
  wire add_linked = add_merge && list_nonempty[merge_list];
  wire [NODE_W-1:0] old_head = u_service.u_targets.head_reg[merge_list];

  always_ff @(posedge clk) begin
    for (int n = 0; n < POOL; n++) begin
      if (!rst_n) begin
        used[n] <= 1'b0;
      end else begin
        if (detach && used[n] && !in_slot[n] && list_of[n][POOL_LIST_W-1:1] == pick_line) begin
          in_slot[n] <= 1'b1;
          list_of[n] <= LIST_ID_W'({free_slot, list_of[n][0]});
        end
        if (walk && walk_node == NODE_W'(n)) used[n] <= 1'b0;
        if (add_valid && new_node == NODE_W'(n)) begin
          used[n] <= 1'b1;
          place[n] <= add_linked ? place[old_head] + PLACE_W'(1) : '0;
          in_slot[n] <= add_to_slot;
          list_of[n] <= add_to_slot ? LIST_ID_W'({free_slot, add_list[0]}) : LIST_ID_W'(add_list);
        end
      end
    end
  end

  // the pool against its lists
  logic partition_wrong;
  logic link_wrong;
  logic place_wrong;
  logic member_wrong;
  logic head_wrong;

  always_comb begin
    partition_wrong = 1'b0;
    link_wrong = 1'b0;
    place_wrong = 1'b0;
    member_wrong = 1'b0;
    head_wrong = 1'b0;
    for (int n = 0; n < POOL; n++) begin
      logic [NODE_W-1:0] next;
      logic [NODE_W-1:0] head;
      next = next_of(NODE_W'(n));
      head = list_head(in_slot[n], list_of[n]);
      if (2'(free[n]) + 2'(pick_valid && pick == NODE_W'(n)) + 2'(used[n]) != 2'd1) begin
        partition_wrong = 1'b1;
      end
      if (used[n]) begin
        logic [PLACE_W-1:0] members;
        members = '0;
        for (int m = 0; m < POOL; m++) begin
          if (used[m] && in_slot[m] == in_slot[n] && list_of[m] == list_of[n]) begin
            members += PLACE_W'(1);
          end
        end
        if (place[n] >= members) place_wrong = 1'b1;
        if (next == NODE_W'(n)) begin
          if (place[n] != '0) link_wrong = 1'b1;
        end else if (!used[next] || in_slot[next] != in_slot[n] || list_of[next] != list_of[n] ||
                     place[next] + PLACE_W'(1) != place[n]) begin
          link_wrong = 1'b1;
        end
        if (!list_active(
                in_slot[n], list_of[n]
            ) || !used[head] || in_slot[head] != in_slot[n] || list_of[head] != list_of[n] ||
                place[n] > place[head]) begin
          member_wrong = 1'b1;
        end
        for (int m = n + 1; m < POOL; m++) begin
          if (used[m] && in_slot[m] == in_slot[n] && list_of[m] == list_of[n] &&
              place[m] == place[n]) begin
            place_wrong = 1'b1;
          end
        end
      end
    end
    for (int l = 0; l < 4 * ENTRIES; l++) begin
      logic [NODE_W-1:0] head;
      head = list_head(1'b0, LIST_ID_W'(l));
      if (list_active(
              1'b0, LIST_ID_W'(l)
          ) && (!used[head] || in_slot[head] || list_of[head] != LIST_ID_W'(l))) begin
        head_wrong = 1'b1;
      end
    end
    for (int l = 0; l < 2 * SLOTS; l++) begin
      logic [NODE_W-1:0] head;
      head = list_head(1'b1, LIST_ID_W'(l));
      if (list_active(
              1'b1, LIST_ID_W'(l)
          ) && (!used[head] || !in_slot[head] || list_of[head] != LIST_ID_W'(l))) begin
        head_wrong = 1'b1;
      end
    end
  end

  // slots whose chains still hold nodes
  logic [SLOTS-1:0] slot_holds;

  always_comb begin
    slot_holds = '0;
    for (int n = 0; n < POOL; n++) begin
      if (used[n] && in_slot[n]) slot_holds[list_of[n][SLOT_LIST_W-1:1]] = 1'b1;
    end
  end

  // ring order of the slots and the install choice that a search of them would make
  wire [SLOTS-1:0] busy = u_service.busy_reg;
  wire [SLOTS-1:0] inst = u_service.inst_reg;
  wire [SLOT_W-1:0] oldest_slot = u_service.oldest_reg;
  wire [SLOT_W-1:0] next_slot = u_service.next_reg;
  wire [SLOT_W-1:0] inst_slot = u_service.inst_slot_reg;
  wire [2*SLOTS-1:0] loaded = u_service.loaded_reg;
  wire [2*SLOTS-1:0] bad = u_service.bad_reg;
  logic [SLOTS-1:0] in_ring;
  logic inst_any;
  logic [SLOT_W-1:0] inst_oldest;

  always_comb begin
    inst_any = 1'b0;
    inst_oldest = oldest_slot;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      logic [SLOT_W-1:0] age;
      age = oldest_slot + SLOT_W'(k);
      if (busy[age] && inst[age]) begin
        inst_any = 1'b1;
        inst_oldest = age;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (next_slot == oldest_slot) in_ring[slot] = busy[oldest_slot];
      else in_ring[slot] = SLOT_W'(SLOT_W'(slot) - oldest_slot) < SLOT_W'(next_slot - oldest_slot);
    end
  end

  wire inst_loaded = loaded[{inst_slot, 1'b0}] && loaded[{inst_slot, 1'b1}];
  wire inst_bad = bad[{inst_slot, 1'b0}] || bad[{inst_slot, 1'b1}];

  always_comb begin
    if (reset_seen) begin
      busy_in_ring : assert ((busy & ~in_ring) == '0);
      oldest_busy : assert (busy == '0 || busy[oldest_slot]);
      inst_in_busy : assert ((inst & ~busy) == '0);
      if (inst_any) begin
        inst_choice_oldest : assert (inst_slot == inst_oldest);
        inst_choice_entry :
        assert (u_service.inst_entry_reg == u_service.entry_reg[inst_slot] &&
                u_service.inst_line_reg == u_service.line_reg[inst_slot]);
      end
      inst_choice_valid : assert (u_service.inst_valid_reg == (inst_any && inst_loaded && !inst_bad));
      inst_choice_drop : assert (u_service.inst_drop_reg == (inst_any && inst_loaded && inst_bad));
    end
  end

  always_comb begin
    if (reset_seen) begin
      // every node is free, held for the next add, or in exactly one list or chain
      nodes_partitioned : assert (!partition_wrong);
      lists_linked : assert (!link_wrong);
      places_distinct : assert (!place_wrong);
      members_reachable : assert (!member_wrong);
      heads_in_list : assert (!head_wrong);

      // an add takes a free node, and a walk gives back a node of the walking slot
      if (rst_n && add_valid) begin
        add_takes_free : assert (pick_valid && !used[new_node]);
      end
      if (rst_n && walk) begin
        walk_own_chain :
        assert (used[walk_node] && in_slot[walk_node] && list_of[walk_node] == LIST_ID_W'(walk_list));
      end

      // a detached list always opens a slot, and a slot is freed only with its chains walked
      if (rst_n && detach && u_service.detach_present != 2'b00) begin
        detach_to_slot : assert (u_service.slot_alloc);
      end
      if (rst_n && u_service.release_slot != '0) begin
        slot_kept : assert ((u_service.release_slot & slot_holds) == '0);
      end
    end
  end

endmodule
