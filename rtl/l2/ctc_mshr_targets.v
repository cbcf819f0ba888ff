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

  // the fresh counter ends at its top bit
  generate
    if ((1 << TARGET_W) != TARGETS) begin : g_pool_check
      ctc_mshr_targets_pool_not_power_of_two u_error ();
    end
  endgenerate

  // node {next, l1, miss id}; a list ends at a node that points to itself, which keeps
  // the shipped pool at 4,096 bits
  reg [NODE_W+PAYLOAD_W-1:0] pool_reg[0:POOL-1];
  reg [NODE_W-1:0] head_reg[0:LISTS-1];
  reg [LISTS-1:0] nonempty_reg;

  // nodes never used since reset are handed out first, then recycled ones
  reg [NODE_W:0] fresh_reg;

  wire fresh_left = !fresh_reg[NODE_W];
  wire recycled_valid;
  wire recycled_ready;
  wire [NODE_W-1:0] recycled_node;
  /* verilator lint_off UNUSEDSIGNAL */
  // the recycle queue cannot fill because it holds at most every node once
  wire recycle_s_ready;
  wire [NODE_W:0] recycle_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [NODE_W-1:0] new_node = fresh_left ? fresh_reg[NODE_W-1:0] : recycled_node;
  // a new entry's lists are always empty, so only a merge links to an old head, and the
  // head is read with the match index before the merge decision settles
  wire merge_nonempty = nonempty_reg[merge_list];
  wire [NODE_W-1:0] add_next = (add_merge && merge_nonempty) ? head_reg[merge_list] : new_node;

  wire [ENTRY_W+1:0] detach_list0 = {detach_line, 1'b0};
  wire [ENTRY_W+1:0] detach_list1 = {detach_line, 1'b1};
  wire add_hits0 = add_valid && add_list == detach_list0;
  wire add_hits1 = add_valid && add_list == detach_list1;

  assign recycled_ready = add_valid && !fresh_left;
  assign node_available = fresh_left || recycled_valid;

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
      fresh_reg    <= {(NODE_W + 1) {1'b0}};
    end else begin
      if (add_valid) begin
        nonempty_reg[add_list] <= 1'b1;
      end
      if (detach_valid) begin
        nonempty_reg[detach_list0] <= 1'b0;
        nonempty_reg[detach_list1] <= 1'b0;
      end
      if (add_valid && fresh_left) begin
        fresh_reg <= fresh_reg + 1'b1;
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

  ctc_fifo #(
      .WIDTH  (NODE_W),
      .DEPTH  (POOL),
      .COUNT_W(NODE_W + 1)
  ) u_recycle (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(release_valid),
      .s_ready(recycle_s_ready),
      .s_data (release_node),
      .m_valid(recycled_valid),
      .m_ready(recycled_ready),
      .m_data (recycled_node),
      .count  (recycle_count)
  );

  assign list_nonempty = nonempty_reg;

endmodule
