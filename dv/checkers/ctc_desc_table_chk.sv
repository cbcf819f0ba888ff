`include "ctc_defs.vh"

module ctc_desc_table_chk #(
    parameter NUM_L1 = `CTC_NUM_L1
) (
    input                          clk,
    input                          rst_n,
    input                          init_done,
    input                          s_dwr_valid,
    input                          s_dwr_ready,
    input [       `CTC_SLOT_W-1:0] s_dwr_slot,
    input [                   2:0] s_dwr_word,
    input [                  31:0] s_dwr_data,
    input [                   3:0] s_dwr_strb,
    input                          m_dwr_done,
    input                          m_dwr_error,
    input                          s_drd_valid,
    input                          s_drd_ready,
    input [       `CTC_SLOT_W-1:0] s_drd_slot,
    input [                   2:0] s_drd_word,
    input                          m_drd_done,
    input                          pending_valid,
    input [       `CTC_SLOT_W-1:0] pending_slot,
    input [        `CTC_VER_W-1:0] pending_version,
    input                          commit_hold,
    input                          commit_held,
    input                          commit_done,
    input [       `CTC_SLOT_W-1:0] commit_slot,
    input [        `CTC_VER_W-1:0] commit_version,
    input                          m_bcast_valid,
    input [       `CTC_SLOT_W-1:0] m_bcast_slot,
    input [       `CTC_DESC_W-1:0] m_bcast_desc,
    input                          m_l1_bcast_valid,
    input [       `CTC_DESC_W-1:0] m_l1_bcast_old_desc,
    input [            NUM_L1-1:0] s_refill_valid,
    input [            NUM_L1-1:0] s_refill_ready,
    input [NUM_L1*`CTC_SLOT_W-1:0] s_refill_slot,
    input [            NUM_L1-1:0] m_refill_rsp_valid,
    input [       `CTC_SLOT_W-1:0] m_refill_rsp_slot,
    input [       `CTC_DESC_W-1:0] m_refill_rsp_desc,
    input                          version_pending,
    input                          read_commit,
    input [       `CTC_SLOT_W-1:0] stage_owner,
    input [                   6:0] stage_words,
    input [                  27:0] stage_strb
);

  localparam SLOT_W = `CTC_SLOT_W;
  localparam DESC_W = `CTC_DESC_W;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire dwr_fire = s_dwr_valid && s_dwr_ready;
  wire drd_fire = s_drd_valid && s_drd_ready;
  wire version_fire = dwr_fire && (s_dwr_word == `CTC_DW_VERSION);

  // checker state
  reg dwr_open_reg;
  reg drd_open_reg;
  reg version_open_reg;
  reg [SLOT_W-1:0] version_slot_reg;
  reg bcast_seen_reg;
  reg [1:0] bcast_age_reg;
  reg bcast_open_reg;
  reg last_valid_reg;
  reg [SLOT_W-1:0] last_slot_reg;
  reg [DESC_W-1:0] last_desc_reg;
  reg l1_last_valid_reg;
  reg [SLOT_W-1:0] l1_last_slot_reg;
  reg [DESC_W-1:0] l1_last_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dwr_open_reg      <= 1'b0;
      drd_open_reg      <= 1'b0;
      version_open_reg  <= 1'b0;
      bcast_seen_reg    <= 1'b0;
      bcast_age_reg     <= 2'd0;
      bcast_open_reg    <= 1'b0;
      last_valid_reg    <= 1'b0;
      l1_last_valid_reg <= 1'b0;
    end else begin
      if (dwr_fire) begin
        dwr_open_reg <= 1'b1;
      end else if (m_dwr_done) begin
        dwr_open_reg <= 1'b0;
      end
      if (drd_fire) begin
        drd_open_reg <= 1'b1;
      end else if (m_drd_done) begin
        drd_open_reg <= 1'b0;
      end
      if (version_fire) begin
        version_open_reg <= 1'b1;
        version_slot_reg <= s_dwr_slot;
        bcast_seen_reg   <= 1'b0;
        bcast_age_reg    <= 2'd0;
      end else if (m_dwr_done) begin
        version_open_reg <= 1'b0;
      end
      if (m_bcast_valid) begin
        bcast_seen_reg <= 1'b1;
        last_valid_reg <= 1'b1;
        last_slot_reg  <= m_bcast_slot;
        last_desc_reg  <= m_bcast_desc;
      end else if (bcast_seen_reg && (bcast_age_reg != 2'd3)) begin
        bcast_age_reg <= bcast_age_reg + 2'd1;
      end
      if (m_bcast_valid) begin
        bcast_open_reg <= 1'b1;
      end else if (m_l1_bcast_valid) begin
        bcast_open_reg <= 1'b0;
      end
      if (m_l1_bcast_valid) begin
        l1_last_valid_reg <= 1'b1;
        l1_last_slot_reg  <= m_bcast_slot;
        l1_last_desc_reg  <= m_bcast_desc;
      end
    end
  end

  // request handshakes
  dwr_valid_held :
  assert property (s_dwr_valid && !s_dwr_ready |=> s_dwr_valid);
  dwr_payload_stable :
  assert property (s_dwr_valid && !s_dwr_ready |=> $stable(
      {s_dwr_slot, s_dwr_word, s_dwr_data, s_dwr_strb}
  ));
  drd_valid_held :
  assert property (s_drd_valid && !s_drd_ready |=> s_drd_valid);
  drd_payload_stable :
  assert property (s_drd_valid && !s_drd_ready |=> $stable({s_drd_slot, s_drd_word}));

  genvar k;
  generate
    for (k = 0; k < NUM_L1; k = k + 1) begin : g_refill
      refill_valid_held :
      assert property (s_refill_valid[k] && !s_refill_ready[k] |=> s_refill_valid[k]);
      refill_slot_stable :
      assert property (s_refill_valid[k] && !s_refill_ready[k] |=> $stable(
          s_refill_slot[k*SLOT_W+:SLOT_W]
      ));
    end
  endgenerate

  // one write and one read in flight
  dwr_single :
  assert property (dwr_open_reg |-> !s_dwr_ready);
  dwr_done_owned :
  assert property (m_dwr_done |-> dwr_open_reg);
  dwr_error_with_done :
  assert property (m_dwr_error |-> m_dwr_done);
  drd_single :
  assert property (drd_open_reg |-> !s_drd_ready);
  drd_done_owned :
  assert property (m_drd_done |-> drd_open_reg);

  // one broadcast per version write, at least two clocks before its done
  bcast_owned :
  assert property (m_bcast_valid |-> version_open_reg && !bcast_seen_reg);
  bcast_slot_match :
  assert property (m_bcast_valid |-> m_bcast_slot == version_slot_reg);
  done_after_bcast :
  assert property (m_dwr_done && version_open_reg |-> bcast_seen_reg && (bcast_age_reg >= 2'd1));
  version_no_error :
  assert property (m_dwr_done && version_open_reg |-> !m_dwr_error);

  // l1 broadcast with the done pulse, so the l1s apply it in the first clock of B
  l1_bcast_with_done :
  assert property (m_l1_bcast_valid |-> m_dwr_done && version_open_reg);
  version_done_l1_bcast :
  assert property (m_dwr_done && version_open_reg |-> m_l1_bcast_valid);
  l1_bcast_after_bcast :
  assert property (m_l1_bcast_valid |-> bcast_open_reg);

  // The l1s take the slot and record of the slice broadcast with the later valid, so both must
  // hold from the write back to the l1 broadcast, a version write taken right after the done
  // included.
  bcast_payload_stable :
  assert property (bcast_open_reg |-> (m_bcast_slot == last_slot_reg) &&
                   (m_bcast_desc == last_desc_reg));
  l1_bcast_old_desc :
  assert property (m_l1_bcast_valid && l1_last_valid_reg && (m_bcast_slot == l1_last_slot_reg)
                   |-> m_l1_bcast_old_desc == l1_last_desc_reg);

  // refill answers and l1 broadcasts in one order
  refill_rsp_single :
  assert property ($onehot0(m_refill_rsp_valid));
  refill_rsp_apart_from_l1_bcast :
  assert property (m_l1_bcast_valid |-> m_refill_rsp_valid == '0);
  refill_rsp_before_l1_bcast :
  assert property ((|m_refill_rsp_valid) && version_open_reg && (m_bcast_valid || bcast_seen_reg) &&
                   (m_refill_rsp_slot == version_slot_reg) |-> m_refill_rsp_desc == m_l1_bcast_old_desc);
  refill_rsp_after_l1_bcast :
  assert property ((|m_refill_rsp_valid) && l1_last_valid_reg &&
                   (m_refill_rsp_slot == l1_last_slot_reg) && !(version_open_reg &&
                   (m_bcast_valid || bcast_seen_reg) && (m_refill_rsp_slot == version_slot_reg))
                   |-> m_refill_rsp_desc == l1_last_desc_reg);

  // staging invariants
  genvar w;
  generate
    for (w = 0; w < 7; w = w + 1) begin : g_stage
      strobes_in_staged_words :
      assert property (!stage_words[w] |-> stage_strb[w*4+:4] == 4'd0);
    end
  endgenerate

  stage_owner_kept :
  assert property ((stage_words != 7'd0) && $past(stage_words != 7'd0) |-> $stable(stage_owner));
  stage_conflict_no_effect :
  assert property (dwr_fire && (s_dwr_word != `CTC_DW_VERSION) && (stage_words != 7'd0) &&
                   (stage_owner != s_dwr_slot) |=> m_dwr_error && $stable(
      {stage_owner, stage_words, stage_strb}
  ));
  stage_write_okay :
  assert property (dwr_fire && (s_dwr_word != `CTC_DW_VERSION) &&
                   ((stage_words == 7'd0) || (stage_owner == s_dwr_slot)) |=>
                   m_dwr_done && !m_dwr_error);

  // commit hold
  held_exact :
  assert property (commit_held == (pending_valid && commit_hold));
  pending_is_version_write :
  assert property (pending_valid |-> version_pending && version_open_reg &&
                   (pending_slot == version_slot_reg));
  pending_kept_while_held :
  assert property (commit_held |=> pending_valid && $stable({pending_slot, pending_version}));
  no_commit_while_held :
  assert property (read_commit |-> $past(!commit_held));

  // the scrubber learns a commit with its done
  commit_done_with_done :
  assert property (commit_done |-> m_dwr_done && version_open_reg);
  commit_done_matches_bcast :
  assert property (commit_done |-> last_valid_reg && (commit_slot == last_slot_reg) &&
                   (commit_version == last_desc_reg[`CTC_DESC_VERSION]));
  version_done_reported :
  assert property (m_dwr_done && version_open_reg |-> commit_done);

  // nothing accepted during the init walk
  init_quiet :
  assert property (!init_done |-> !s_dwr_ready && !s_drd_ready && (s_refill_ready == '0) &&
                   !m_bcast_valid && !m_l1_bcast_valid && (m_refill_rsp_valid == '0));
  init_stays_done :
  assert property (init_done |=> init_done);


  // cover points
  wire [1:0] bcast_texel = m_bcast_desc[`CTC_DESC_TEXEL];
  wire bcast_enabled = m_bcast_valid && m_bcast_desc[`CTC_DESC_ENABLE];

  reset_in_walk :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && $past(rst_n) && !$past(init_done));
  staging_conflict :
  cover property (m_dwr_error);
  version_only_commit :
  cover property (version_fire && (stage_words == 7'd0));
  partial_strobes :
  cover property (dwr_fire && (s_dwr_strb != 4'hf) && (s_dwr_strb != 4'h0));
  texel_1_byte :
  cover property (bcast_enabled && (bcast_texel == `CTC_TEXEL_1B));
  texel_2_bytes :
  cover property (bcast_enabled && (bcast_texel == `CTC_TEXEL_2B));
  texel_4_bytes :
  cover property (bcast_enabled && (bcast_texel == `CTC_TEXEL_4B));
  texel_8_bytes :
  cover property (bcast_enabled && (bcast_texel == `CTC_TEXEL_8B));

endmodule

bind ctc_desc_table ctc_desc_table_chk #(
    .NUM_L1(NUM_L1)
) u_ctc_desc_table_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .s_dwr_valid        (s_dwr_valid),
    .s_dwr_ready        (s_dwr_ready),
    .s_dwr_slot         (s_dwr_slot),
    .s_dwr_word         (s_dwr_word),
    .s_dwr_data         (s_dwr_data),
    .s_dwr_strb         (s_dwr_strb),
    .m_dwr_done         (m_dwr_done),
    .m_dwr_error        (m_dwr_error),
    .s_drd_valid        (s_drd_valid),
    .s_drd_ready        (s_drd_ready),
    .s_drd_slot         (s_drd_slot),
    .s_drd_word         (s_drd_word),
    .m_drd_done         (m_drd_done),
    .pending_valid      (pending_valid),
    .pending_slot       (pending_slot),
    .pending_version    (pending_version),
    .commit_hold        (commit_hold),
    .commit_held        (commit_held),
    .commit_done        (commit_done),
    .commit_slot        (commit_slot),
    .commit_version     (commit_version),
    .m_bcast_valid      (m_bcast_valid),
    .m_bcast_slot       (m_bcast_slot),
    .m_bcast_desc       (m_bcast_desc),
    .m_l1_bcast_valid   (m_l1_bcast_valid),
    .m_l1_bcast_old_desc(m_l1_bcast_old_desc),
    .s_refill_valid     (s_refill_valid),
    .s_refill_ready     (s_refill_ready),
    .s_refill_slot      (s_refill_slot),
    .m_refill_rsp_valid (m_refill_rsp_valid),
    .m_refill_rsp_slot  (m_refill_rsp_slot),
    .m_refill_rsp_desc  (m_refill_rsp_desc),
    .version_pending    (version_pending_reg),
    .read_commit        (read_commit_reg),
    .stage_owner        (stage_owner_reg),
    .stage_words        (stage_words_reg),
    .stage_strb         (stage_strb_reg)
);
