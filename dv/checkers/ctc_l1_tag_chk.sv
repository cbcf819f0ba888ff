`include "ctc_defs.vh"

// the checkers of the unit submodules share this file
/* verilator lint_off DECLFILENAME */

module ctc_l1_tag_chk (
    input clk,
    input rst_n,
    input enable,

    input                               s_tex_req_valid,
    input                               s_tex_req_ready,
    input [            `CTC_SLOT_W-1:0] s_tex_req_slot,
    input [             `CTC_LANES-1:0] s_tex_req_lane_valid,
    input [`CTC_LANES*`CTC_COORD_W-1:0] s_tex_req_x,
    input [`CTC_LANES*`CTC_COORD_W-1:0] s_tex_req_y,

    input                   m_refill_valid,
    input                   m_refill_ready,
    input [`CTC_SLOT_W-1:0] m_refill_slot,

    input                  m_req_valid,
    input                  m_req_ready,
    input [`CTC_REQ_W-1:0] m_req_data,

    input                                     rob_push_valid,
    input                                     rob_push_ready,
    input [                   `CTC_LANES-1:0] rob_push_lane_valid,
    input [                   `CTC_LANES-1:0] rob_push_lane_error,
    input [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] rob_push_lane_line,
    input [                   `CTC_LANES-1:0] rob_push_lane_half,

    input       stat_valid,
    input [2:0] stat_hits,
    input [2:0] stat_misses,

    input sweep_valid,
    input sweep_rsp_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // texture request port
  req_ready_needs_enable :
  assert property (!enable |-> !s_tex_req_ready);
  req_valid_held :
  assert property (s_tex_req_valid && !s_tex_req_ready |=> s_tex_req_valid);
  req_payload_stable :
  assert property (s_tex_req_valid && !s_tex_req_ready |=> $stable(
      {s_tex_req_slot, s_tex_req_lane_valid, s_tex_req_x, s_tex_req_y}
  ));

  // descriptor refill
  refill_valid_held :
  assert property (m_refill_valid && !m_refill_ready |=> m_refill_valid);
  refill_slot_stable :
  assert property (m_refill_valid && !m_refill_ready |=> $stable(m_refill_slot));

  // miss requests
  miss_valid_held :
  assert property (m_req_valid && !m_req_ready |=> m_req_valid);
  miss_data_stable :
  assert property (m_req_valid && !m_req_ready |=> $stable(m_req_data));

  // reorder queue push
  push_valid_held :
  assert property (rob_push_valid && !rob_push_ready |=> rob_push_valid);
  push_data_stable :
  assert property (rob_push_valid && !rob_push_ready |=> $stable(
      {rob_push_lane_valid, rob_push_lane_error, rob_push_lane_line, rob_push_lane_half}
  ));
  push_error_lanes_valid :
  assert property (rob_push_valid |-> (rob_push_lane_error & ~rob_push_lane_valid) == '0);

  // scrubber reads are answered in the next clock
  sweep_answered :
  assert property (sweep_valid |=> sweep_rsp_valid);
  sweep_answer_requested :
  assert property (!sweep_valid |=> !sweep_rsp_valid);

  // statistics
  stat_sectors_bound :
  assert property (stat_valid |-> ({1'b0, stat_hits} + {1'b0, stat_misses}) <= 4'd4);

endmodule

module ctc_l1_tag_commit_chk #(
    parameter PASS_W = 8
) (
    input clk,
    input rst_n,

    input miss_issue,
    input queue_room,
    input miss_pipe_valid,
    input [2:0] queue_count,
    input push_valid,
    input rob_room,
    input line_alloc_valid,
    input miss_alloc_valid,

    input                       m_valid,
    input                       m_last,
    input                       complete,
    input [`CTC_L1_BANKS*2-1:0] bank_miss_half,
    input [  `CTC_L1_BANKS-1:0] bank_blocked,

    input              p_valid,
    input              p_ready,
    input [PASS_W-1:0] pass,
    input              spare_valid,
    input              c_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // split handshake and spare entry
  pass_held :
  assert property (p_valid && !p_ready |=> p_valid);
  pass_stable :
  assert property (p_valid && !p_ready |=> $stable(pass));
  spare_behind_compare :
  assert property (spare_valid |-> c_valid);

  // the request queue and the push buffer never refuse
  miss_queue_has_room :
  assert property (miss_issue |-> queue_room);
  miss_pipe_taken_at_once :
  assert property (miss_pipe_valid |-> queue_count != 3'd4);
  push_has_room :
  assert property (push_valid |-> rob_room);

  // a pass completes with every line found and at most the miss sent in this clock missing
  int missing;
  assign missing = $countones(bank_miss_half);
  wire lines_found = m_valid && bank_blocked == '0;
  complete_rule :
  assert property (complete == (lines_found && (missing == 0 || (missing == 1 && miss_issue))
      && (!m_last || rob_room)));

  // a new line reaches the data unit before its first miss
  line_before_miss :
  assert property (line_alloc_valid |=> miss_alloc_valid);

endmodule

module ctc_l1_tag_bank_chk #(
    parameter SET_W = 4,
    parameter WAY_W = 2,
    parameter TAG_W = 45,
    parameter REF_W = 9
) (
    input clk,
    input rst_n,

    input [((1<<(SET_W+WAY_W))*TAG_W)-1:0] tag_reg,
    input [(1<<(SET_W+WAY_W))-1:0] valid_reg,
    input [((1<<(SET_W+WAY_W))*4)-1:0] sector_reg,
    input [((1<<(SET_W+WAY_W))*REF_W)-1:0] refcount_reg,

    input                    miss_issue,
    input                    complete,
    input                    m_alloc,
    input                    m_blocked,
    input [`CTC_L1_WAYS-1:0] eligible,
    input [       WAY_W-1:0] m_way,
    input [`CTC_L1_WAYS-1:0] way_unreferenced,
    input [`CTC_L1_WAYS-1:0] way_pending,
    input                    fill_valid,
    input [ SET_W+WAY_W-1:0] fill_index,
    input                    fill_half,

    input                   m_valid,
    input [      SET_W-1:0] m_set,
    input                   hit,
    input [      WAY_W-1:0] hit_way,
    input [SET_W+WAY_W-1:0] own_index,
    input                   inv_match,
    input [SET_W+WAY_W-1:0] inv_index
);

  localparam WAYS = `CTC_L1_WAYS;
  localparam LINES = 1 << (SET_W + WAY_W);
  localparam SETS = 1 << SET_W;
  // every lane of the 64 queued quads, the two in the push buffer and the one at the tag stage
  localparam REF_MAX = `CTC_LANES * (`CTC_ROB_DEPTH + 3);
  localparam [1:0] SECTOR_PENDING = 2'd1;
  localparam [1:0] SECTOR_ILLEGAL = 2'd3;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // victim choice
  victim_unreferenced :
  assert property (miss_issue && m_alloc |-> way_unreferenced[m_way]);
  victim_not_pending :
  assert property (miss_issue && m_alloc |-> !way_pending[m_way]);
  victim_eligible :
  assert property (miss_issue && m_alloc |-> eligible[m_way]);
  complete_has_line :
  assert property (complete && m_alloc |-> miss_issue);
  blocked_never_allocates :
  assert property (m_blocked |-> !miss_issue);

  // fills land on requested sectors
  fill_on_pending :
  assert property (fill_valid |-> sector_reg[{fill_index, fill_half, 1'b0}+:2] == SECTOR_PENDING);

  // lines cleared by an invalidate, until they are allocated again
  logic [LINES-1:0] invalidated;
  wire allocation = miss_issue && m_alloc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      invalidated <= '0;
    end else begin
      if (inv_match && !(allocation && own_index == inv_index)) begin
        invalidated[inv_index] <= 1'b1;
      end
      if (allocation) begin
        invalidated[own_index] <= 1'b0;
      end
    end
  end

  invalidate_clears :
  assert property (inv_match && !(allocation && own_index == inv_index) |=> !valid_reg[$past(
      inv_index
  )]);
  invalidated_line_not_hit :
  assert property (m_valid && hit |-> !invalidated[{m_set, hit_way}]);
  invalidated_line_stays_invalid :
  assert property ((valid_reg & invalidated) == '0);

  genvar line;
  genvar set;
  genvar first;
  genvar second;
  generate
    for (line = 0; line < LINES; line = line + 1) begin : g_line
      // an underflow wraps far past the bound
      refcount_bound :
      assert property (refcount_reg[line*REF_W+:REF_W] <= REF_MAX);
      sector_low_legal :
      assert property (sector_reg[line*4+:2] != SECTOR_ILLEGAL);
      sector_high_legal :
      assert property (sector_reg[line*4+2+:2] != SECTOR_ILLEGAL);
    end

    for (set = 0; set < SETS; set = set + 1) begin : g_set
      for (first = 0; first < WAYS; first = first + 1) begin : g_first
        for (second = first + 1; second < WAYS; second = second + 1) begin : g_second
          tag_unique :
          assert property (!(valid_reg[set*WAYS+first] && valid_reg[set*WAYS+second] &&
              (tag_reg[(set*WAYS+first)*TAG_W+:TAG_W] == tag_reg[(set*WAYS+second)*TAG_W+:TAG_W])));
        end
      end
    end
  endgenerate

endmodule

module ctc_l1_miss_table_chk (
    input clk,
    input rst_n,

    input [`CTC_L1_MISSES-1:0] busy_reg,
    input                      alloc_valid,
    input                      free_valid,
    input [`CTC_MISS_ID_W-1:0] free_id,
    input                      release_valid,
    input [`CTC_MISS_ID_W-1:0] release_id
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); alloc_only_when_free :
  assert property (alloc_valid |-> free_valid);
  alloc_on_free_entry :
  assert property (alloc_valid |-> !busy_reg[free_id]);
  release_on_busy_entry :
  assert property (release_valid |-> busy_reg[release_id]);
  alloc_and_release_differ :
  assert property (alloc_valid && release_valid |-> free_id != release_id);

endmodule

module ctc_l1_accept_chk (
    input clk,
    input rst_n,

    input                   update_valid,
    input [`CTC_SLOT_W-1:0] update_slot,
    input [`CTC_DESC_W-1:0] update_old_desc,

    input                   m_valid,
    input                   m_ready,
    input [`CTC_SLOT_W-1:0] m_slot,
    input                   m_desc_valid,
    input [`CTC_DESC_W-1:0] m_desc,

    input                   head_held_reg,
    input [`CTC_DESC_W-1:0] head_desc_reg,
    input                   spare_valid_reg,
    input [`CTC_SLOT_W-1:0] spare_slot_reg,
    input                   spare_held_reg,
    input [`CTC_DESC_W-1:0] spare_desc_reg
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire head_update = update_valid && m_valid && (m_slot == update_slot);
  wire spare_update = update_valid && spare_valid_reg && (spare_slot_reg == update_slot);

  // quad handshake
  head_held_until_taken :
  assert property (m_valid && !m_ready |=> m_valid && $stable(m_slot));
  held_flags_need_quads :
  assert property ((m_valid || !head_held_reg) && (spare_valid_reg || !spare_held_reg));

  // a waiting quad takes the old descriptor of a commit of its slot
  head_takes_old :
  assert property (head_update && !head_held_reg |-> m_desc_valid && (m_desc == update_old_desc));
  spare_takes_old :
  assert property (spare_update && !spare_held_reg && !m_ready |=> spare_held_reg &&
                   (spare_desc_reg == $past(
      update_old_desc
  )));
  spare_takes_old_moving :
  assert property (spare_update && !spare_held_reg && m_ready |=> head_held_reg &&
                   (head_desc_reg == $past(
      update_old_desc
  )));

  // and keeps it through later commits
  head_keeps_desc :
  assert property (head_held_reg && !m_ready |=> head_held_reg && $stable(head_desc_reg));
  spare_keeps_desc :
  assert property (spare_held_reg && !m_ready |=> spare_held_reg && $stable(spare_desc_reg));
  spare_desc_moves :
  assert property (spare_held_reg && m_ready |=> head_held_reg && (head_desc_reg == $past(
      spare_desc_reg
  )));
  held_desc_used :
  assert property (head_held_reg |-> m_desc_valid && (m_desc == head_desc_reg));

  held_quad_taken :
  cover property (head_held_reg && m_ready);
  spare_held_quad :
  cover property (spare_held_reg);

endmodule

module ctc_l1_desc_cache_chk (
    input clk,
    input rst_n,

    input                   bcast_valid_reg,
    input [`CTC_SLOT_W-1:0] bcast_slot_reg,
    input [`CTC_DESC_W-1:0] bcast_desc_reg,
    input                   answer_valid_reg,
    input [`CTC_SLOT_W-1:0] answer_slot_reg,
    input [`CTC_DESC_W-1:0] answer_desc_reg
);

  localparam SLOTS = `CTC_NUM_SLOT;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // last applied broadcast of every slot
  reg [SLOTS-1:0] seen_reg;
  reg [`CTC_DESC_W-1:0] last_desc_reg[0:SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= '0;
    end else if (bcast_valid_reg) begin
      seen_reg[bcast_slot_reg] <= 1'b1;
    end
    if (bcast_valid_reg) begin
      last_desc_reg[bcast_slot_reg] <= bcast_desc_reg;
    end
  end

  stream_one_per_clock :
  assert property (!(bcast_valid_reg && answer_valid_reg));
  answer_matches_last_bcast :
  assert property (answer_valid_reg && seen_reg[answer_slot_reg] |->
                   answer_desc_reg == last_desc_reg[answer_slot_reg]);

endmodule

bind ctc_l1_tag ctc_l1_tag_chk u_ctc_l1_tag_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .enable              (enable),
    .s_tex_req_valid     (s_tex_req_valid),
    .s_tex_req_ready     (s_tex_req_ready),
    .s_tex_req_slot      (s_tex_req_slot),
    .s_tex_req_lane_valid(s_tex_req_lane_valid),
    .s_tex_req_x         (s_tex_req_x),
    .s_tex_req_y         (s_tex_req_y),
    .m_refill_valid      (m_refill_valid),
    .m_refill_ready      (m_refill_ready),
    .m_refill_slot       (m_refill_slot),
    .m_req_valid         (m_req_valid),
    .m_req_ready         (m_req_ready),
    .m_req_data          (m_req_data),
    .rob_push_valid      (rob_push_valid),
    .rob_push_ready      (rob_push_ready),
    .rob_push_lane_valid (rob_push_lane_valid),
    .rob_push_lane_error (rob_push_lane_error),
    .rob_push_lane_line  (rob_push_lane_line),
    .rob_push_lane_half  (rob_push_lane_half),
    .stat_valid          (stat_valid),
    .stat_hits           (stat_hits),
    .stat_misses         (stat_misses),
    .sweep_valid         (sweep_valid),
    .sweep_rsp_valid     (sweep_rsp_valid)
);

bind ctc_l1_tag_commit ctc_l1_tag_commit_chk #(
    .PASS_W(PASS_W)
) u_ctc_l1_tag_commit_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .miss_issue      (miss_issue),
    .queue_room      (queue_room),
    .miss_pipe_valid (miss_pipe_valid_reg),
    .queue_count     (queue_count),
    .push_valid      (push_valid),
    .rob_room        (rob_room),
    .line_alloc_valid(line_alloc_valid_reg),
    .miss_alloc_valid(miss_alloc_valid_reg),
    .m_valid         (m_valid_reg),
    .m_last          (m_last_reg),
    .complete        (complete),
    .bank_miss_half  (bank_miss_half),
    .bank_blocked    (bank_blocked),
    .p_valid         (p_valid),
    .p_ready         (p_ready),
    .pass            (p_pass),
    .spare_valid     (spare_valid_reg),
    .c_valid         (c_valid_reg)
);

bind ctc_l1_tag_bank ctc_l1_tag_bank_chk #(
    .SET_W(SET_W),
    .WAY_W(WAY_W),
    .TAG_W(TAG_W),
    .REF_W(REF_W)
) u_ctc_l1_tag_bank_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .tag_reg         (tag_reg),
    .valid_reg       (valid_reg),
    .sector_reg      (sector_reg),
    .refcount_reg    (refcount_reg),
    .miss_issue      (miss_issue),
    .complete        (complete),
    .m_alloc         (m_alloc),
    .m_blocked       (m_blocked),
    .eligible        (eligible),
    .m_way           (m_way),
    .way_unreferenced(way_unreferenced),
    .way_pending     (way_pending),
    .fill_valid      (fill_valid),
    .fill_index      (fill_index),
    .fill_half       (fill_half),
    .m_valid         (m_valid),
    .m_set           (m_set),
    .hit             (hit),
    .hit_way         (hit_way),
    .own_index       (own_index),
    .inv_match       (inv_match),
    .inv_index       (inv_index)
);

bind ctc_l1_miss_table ctc_l1_miss_table_chk u_ctc_l1_miss_table_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .busy_reg     (busy_reg),
    .alloc_valid  (alloc_valid),
    .free_valid   (free_valid),
    .free_id      (free_id),
    .release_valid(release_valid),
    .release_id   (release_id)
);

bind ctc_l1_accept ctc_l1_accept_chk u_ctc_l1_accept_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .update_valid   (update_valid),
    .update_slot    (update_slot),
    .update_old_desc(update_old_desc),
    .m_valid        (m_valid),
    .m_ready        (m_ready),
    .m_slot         (m_slot),
    .m_desc_valid   (m_desc_valid),
    .m_desc         (m_desc),
    .head_held_reg  (head_held_reg),
    .head_desc_reg  (head_desc_reg),
    .spare_valid_reg(spare_valid_reg),
    .spare_slot_reg (spare_slot_reg),
    .spare_held_reg (spare_held_reg),
    .spare_desc_reg (spare_desc_reg)
);

bind ctc_l1_desc_cache ctc_l1_desc_cache_chk u_ctc_l1_desc_cache_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bcast_valid_reg (bcast_valid_reg),
    .bcast_slot_reg  (bcast_slot_reg),
    .bcast_desc_reg  (bcast_desc_reg),
    .answer_valid_reg(answer_valid_reg),
    .answer_slot_reg (answer_slot_reg),
    .answer_desc_reg (answer_desc_reg)
);
