`include "ctc_defs.vh"

module ctc_l1_data_chk (
    input wire clk,
    input wire rst_n,

    input wire                                     rob_push_valid,
    input wire                                     rob_push_ready,
    input wire [                   `CTC_LANES-1:0] rob_push_lane_valid,
    input wire [                   `CTC_LANES-1:0] rob_push_lane_error,
    input wire [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] rob_push_lane_line,
    input wire [                   `CTC_LANES-1:0] rob_push_lane_half,

    input wire                          line_alloc_valid,
    input wire [`CTC_L1_LINE_IDX_W-1:0] line_alloc_line,
    input wire                          miss_alloc_valid,
    input wire [    `CTC_MISS_ID_W-1:0] miss_alloc_id,
    input wire [`CTC_L1_LINE_IDX_W-1:0] miss_alloc_line,
    input wire                          miss_alloc_half,

    input wire                          fill_done_valid,
    input wire [    `CTC_MISS_ID_W-1:0] fill_done_id,
    input wire [`CTC_L1_LINE_IDX_W-1:0] fill_done_line,
    input wire                          fill_done_half,
    input wire                          fill_done_error,

    input wire                                     retire_valid,
    input wire [                   `CTC_LANES-1:0] retire_lane_valid,
    input wire [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] retire_lane_line,

    input wire                   s_fill_valid,
    input wire                   s_fill_ready,
    input wire [`CTC_FILL_W-1:0] s_fill_data,

    input wire                                m_tex_rsp_valid,
    input wire                                m_tex_rsp_ready,
    input wire [              `CTC_LANES-1:0] m_tex_rsp_lane_valid,
    input wire [              `CTC_LANES-1:0] m_tex_rsp_lane_error,
    input wire [`CTC_LANES*`CTC_SECTOR_W-1:0] m_tex_rsp_data,

    input wire [          $clog2(`CTC_ROB_DEPTH):0] rob_count,
    input wire                                      rob_next_valid,
    input wire                                      rob_head_valid,
    input wire [        $clog2(`CTC_ROB_DEPTH)-1:0] rob_push_ptr,
    input wire [        $clog2(`CTC_ROB_DEPTH)-1:0] rob_head_ptr,
    input wire                                      rob_pass_valid,
    input wire                                      rob_pass_last,
    input wire                                      out_data_valid,
    input wire                                      out_data_last,
    input wire [                               1:0] out_count,
    input wire                                      out_valid,
    input wire                                      out_full,
    input wire                                      out_write_slot,
    input wire                                      out_read_slot,
    input wire [               2*`CTC_L1_BANKS-1:0] read_enable,
    input wire                                      write_valid,
    input wire [`CTC_L1_LINE_IDX_W-`CTC_L1_ROW_W:0] write_ram
);

  localparam LANES = `CTC_LANES;
  localparam LINE_W = `CTC_L1_LINE_IDX_W;
  localparam LINES = `CTC_L1_LINES;
  localparam MISSES = `CTC_L1_MISSES;
  localparam SHADOW_W = 7;
  localparam SHADOW = 1 << SHADOW_W;
  localparam IN_FLIGHT = `CTC_ROB_DEPTH + 4;
  localparam PTR_W = $clog2(`CTC_ROB_DEPTH);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // reorder queue push
  push_valid_held :
  assert property (rob_push_valid && !rob_push_ready |=> rob_push_valid);
  push_payload_stable :
  assert property (rob_push_valid && !rob_push_ready |=> $stable(
      {rob_push_lane_valid, rob_push_lane_error, rob_push_lane_line, rob_push_lane_half}
  ));

  // sector fill
  fill_valid_held :
  assert property (s_fill_valid && !s_fill_ready |=> s_fill_valid);
  fill_payload_stable :
  assert property (s_fill_valid && !s_fill_ready |=> $stable(s_fill_data));

  // texture response
  rsp_valid_held :
  assert property (m_tex_rsp_valid && !m_tex_rsp_ready |=> m_tex_rsp_valid);
  rsp_payload_stable :
  assert property (m_tex_rsp_valid && !m_tex_rsp_ready |=> $stable(
      {m_tex_rsp_lane_valid, m_tex_rsp_lane_error, m_tex_rsp_data}
  ));
  rsp_error_lanes_valid :
  assert property (m_tex_rsp_valid |-> (m_tex_rsp_lane_error & ~m_tex_rsp_lane_valid) == '0);

  // occupancy
  rob_count_bound :
  assert property (rob_count <= `CTC_ROB_DEPTH);
  no_push_when_full :
  assert property (rob_count == `CTC_ROB_DEPTH |-> !rob_push_ready);
  rob_count_step :
  assert property (rob_push_valid && rob_push_ready |=> rob_count != 7'd0);

  // head and next registers are copies of queued entries
  rob_copies_queued :
  assert property (rob_count >= {6'd0, rob_head_valid} + {6'd0, rob_next_valid});
  rob_next_moves_up :
  assert property (rob_next_valid && !rob_head_valid |=> rob_head_valid);
  queue_pointers :
  assert property (rob_push_ptr == rob_head_ptr + PTR_W'(rob_count));
  head_in_queue :
  assert property (rob_head_valid |-> rob_count != '0);

  // response slots
  slots_bound :
  assert property (out_count <= 2'd2);
  slots_flags :
  assert property (out_valid == (out_count != 2'd0) && out_full == (out_count == 2'd2) &&
                   out_write_slot == (out_read_slot ^ out_count[0]));

  // a fill owns its bank half
  no_read_under_fill :
  assert property (write_valid |-> !read_enable[write_ram]);

  // shadow of the tag side and of the queue
  reg [LINE_W:0] id_sector[0:MISSES-1];
  reg [MISSES-1:0] id_busy;
  reg [2*LINES-1:0] sector_pending;
  reg [2*LINES-1:0] sector_done;
  reg [2*LINES-1:0] sector_error;
  reg [2*LINES-1:0] done_before;
  reg [2*LINES-1:0] error_before;
  reg [LINES-1:0] line_allocated;
  reg [7:0] line_refs[0:LINES-1];
  reg [7:0] line_refs_next[0:LINES-1];

  reg [LANES-1:0] quad_valid[0:SHADOW-1];
  reg [LANES-1:0] quad_desc_error[0:SHADOW-1];
  reg [LANES-1:0] quad_half[0:SHADOW-1];
  reg [LANES*LINE_W-1:0] quad_line[0:SHADOW-1];
  reg [LANES-1:0] quad_expect_error[0:SHADOW-1];
  reg [31:0] push_seq;
  reg [31:0] retire_seq;
  reg [31:0] response_seq;

  wire fill_accept = s_fill_valid && s_fill_ready;
  wire [`CTC_MISS_ID_W-1:0] fill_id = s_fill_data[`CTC_FILL_MISS_ID];
  wire push = rob_push_valid && rob_push_ready;
  wire pop = m_tex_rsp_valid && m_tex_rsp_ready;
  wire [SHADOW_W-1:0] push_slot = push_seq[SHADOW_W-1:0];
  wire [SHADOW_W-1:0] retire_slot = retire_seq[SHADOW_W-1:0];
  wire [SHADOW_W-1:0] response_slot = response_seq[SHADOW_W-1:0];
  wire [LANES-1:0] push_ref = rob_push_lane_valid & ~rob_push_lane_error;
  wire pass_quad = rob_pass_valid && rob_pass_last;
  wire data_quad = out_data_valid && out_data_last;

  reg [LANES-1:0] retire_expect_error;
  reg [LANES-1:0] retire_line_match;
  reg [LANES-1:0] retire_ready;
  integer index;
  integer lane;

  // quads between push and response
  quads_counted :
  assert property (push_seq - response_seq ==
                   32'(rob_count) + 32'(pass_quad) + 32'(data_quad) + 32'(out_count));

  // reference counts as the tag unit keeps them
  always @(*) begin
    for (index = 0; index < LINES; index = index + 1) begin
      line_refs_next[index] = line_refs[index];
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (push && push_ref[lane]) begin
        line_refs_next[rob_push_lane_line[lane*LINE_W+:LINE_W]] =
            line_refs_next[rob_push_lane_line[lane*LINE_W+:LINE_W]] + 8'd1;
      end
      if (retire_valid && retire_lane_valid[lane]) begin
        line_refs_next[retire_lane_line[lane*LINE_W+:LINE_W]] =
            line_refs_next[retire_lane_line[lane*LINE_W+:LINE_W]] - 8'd1;
      end
    end
  end

  // retired lanes against the oldest quad
  always @(*) begin
    retire_expect_error = quad_desc_error[retire_slot];
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      retire_line_match[lane] = !retire_lane_valid[lane] ||
          retire_lane_line[lane*LINE_W+:LINE_W] == quad_line[retire_slot][lane*LINE_W+:LINE_W];
      retire_ready[lane] = !retire_lane_valid[lane] ||
          done_before[{retire_lane_line[lane*LINE_W+:LINE_W], quad_half[retire_slot][lane]}];
      if (retire_lane_valid[lane] &&
          error_before[{retire_lane_line[lane*LINE_W+:LINE_W], quad_half[retire_slot][lane]}]) begin
        retire_expect_error[lane] = 1'b1;
      end
    end
  end

  // tag side rules
  always @(posedge clk) begin
    if (rst_n) begin
      if (line_alloc_valid) begin
        line_free :
        assert (line_refs[line_alloc_line] == 8'd0)
        else $error("line %0d reallocated while referenced", line_alloc_line);
        line_not_pending :
        assert (!sector_pending[{line_alloc_line, 1'b0}] &&
                !sector_pending[{line_alloc_line, 1'b1}])
        else $error("line %0d reallocated with a sector pending", line_alloc_line);
      end
      if (miss_alloc_valid) begin
        miss_id_free :
        assert (!id_busy[miss_alloc_id])
        else $error("miss id %0d allocated twice", miss_alloc_id);
        miss_line_allocated :
        assert (line_allocated[miss_alloc_line])
        else $error("miss on line %0d before its allocation", miss_alloc_line);
      end
      if (fill_accept) begin
        fill_id_allocated :
        assert (id_busy[fill_id])
        else $error("fill for miss id %0d that is not allocated", fill_id);
      end
      if (fill_done_valid) begin
        fill_done_sector :
        assert ({fill_done_line, fill_done_half} == id_sector[fill_done_id])
        else $error("fill done for id %0d names the wrong sector", fill_done_id);
      end
    end
  end

  // order, readiness and lane flags
  always @(posedge clk) begin
    if (rst_n) begin
      if (retire_valid) begin
        retire_in_order :
        assert (retire_seq < push_seq &&
                retire_lane_valid == (quad_valid[retire_slot] & ~quad_desc_error[retire_slot]) &&
                &retire_line_match)
        else $error("retire %0d does not match the oldest quad", retire_seq);
        retire_when_ready :
        assert (&retire_ready)
        else $error("retire %0d read a sector before its fill was written", retire_seq);
      end
      if (pop) begin
        response_after_retire :
        assert (response_seq < retire_seq)
        else $error("response %0d before its retire", response_seq);
        response_lanes :
        assert (m_tex_rsp_lane_valid == quad_valid[response_slot] &&
                (m_tex_rsp_lane_error & m_tex_rsp_lane_valid) == quad_expect_error[response_slot])
        else $error("response %0d lane flags differ from its quad", response_seq);
      end
      in_flight_bound :
      assert (push_seq - response_seq <= IN_FLIGHT)
      else $error("more quads in flight than the queue and pipeline hold");
    end
  end

  // shadow update
  always @(posedge clk) begin
    if (!rst_n) begin
      id_busy        <= {MISSES{1'b0}};
      sector_pending <= {(2 * LINES) {1'b0}};
      sector_done    <= {(2 * LINES) {1'b0}};
      sector_error   <= {(2 * LINES) {1'b0}};
      done_before    <= {(2 * LINES) {1'b0}};
      error_before   <= {(2 * LINES) {1'b0}};
      line_allocated <= {LINES{1'b0}};
      for (index = 0; index < LINES; index = index + 1) begin
        line_refs[index] <= 8'd0;
      end
      push_seq     <= 32'd0;
      retire_seq   <= 32'd0;
      response_seq <= 32'd0;
    end else begin
      done_before  <= sector_done;
      error_before <= sector_error;
      for (index = 0; index < LINES; index = index + 1) begin
        line_refs[index] <= line_refs_next[index];
      end

      if (fill_accept) begin
        id_busy[fill_id] <= 1'b0;
      end
      if (miss_alloc_valid) begin
        id_busy[miss_alloc_id] <= 1'b1;
        id_sector[miss_alloc_id] <= {miss_alloc_line, miss_alloc_half};
        sector_pending[{miss_alloc_line, miss_alloc_half}] <= 1'b1;
      end
      if (fill_done_valid) begin
        sector_pending[{fill_done_line, fill_done_half}] <= 1'b0;
        sector_done[{fill_done_line, fill_done_half}] <= 1'b1;
        sector_error[{fill_done_line, fill_done_half}] <= fill_done_error;
      end
      if (line_alloc_valid) begin
        line_allocated[line_alloc_line] <= 1'b1;
        sector_done[{line_alloc_line, 1'b0}] <= 1'b0;
        sector_done[{line_alloc_line, 1'b1}] <= 1'b0;
        sector_error[{line_alloc_line, 1'b0}] <= 1'b0;
        sector_error[{line_alloc_line, 1'b1}] <= 1'b0;
      end

      if (push) begin
        quad_valid[push_slot] <= rob_push_lane_valid;
        quad_desc_error[push_slot] <= rob_push_lane_error;
        quad_half[push_slot] <= rob_push_lane_half;
        quad_line[push_slot] <= rob_push_lane_line;
        push_seq <= push_seq + 32'd1;
      end
      if (retire_valid) begin
        quad_expect_error[retire_slot] <= retire_expect_error;
        retire_seq <= retire_seq + 32'd1;
      end
      if (pop) begin
        response_seq <= response_seq + 32'd1;
      end
    end
  end

endmodule

bind ctc_l1_data ctc_l1_data_chk u_ctc_l1_data_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rob_push_valid      (rob_push_valid),
    .rob_push_ready      (rob_push_ready),
    .rob_push_lane_valid (rob_push_lane_valid),
    .rob_push_lane_error (rob_push_lane_error),
    .rob_push_lane_line  (rob_push_lane_line),
    .rob_push_lane_half  (rob_push_lane_half),
    .line_alloc_valid    (line_alloc_valid),
    .line_alloc_line     (line_alloc_line),
    .miss_alloc_valid    (miss_alloc_valid),
    .miss_alloc_id       (miss_alloc_id),
    .miss_alloc_line     (miss_alloc_line),
    .miss_alloc_half     (miss_alloc_half),
    .fill_done_valid     (fill_done_valid),
    .fill_done_id        (fill_done_id),
    .fill_done_line      (fill_done_line),
    .fill_done_half      (fill_done_half),
    .fill_done_error     (fill_done_error),
    .retire_valid        (retire_valid),
    .retire_lane_valid   (retire_lane_valid),
    .retire_lane_line    (retire_lane_line),
    .s_fill_valid        (s_fill_valid),
    .s_fill_ready        (s_fill_ready),
    .s_fill_data         (s_fill_data),
    .m_tex_rsp_valid     (m_tex_rsp_valid),
    .m_tex_rsp_ready     (m_tex_rsp_ready),
    .m_tex_rsp_lane_valid(m_tex_rsp_lane_valid),
    .m_tex_rsp_lane_error(m_tex_rsp_lane_error),
    .m_tex_rsp_data      (m_tex_rsp_data),
    .rob_count           (u_rob.count_reg),
    .rob_next_valid      (u_rob.next_valid_reg),
    .rob_head_valid      (u_rob.head_valid_reg),
    .rob_push_ptr        (u_rob.push_ptr_reg),
    .rob_head_ptr        (u_rob.head_ptr_reg),
    .rob_pass_valid      (u_rob.pass_valid_reg),
    .rob_pass_last       (u_rob.pass_last_reg),
    .out_data_valid      (u_out.data_valid_reg),
    .out_data_last       (u_out.data_last_reg),
    .out_count           (u_out.count_reg),
    .out_valid           (u_out.valid_reg),
    .out_full            (u_out.full_reg),
    .out_write_slot      (u_out.write_slot_reg),
    .out_read_slot       (u_out.read_slot_reg),
    .read_enable         (read_enable),
    .write_valid         (write_valid),
    .write_ram           (write_ram)
);
