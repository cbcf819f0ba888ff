module ctc_fifo_chk #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input               clk,
    input               rst_n,
    input               s_valid,
    input               s_ready,
    input [  WIDTH-1:0] s_data,
    input               m_valid,
    input               m_ready,
    input [  WIDTH-1:0] m_data,
    input [COUNT_W-1:0] count
);

  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_WORD[COUNT_W-1:0];

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // upstream handshake
  s_valid_held :
  assert property (s_valid && !s_ready |=> s_valid);
  s_data_stable :
  assert property (s_valid && !s_ready |=> $stable(s_data));

  // downstream handshake
  m_valid_held :
  assert property (m_valid && !m_ready |=> m_valid);
  m_data_stable :
  assert property (m_valid && !m_ready |=> $stable(m_data));

  // occupancy
  count_bound :
  assert property (count <= FULL_COUNT);
  no_push_when_full :
  assert property (count == FULL_COUNT |-> !s_ready);
  no_pop_when_empty :
  assert property (count == '0 |-> !m_valid);
  valid_when_held :
  assert property (count != '0 |-> m_valid);
  count_step :
  assert property ($past(rst_n) |-> count == $past(count) + $past(push) - $past(pop));

endmodule

bind ctc_fifo ctc_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_ctc_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
