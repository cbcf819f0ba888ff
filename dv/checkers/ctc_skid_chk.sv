module ctc_skid_chk #(
    parameter WIDTH = 8
) (
    input             clk,
    input             rst_n,
    input             s_valid,
    input             s_ready,
    input [WIDTH-1:0] s_data,
    input             m_valid,
    input             m_ready,
    input [WIDTH-1:0] m_data,
    input             skid_valid
);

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
  skid_behind_output :
  assert property (skid_valid |-> m_valid);
  no_push_when_full :
  assert property (skid_valid |-> !s_ready);
  ready_when_free :
  assert property ($past(rst_n) && !skid_valid |-> s_ready);

endmodule

bind ctc_skid ctc_skid_chk #(
    .WIDTH(WIDTH)
) u_ctc_skid_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_valid   (s_valid),
    .s_ready   (s_ready),
    .s_data    (s_data),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_data    (m_data),
    .skid_valid(skid_valid_reg)
);
