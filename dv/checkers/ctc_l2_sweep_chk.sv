`include "ctc_defs.vh"

module ctc_l2_sweep_chk (
    input clk,
    input rst_n,
    input enable,
    input init_done,
    input sweep_valid,
    input sweep_ready,
    input sweep_meta,
    input tag_sweep_valid,
    input tag_sweep_ready,
    input tag_install,
    input meta_sweep_valid,
    input meta_sweep_ready,
    input meta_install,
    input look_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // refusal of a step in a clock where no pipeline that still waits for it installs
  wire tag_waits = tag_sweep_valid && !tag_sweep_ready;
  wire meta_waits = meta_sweep_valid && !meta_sweep_ready;
  wire install_wait = (tag_waits && tag_install) || (meta_waits && meta_install);
  wire run = enable && init_done;
  wire free_refusal = sweep_valid && !sweep_ready && !install_wait && run;

  // metadata lookups lost to a sweep step
  wire look_lost = look_valid && meta_sweep_valid && meta_sweep_ready && sweep_meta;
  wire look_taken = look_valid && run && !meta_install && !look_lost;

  reg  free_refused_reg;
  reg  meta_won_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_refused_reg <= 1'b0;
      meta_won_reg     <= 1'b0;
    end else begin
      if (sweep_valid && sweep_ready) begin
        free_refused_reg <= 1'b0;
      end else if (free_refusal) begin
        free_refused_reg <= 1'b1;
      end
      if (look_lost) begin
        meta_won_reg <= 1'b1;
      end else if (look_taken) begin
        meta_won_reg <= 1'b0;
      end
    end
  end

  sweep_step_refused_once :
  assert property (free_refusal |-> !free_refused_reg);
  meta_lookup_every_other :
  assert property (meta_won_reg |-> !look_lost);
  meta_lookup_lost :
  cover property (look_lost);

endmodule

bind ctc_l2_slice ctc_l2_sweep_chk u_ctc_l2_sweep_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .enable          (enable),
    .init_done       (init_done),
    .sweep_valid     (sweep_valid),
    .sweep_ready     (sweep_ready),
    .sweep_meta      (sweep_index[`CTC_SWEEP_INDEX_W-1:8] == 3'd0),
    .tag_sweep_valid (tag_sweep_valid),
    .tag_sweep_ready (tag_sweep_ready),
    .tag_install     (inst_valid),
    .meta_sweep_valid(meta_sweep_valid),
    .meta_sweep_ready(meta_sweep_ready),
    .meta_install    (meta_inst_valid),
    .look_valid      (look_valid)
);
