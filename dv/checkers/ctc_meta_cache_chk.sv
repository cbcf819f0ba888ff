`include "ctc_defs.vh"

module ctc_meta_cache_chk #(
    parameter WAYS    = 16,
    parameter STATE_W = 4,
    parameter SETS    = 16,
    parameter SET_W   = 4,
    parameter TAG_W   = 45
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
    input logic                    m_inst_done_valid,
    input logic                    bcast_valid,
    input logic [ `CTC_SLOT_W-1:0] bcast_slot,
    input logic [  `CTC_VER_W-1:0] bcast_version,
    input logic                    tag_we,
    input logic [       SET_W-1:0] tag_set,
    input logic [  WAYS*TAG_W-1:0] tag_wdata,
    input logic                    sweep_step,
    input logic [       SET_W-1:0] sweep_set,
    input logic [             3:0] sweep_way,
    input logic [WAYS*STATE_W-1:0] state            [SETS]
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

  // the checker's own copy of the tags
  logic [WAYS*TAG_W-1:0] tag_copy[SETS];
  always_ff @(posedge clk) begin
    if (tag_we) begin
      tag_copy[tag_set] <= tag_wdata;
    end
  end

  // shadow in force from the clock after a broadcast
  logic [`CTC_VER_W-1:0] shadow_copy[1024];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 1024; slot++) begin
        shadow_copy[slot] <= '0;
      end
    end else if (bcast_valid) begin
      shadow_copy[bcast_slot] <= bcast_version;
    end
  end

  // a swept way left valid holds the shadow version of its slot
  localparam KEY_W = `CTC_SLOT_W + `CTC_VER_W;

  function automatic logic key_current(input logic [KEY_W-1:0] key);
    return key[`CTC_VER_W-1:0] == shadow_copy[key[`CTC_VER_W+:`CTC_SLOT_W]];
  endfunction

  // A line installed under an old version, which no MSHR file sends, can outlive the step right
  // behind its install, because that step takes the line's own version for the shadow. A
  // broadcast of its slot in the install clock reaches that step, so the step is judged then.
  logic [KEY_W-1:0] install_key;
  logic             old_install;
  logic [SET_W-1:0] old_install_set;
  logic [      3:0] old_install_way;
  assign install_key = tag_wdata[victim_way*TAG_W+:KEY_W];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_install <= 1'b0;
    end else begin
      old_install <= tag_we && !key_current(install_key) &&
          !(bcast_valid && bcast_slot == install_key[`CTC_VER_W+:`CTC_SLOT_W]);
    end
    old_install_set <= tag_set;
    old_install_way <= victim_way;
  end

  wire step_judged = sweep_step &&
      !(old_install && old_install_set == sweep_set && old_install_way == sweep_way);

  logic swept_old;
  logic [SET_W-1:0] swept_set;
  logic [3:0] swept_way;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swept_old <= 1'b0;
    end else begin
      swept_old <= step_judged && !key_current(tag_copy[sweep_set][sweep_way*TAG_W+:KEY_W]);
    end
    swept_set <= sweep_set;
    swept_way <= sweep_way;
  end

  sweep_leaves_current_lines :
  assert property (swept_old |-> !state[swept_set][swept_way*STATE_W+3]);

  // the scrubber holds a step until it is taken
  sweep_held :
  assume property (sweep_valid && !sweep_ready |=> sweep_valid);

endmodule

bind ctc_meta_cache ctc_meta_cache_chk #(
    .WAYS   (WAYS),
    .STATE_W(STATE_W),
    .SETS   (SETS),
    .SET_W  (SET_W),
    .TAG_W  (TAG_W)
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
    .m_inst_done_valid(m_inst_done_valid),
    .bcast_valid      (bcast_valid),
    .bcast_slot       (bcast_slot),
    .bcast_version    (bcast_desc[`CTC_DESC_VERSION]),
    .tag_we           (tag_we),
    .tag_set          (tag_waddr),
    .tag_wdata        (tag_wdata),
    .sweep_step       (w_sweep_reg),
    .sweep_set        (w_set_reg),
    .sweep_way        (w_sweep_way_reg),
    .state            (state_reg)
);
