`include "ctc_defs.vh"

module ctc_l1_data_props (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     enable,
    input logic                                     rob_push_valid,
    input logic [                   `CTC_LANES-1:0] rob_push_lane_valid,
    input logic [                   `CTC_LANES-1:0] rob_push_lane_error,
    input logic [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] rob_push_lane_line,
    input logic [                   `CTC_LANES-1:0] rob_push_lane_half,
    input logic                                     line_alloc_valid,
    input logic [           `CTC_L1_LINE_IDX_W-1:0] line_alloc_line,
    input logic                                     miss_alloc_valid,
    input logic [               `CTC_MISS_ID_W-1:0] miss_alloc_id,
    input logic [           `CTC_L1_LINE_IDX_W-1:0] miss_alloc_line,
    input logic                                     miss_alloc_half,
    input logic                                     s_fill_valid,
    input logic [                  `CTC_FILL_W-1:0] s_fill_data,
    input logic                                     m_tex_rsp_ready,
    input logic                                     watch
);

  localparam LANES = `CTC_LANES;
  localparam LINE_W = `CTC_L1_LINE_IDX_W;
  localparam DEPTH = `CTC_ROB_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam SEQ_W = 8;
  localparam VALID_LSB = 0;
  localparam ERROR_LSB = LANES;

  logic                           init_done;
  logic                           rob_push_ready;
  logic                           fill_done_valid;
  logic [     `CTC_MISS_ID_W-1:0] fill_done_id;
  logic [             LINE_W-1:0] fill_done_line;
  logic                           fill_done_half;
  logic                           fill_done_error;
  logic                           retire_valid;
  logic [              LANES-1:0] retire_lane_valid;
  logic [       LANES*LINE_W-1:0] retire_lane_line;
  logic                           s_fill_ready;
  logic                           m_tex_rsp_valid;
  logic [              LANES-1:0] m_tex_rsp_lane_valid;
  logic [              LANES-1:0] m_tex_rsp_lane_error;
  logic [LANES*`CTC_SECTOR_W-1:0] m_tex_rsp_data;

  ctc_l1_data u_data (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable              (enable),
      .init_done           (init_done),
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
      .m_tex_rsp_data      (m_tex_rsp_data)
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

  // The error bit of an invalid lane is carried to the response and changes nothing else, so
  // it marks one quad. Every other quad is pushed without such a bit.
  function automatic logic marked(input logic [LANES-1:0] lane_valid,
                                  input logic [LANES-1:0] lane_error);
    return (lane_error & ~lane_valid) != '0;
  endfunction

  wire              push = rob_push_valid && rob_push_ready;
  wire              pop = m_tex_rsp_valid && m_tex_rsp_ready;

  logic [SEQ_W-1:0] push_count;
  logic [SEQ_W-1:0] pop_count;
  logic             watched;
  logic             watched_done;
  logic [SEQ_W-1:0] watched_seq;
  logic [LANES-1:0] watched_lanes;

  wire              watch_push = push && watch && !watched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_count   <= '0;
      pop_count    <= '0;
      watched      <= 1'b0;
      watched_done <= 1'b0;
    end else begin
      if (push) push_count <= push_count + 1'b1;
      if (pop) pop_count <= pop_count + 1'b1;
      if (watch_push) begin
        watched       <= 1'b1;
        watched_seq   <= push_count;
        watched_lanes <= rob_push_lane_valid;
      end
      if (pop && watched && pop_count == watched_seq) watched_done <= 1'b1;
    end
  end

  always_comb begin
    if (rob_push_valid) begin
      assume (marked(rob_push_lane_valid, rob_push_lane_error) == (watch && !watched));
    end
  end

  // a quad with sequence number seq carries the mark exactly when it is the watched one
  function automatic logic mark_expected(input logic [SEQ_W-1:0] seq);
    return watched && !watched_done && seq == watched_seq;
  endfunction

  function automatic logic mark_right(input logic [SEQ_W-1:0] seq,
                                      input logic [LANES-1:0] lane_valid,
                                      input logic [LANES-1:0] lane_error);
    return marked(lane_valid, lane_error) == mark_expected(seq) &&
        (!mark_expected(seq) || lane_valid == watched_lanes);
  endfunction

  // where the quads are, oldest first: response slots, data stage, pass register, queue
  wire [1:0] slots_used = u_data.u_out.count_reg;
  wire data_quad = u_data.u_out.data_valid_reg && u_data.u_out.data_last_reg;
  wire pass_quad = u_data.u_rob.pass_valid_reg && u_data.u_rob.pass_last_reg;
  wire [PTR_W:0] queued = u_data.u_rob.count_reg;
  wire [SEQ_W-1:0] in_flight = push_count - pop_count;
  wire [SEQ_W-1:0] data_seq = pop_count + SEQ_W'(slots_used);
  wire [SEQ_W-1:0] pass_seq = data_seq + SEQ_W'(data_quad);
  wire [SEQ_W-1:0] queue_seq = pass_seq + SEQ_W'(pass_quad);

  logic queue_marks_right;
  logic [PTR_W-1:0] index;
  logic [3*LANES+LANES*LINE_W-1:0] entry;

  always_comb begin
    queue_marks_right = 1'b1;
    for (int k = 0; k < DEPTH; k++) begin
      index = u_data.u_rob.head_ptr_reg + PTR_W'(k);
      entry = u_data.u_rob.entry_reg[index];
      if ((PTR_W + 1)'(k) < queued && !mark_right(
              queue_seq + SEQ_W'(k), entry[VALID_LSB+:LANES], entry[ERROR_LSB+:LANES]
          )) begin
        queue_marks_right = 1'b0;
      end
    end
  end

  wire [1:0] read_slot = {1'b0, u_data.u_out.read_slot_reg};
  wire [1:0] next_slot = {1'b0, !u_data.u_out.read_slot_reg};

  always_comb begin
    if (reset_seen) begin
      // responses in push order, the watched quad exactly once
      if (pop) begin
        response_in_order :
        assert (mark_right(pop_count, m_tex_rsp_lane_valid, m_tex_rsp_lane_error));
        response_pushed : assert (in_flight != '0);
      end

      // every quad between push and response is accounted for once
      quads_counted :
      assert (in_flight == SEQ_W'(queued) + SEQ_W'(pass_quad) + SEQ_W'(data_quad) +
              SEQ_W'(slots_used));
      queue_bound : assert (queued <= (PTR_W + 1)'(DEPTH));
      queue_room : assert (!u_data.u_rob.push_ready_reg || queued < (PTR_W + 1)'(DEPTH));
      slots_bound : assert (slots_used <= 2'd2);
      slots_flags :
      assert (u_data.u_out.valid_reg == (slots_used != 2'd0) &&
              u_data.u_out.full_reg == (slots_used == 2'd2) &&
              u_data.u_out.write_slot_reg == (u_data.u_out.read_slot_reg ^ slots_used[0]));
      queue_pointers :
      assert (u_data.u_rob.push_ptr_reg == u_data.u_rob.head_ptr_reg + PTR_W'(queued));
      head_in_queue : assert (!u_data.u_rob.head_valid_reg || queued != '0);
      next_in_queue :
      assert (queued >= (PTR_W + 1)'(u_data.u_rob.head_valid_reg) +
              (PTR_W + 1)'(u_data.u_rob.next_valid_reg));
      next_copy :
      assert (!u_data.u_rob.next_valid_reg || u_data.u_rob.next_entry_reg ==
              u_data.u_rob.entry_reg[u_data.u_rob.head_ptr_reg +
              PTR_W'(u_data.u_rob.head_valid_reg)]);
      watched_seen : assert (!watched_done || watched);
      watched_ahead : assert (!watched || watched_done || (watched_seq - pop_count) < in_flight);

      // the mark travels with its quad
      queue_marks : assert (queue_marks_right);
      if (u_data.u_rob.head_valid_reg) begin
        head_copy :
        assert (mark_right(
            queue_seq, u_data.u_rob.head_lane_valid_reg, u_data.u_rob.head_lane_error_reg
        ));
      end
      if (pass_quad) begin
        pass_mark :
        assert (mark_right(
            pass_seq, u_data.u_rob.pass_lane_valid_reg, u_data.u_rob.pass_lane_error_reg
        ));
      end
      if (data_quad) begin
        data_mark :
        assert (mark_right(
            data_seq, u_data.u_out.data_lane_valid_reg, u_data.u_out.data_lane_error_reg
        ));
      end
      if (slots_used != 2'd0) begin
        oldest_slot_mark :
        assert (mark_right(
            pop_count,
            u_data.u_out.slot_lane_valid_reg[read_slot],
            u_data.u_out.slot_lane_error_reg[read_slot]
        ));
      end
      if (slots_used == 2'd2) begin
        second_slot_mark :
        assert (mark_right(
            pop_count + 1'b1,
            u_data.u_out.slot_lane_valid_reg[next_slot],
            u_data.u_out.slot_lane_error_reg[next_slot]
        ));
      end
    end
  end

endmodule
