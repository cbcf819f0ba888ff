`include "ctc_defs.vh"

module ctc_meta_cache_chk #(
    parameter WAYS    = 16,
    parameter STATE_W = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    run,
    input logic                    s_look_valid,
    input logic                    s_inst_valid,
    input logic                    s_inst_ready,
    input logic                    sweep_valid,
    input logic                    sweep_ready,
    input logic                    i_look,
    input logic                    i_inst,
    input logic                    i_sweep,
    input logic                    w_look,
    input logic                    w_inst,
    input logic                    hit,
    input logic                    fill,
    input logic [             3:0] victim_way,
    input logic [        WAYS-1:0] w_mask,
    input logic [        WAYS-1:0] w_exact,
    input logic [WAYS*STATE_W-1:0] w_state,
    input logic                    m_look_valid,
    input logic                    m_inst_done_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one operation per clock, and none before the walk ends
  one_operation :
  assert property ($onehot0({i_look, i_inst, i_sweep}));
  quiet_until_ready :
  assert property (!run |-> !i_look && !i_inst && !i_sweep);
  look_offered :
  assert property (i_look |-> s_look_valid);
  install_priority :
  assert property (s_inst_valid && run |-> i_inst);
  sweep_below_install :
  assert property (sweep_ready |-> !s_inst_valid);
  install_ready_when_running :
  assert property (s_inst_ready == run);

  // a lookup reports three clocks after issue, an install is answered three clocks after issue
  look_reported :
  assert property (i_look |-> ##3 m_look_valid);
  look_not_invented :
  assert property (m_look_valid |-> $past(i_look, 3));
  install_answered :
  assert property (i_inst |-> ##3 m_inst_done_valid);
  install_not_invented :
  assert property (m_inst_done_valid |-> $past(i_inst, 3));

  // a valid way is hit at most once, and a line is filled only inside the allocation mask
  logic [WAYS-1:0] valid_exact;
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      valid_exact[w] = w_exact[w] && w_state[w*STATE_W+3];
    end
  end

  single_copy :
  assert property ((w_look || w_inst) |-> $onehot0(valid_exact));
  fill_in_mask :
  assert property (fill |-> w_mask[victim_way]);
  fill_absent :
  assert property (fill |-> valid_exact == '0);
  hit_only_lookup :
  assert property (hit |-> w_look || w_inst);

  // the scrubber holds a step until it is taken
  sweep_held :
  assume property (sweep_valid && !sweep_ready |=> sweep_valid);

endmodule

bind ctc_meta_cache ctc_meta_cache_chk #(
    .WAYS   (WAYS),
    .STATE_W(STATE_W)
) u_ctc_meta_cache_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .run              (run),
    .s_look_valid     (s_look_valid),
    .s_inst_valid     (s_inst_valid),
    .s_inst_ready     (s_inst_ready),
    .sweep_valid      (sweep_valid),
    .sweep_ready      (sweep_ready),
    .i_look           (i_look),
    .i_inst           (i_inst),
    .i_sweep          (i_sweep),
    .w_look           (w_look_reg),
    .w_inst           (w_inst_reg),
    .hit              (hit),
    .fill             (fill),
    .victim_way       (victim_way),
    .w_mask           (w_mask),
    .w_exact          (w_exact),
    .w_state          (w_state),
    .m_look_valid     (m_look_valid),
    .m_inst_done_valid(m_inst_done_valid)
);
