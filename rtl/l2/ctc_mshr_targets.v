`include "ctc_defs.vh"

module ctc_mshr_targets #(
    parameter ENTRIES  = `CTC_MSHR_ENTRIES,
    parameter ENTRY_W  = `CTC_MSHR_IDX_W,
    parameter TARGETS  = `CTC_TARGET_POOL,
    parameter TARGET_W = 8
) (
    input                                    clk,
    input                                    rst_n,
    input                                    add_valid,
    input  [                    ENTRY_W+1:0] add_list,
    input  [`CTC_L1_ID_W+`CTC_MISS_ID_W-1:0] add_payload,
    input                                    add_merge,
    input  [                    ENTRY_W+1:0] merge_list,
    input                                    detach_valid,
    input  [                      ENTRY_W:0] detach_line,
    output [                            1:0] detach_present,
    output [                 2*TARGET_W-1:0] detach_head,
    input  [                   TARGET_W-1:0] walk_node,
    output [                   TARGET_W-1:0] walk_next,
    output [`CTC_L1_ID_W+`CTC_MISS_ID_W-1:0] walk_payload,
    input                                    release_valid,
    input  [                   TARGET_W-1:0] release_node,
    output [                  4*ENTRIES-1:0] list_nonempty,
    output                                   node_available
);

  localparam POOL = TARGETS;
  localparam LISTS = 4 * ENTRIES;
  localparam NODE_W = TARGET_W;
  localparam PAYLOAD_W = `CTC_L1_ID_W + `CTC_MISS_ID_W;

  // the search tree needs a power of two
  generate
    if ((1 << TARGET_W) != TARGETS || TARGET_W < 2) begin : g_pool_check
      ctc_mshr_targets_pool_not_power_of_two u_error ();
    end
  endgenerate

  // node {next, l1, miss id}; a list ends at a node that points to itself, which keeps
  // the shipped pool at 4,096 bits
  reg [NODE_W+PAYLOAD_W-1:0] pool_reg[0:POOL-1];
  reg [NODE_W-1:0] head_reg[0:LISTS-1];
  reg [LISTS-1:0] nonempty_reg;

  // free nodes, and one of them taken out of the vector for the next add
  reg [POOL-1:0] free_reg;
  reg [POOL-1:0] free_next;
  reg [NODE_W-1:0] pick_reg;
  reg pick_valid_reg;

  // lowest free node, a binary tree over the registered vector
  genvar level;
  genvar branch;
  generate
    for (level = 1; level <= NODE_W; level = level + 1) begin : g_search
      localparam BRANCHES = POOL >> level;
      wire [BRANCHES-1:0] any;
      wire [BRANCHES*level-1:0] offset;

      for (branch = 0; branch < BRANCHES; branch = branch + 1) begin : g_branch
        if (level == 1) begin : g_leaf
          assign any[branch] = free_reg[2*branch] || free_reg[2*branch+1];
          assign offset[branch] = !free_reg[2*branch];
        end else begin : g_inner
          wire low_any = g_search[level-1].any[2*branch];
          wire high_any = g_search[level-1].any[2*branch+1];
          wire [level-2:0] low_offset = g_search[level-1].offset[2*branch*(level-1)+:level-1];
          wire [level-2:0] high_offset = g_search[level-1].offset[(2*branch+1)*(level-1)+:level-1];

          assign any[branch] = low_any || high_any;
          assign offset[branch*level+:level] = low_any ? {1'b0, low_offset} : {1'b1, high_offset};
        end
      end
    end
  endgenerate

  wire search_valid = g_search[NODE_W].any[0];
  wire [NODE_W-1:0] search_node = g_search[NODE_W].offset;

  // The pick is reloaded whenever an add takes it. A node released while the vector is
  // empty goes straight to the pick, so it can be handed out in the next clock.
  wire pick_load = !pick_valid_reg || add_valid;
  wire take_search = pick_load && search_valid;
  wire take_release = pick_load && !search_valid && release_valid;

  integer n;
  always @(*) begin
    for (n = 0; n < POOL; n = n + 1) begin
      free_next[n] = (free_reg[n] && !(take_search && search_node == n[NODE_W-1:0])) ||
          (release_valid && !take_release && release_node == n[NODE_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg       <= {{(POOL - 1) {1'b1}}, 1'b0};
      pick_reg       <= {NODE_W{1'b0}};
      pick_valid_reg <= 1'b1;
    end else begin
      free_reg <= free_next;
      if (pick_load) begin
        pick_valid_reg <= take_search || take_release;
        pick_reg       <= search_valid ? search_node : release_node;
      end
    end
  end

  wire [NODE_W-1:0] new_node = pick_reg;
  assign node_available = pick_valid_reg;

  // a new entry's lists are always empty, so only a merge links to an old head, and the
  // head is read with the match index before the merge decision settles
  wire merge_nonempty = nonempty_reg[merge_list];
  wire [NODE_W-1:0] add_next = (add_merge && merge_nonempty) ? head_reg[merge_list] : new_node;

  wire [ENTRY_W+1:0] detach_list0 = {detach_line, 1'b0};
  wire [ENTRY_W+1:0] detach_list1 = {detach_line, 1'b1};
  wire add_hits0 = add_valid && add_list == detach_list0;
  wire add_hits1 = add_valid && add_list == detach_list1;

  // prepend
  always @(posedge clk) begin
    if (add_valid) begin
      pool_reg[new_node] <= {add_next, add_payload};
      head_reg[add_list] <= new_node;
    end
  end

  // a detach in the clock of an add to that list takes the new node with the chain
  always @(posedge clk) begin
    if (!rst_n) begin
      nonempty_reg <= {LISTS{1'b0}};
    end else begin
      if (add_valid) begin
        nonempty_reg[add_list] <= 1'b1;
      end
      if (detach_valid) begin
        nonempty_reg[detach_list0] <= 1'b0;
        nonempty_reg[detach_list1] <= 1'b0;
      end
    end
  end

  assign detach_present[0] = nonempty_reg[detach_list0] || add_hits0;
  assign detach_present[1] = nonempty_reg[detach_list1] || add_hits1;
  assign detach_head[NODE_W-1:0] = add_hits0 ? new_node : head_reg[detach_list0];
  assign detach_head[2*NODE_W-1:NODE_W] = add_hits1 ? new_node : head_reg[detach_list1];

  // walk
  assign walk_next = pool_reg[walk_node][NODE_W+PAYLOAD_W-1:PAYLOAD_W];
  assign walk_payload = pool_reg[walk_node][PAYLOAD_W-1:0];

  assign list_nonempty = nonempty_reg;

endmodule
