`include "ctc_defs.vh"

module ctc_desc_table #(
    parameter NUM_L1 = `CTC_NUM_L1
) (
    input  wire                          clk,
    input  wire                          rst_n,
    output wire                          init_done,
    // descriptor writes
    input  wire                          s_dwr_valid,
    output wire                          s_dwr_ready,
    input  wire [       `CTC_SLOT_W-1:0] s_dwr_slot,
    input  wire [                   2:0] s_dwr_word,
    input  wire [                  31:0] s_dwr_data,
    input  wire [                   3:0] s_dwr_strb,
    output wire                          m_dwr_done,
    output wire                          m_dwr_error,
    // descriptor reads
    input  wire                          s_drd_valid,
    output wire                          s_drd_ready,
    input  wire [       `CTC_SLOT_W-1:0] s_drd_slot,
    input  wire [                   2:0] s_drd_word,
    output wire                          m_drd_done,
    output wire [                  31:0] m_drd_data,
    // scrubber hold
    output wire                          pending_valid,
    output wire [       `CTC_SLOT_W-1:0] pending_slot,
    output wire [        `CTC_VER_W-1:0] pending_version,
    input  wire                          commit_hold,
    output wire                          commit_held,
    output wire                          commit_done,
    output wire [       `CTC_SLOT_W-1:0] commit_slot,
    output wire [        `CTC_VER_W-1:0] commit_version,
    // commit broadcast to the slice shadows
    output wire                          m_bcast_valid,
    output wire [       `CTC_SLOT_W-1:0] m_bcast_slot,
    output wire [       `CTC_DESC_W-1:0] m_bcast_desc,
    // commit broadcast to the l1 descriptor caches, slot and record on m_bcast_*
    output wire                          m_l1_bcast_valid,
    output wire [       `CTC_DESC_W-1:0] m_l1_bcast_old_desc,
    // l1 refills
    input  wire [            NUM_L1-1:0] s_refill_valid,
    output wire [            NUM_L1-1:0] s_refill_ready,
    input  wire [NUM_L1*`CTC_SLOT_W-1:0] s_refill_slot,
    output wire [            NUM_L1-1:0] m_refill_rsp_valid,
    output wire [       `CTC_SLOT_W-1:0] m_refill_rsp_slot,
    output wire [       `CTC_DESC_W-1:0] m_refill_rsp_desc
);

  localparam SLOT_W = `CTC_SLOT_W;
  localparam DESC_W = `CTC_DESC_W;
  localparam STAGED_WORDS = 7;
  localparam L1_IDX_W = (NUM_L1 > 1) ? $clog2(NUM_L1) : 1;
  localparam [31:0] SLOT_COUNT = `CTC_NUM_SLOT;
  localparam [31:0] LAST_SLOT_WORD = SLOT_COUNT - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_WORD[SLOT_W-1:0];

  // register words of a slot, unlisted bits read as zero
  // the record bits above the version are spare
  /* verilator lint_off UNUSEDSIGNAL */
  function [8*32-1:0] desc_words;
    input [DESC_W-1:0] desc;
    reg [`CTC_DESC_BASE_W-1:0] base;
    reg [`CTC_DESC_BASE_W-1:0] meta;
    begin
      base = desc[`CTC_DESC_BASE];
      meta = desc[`CTC_DESC_META];
      desc_words = {8 * 32{1'b0}};
      desc_words[0*32+12+:20] = base[19:0];
      desc_words[1*32+:8] = base[27:20];
      desc_words[2*32+:16] = desc[`CTC_DESC_PITCH];
      desc_words[3*32+0] = desc[`CTC_DESC_ENABLE];
      desc_words[3*32+1+:2] = desc[`CTC_DESC_TEXEL];
      desc_words[3*32+4] = desc[`CTC_DESC_COMP];
      desc_words[3*32+8+:3] = desc[`CTC_DESC_CTX];
      desc_words[4*32+12+:20] = meta[19:0];
      desc_words[5*32+:8] = meta[27:20];
      desc_words[6*32+:32] = desc[`CTC_DESC_CLEAR];
      desc_words[7*32+:8] = desc[`CTC_DESC_VERSION];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // descriptor record from register words, unlisted bits dropped
  // register bits outside the fields are ignored on write
  /* verilator lint_off UNUSEDSIGNAL */
  function [DESC_W-1:0] words_desc;
    input [8*32-1:0] words;
    begin
      words_desc = {DESC_W{1'b0}};
      words_desc[`CTC_DESC_ENABLE] = words[3*32+0];
      words_desc[`CTC_DESC_BASE] = {words[1*32+:8], words[0*32+12+:20]};
      words_desc[`CTC_DESC_PITCH] = words[2*32+:16];
      words_desc[`CTC_DESC_TEXEL] = words[3*32+1+:2];
      words_desc[`CTC_DESC_COMP] = words[3*32+4];
      words_desc[`CTC_DESC_META] = {words[5*32+:8], words[4*32+12+:20]};
      words_desc[`CTC_DESC_CTX] = words[3*32+8+:3];
      words_desc[`CTC_DESC_CLEAR] = words[6*32+:32];
      words_desc[`CTC_DESC_VERSION] = words[7*32+:8];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // init walk
  wire              init_busy;
  wire [SLOT_W-1:0] init_slot;

  ctc_init_walk #(
      .ADDR_W(SLOT_W),
      .LAST  (LAST_SLOT)
  ) u_init_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (init_busy),
      .done (init_done),
      .addr (init_slot)
  );

  // descriptor write acceptance
  reg dwr_busy_reg;
  reg dwr_done_reg;
  reg dwr_error_reg;

  wire dwr_fire = s_dwr_valid && s_dwr_ready;
  wire dwr_version = (s_dwr_word == `CTC_DW_VERSION);
  wire version_accept = dwr_fire && dwr_version;
  wire stage_accept = dwr_fire && !dwr_version;

  // staging buffer
  reg [SLOT_W-1:0] stage_owner_reg;
  reg [STAGED_WORDS-1:0] stage_words_reg;
  reg [STAGED_WORDS*4-1:0] stage_strb_reg;
  reg [STAGED_WORDS*32-1:0] stage_data_reg;

  wire stage_busy = |stage_words_reg;
  wire stage_conflict = stage_busy && (stage_owner_reg != s_dwr_slot);
  wire stage_write = stage_accept && !stage_conflict;

  // pending version write
  reg version_pending_reg;
  reg [SLOT_W-1:0] version_slot_reg;
  reg [7:0] version_data_reg;
  reg version_strb_reg;

  // pending descriptor read
  reg drd_busy_reg;
  reg drd_pending_reg;
  reg [SLOT_W-1:0] drd_slot_reg;
  reg [2:0] drd_word_reg;
  reg drd_done_reg;
  reg [31:0] drd_data_reg;

  // pipeline: issue, ram read, data, write back
  reg [NUM_L1-1:0] read_refill_reg;
  reg read_drd_reg;
  reg read_commit_reg;
  reg [SLOT_W-1:0] read_slot_reg;
  reg [NUM_L1-1:0] data_refill_reg;
  reg data_drd_reg;
  reg data_commit_reg;
  reg [SLOT_W-1:0] data_slot_reg;
  reg [DESC_W-1:0] data_desc_reg;
  reg write_commit_reg;
  reg [DESC_W-1:0] write_desc_reg;
  reg [DESC_W-1:0] write_old_desc_reg;
  reg done_wait_reg;
  reg commit_done_reg;

  wire [DESC_W-1:0] ram_rdata;

  // refill request queues
  wire [NUM_L1-1:0] refill_queue_ready;
  // queue occupancy is visible through ready and valid alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_L1*2-1:0] refill_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_L1-1:0] refill_head_valid;
  wire [NUM_L1*SLOT_W-1:0] refill_head_slot;
  wire [NUM_L1-1:0] refill_pop;
  wire [NUM_L1-1:0] refill_grant;
  wire [L1_IDX_W-1:0] refill_grant_idx;
  wire refill_grant_valid;
  wire refill_go;

  genvar k;
  generate
    for (k = 0; k < NUM_L1; k = k + 1) begin : g_refill
      ctc_fifo #(
          .WIDTH  (SLOT_W),
          .DEPTH  (2),
          .COUNT_W(2)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(s_refill_valid[k] && s_refill_ready[k]),
          .s_ready(refill_queue_ready[k]),
          .s_data (s_refill_slot[k*SLOT_W+:SLOT_W]),
          .m_valid(refill_head_valid[k]),
          .m_ready(refill_pop[k]),
          .m_data (refill_head_slot[k*SLOT_W+:SLOT_W]),
          .count  (refill_queue_count[k*2+:2])
      );

      assign s_refill_ready[k] = refill_queue_ready[k] && init_done;
    end
  endgenerate

  ctc_rr_arb #(
      .N    (NUM_L1),
      .IDX_W(L1_IDX_W)
  ) u_refill_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (refill_head_valid),
      .advance    (refill_go),
      .grant      (refill_grant),
      .grant_idx  (refill_grant_idx),
      .grant_valid(refill_grant_valid)
  );

  // Refill answers leave two clocks after their RAM read and the l1 broadcast two clocks after
  // its write back, so every l1 receives both in RAM port order and a refill never waits for a
  // commit. The l1s apply the broadcast in the clock after done, the first clock of B.

  // The l1 broadcast has no slot and record of its own. The l1s take those of m_bcast_* with
  // m_l1_bcast_valid, which is safe because s_dwr_ready stays low until the done, so the next
  // version write cannot reach version_slot_reg or write_desc_reg before then.

  // port schedule: init walk, write back, commit read, descriptor read, refill
  wire port_init = init_busy;
  wire port_write = init_done && write_commit_reg;
  wire port_free = init_done && !write_commit_reg;
  // a version write with wstrb[0] clear keeps the committed version, so it cannot alias and is not shown to the scrubber
  wire commit_go = port_free && version_pending_reg && !(version_strb_reg && commit_hold);
  wire drd_go = port_free && !commit_go && drd_pending_reg;
  assign refill_go  = port_free && !commit_go && !drd_pending_reg && refill_grant_valid;

  assign refill_pop = refill_go ? refill_grant : {NUM_L1{1'b0}};

  wire [SLOT_W-1:0] refill_slot = refill_head_slot[refill_grant_idx*SLOT_W+:SLOT_W];

  reg  [SLOT_W-1:0] ram_addr;
  always @(*) begin
    if (port_init) begin
      ram_addr = init_slot;
    end else if (port_write || commit_go) begin
      ram_addr = version_slot_reg;
    end else if (drd_go) begin
      ram_addr = drd_slot_reg;
    end else begin
      ram_addr = refill_slot;
    end
  end

  wire ram_en = port_init || port_write || commit_go || drd_go || refill_go;
  wire ram_we = port_init || port_write;
  wire [DESC_W-1:0] ram_wdata = port_init ? {DESC_W{1'b0}} : write_desc_reg;

  ctc_ram_sp #(
      .WIDTH (DESC_W),
      .DEPTH (`CTC_NUM_SLOT),
      .ADDR_W(SLOT_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // write requests
  always @(posedge clk) begin
    if (!rst_n) begin
      dwr_busy_reg        <= 1'b0;
      dwr_done_reg        <= 1'b0;
      dwr_error_reg       <= 1'b0;
      version_pending_reg <= 1'b0;
      done_wait_reg       <= 1'b0;
      commit_done_reg     <= 1'b0;
    end else begin
      if (dwr_fire) begin
        dwr_busy_reg <= 1'b1;
      end else if (dwr_done_reg) begin
        dwr_busy_reg <= 1'b0;
      end

      if (version_accept) begin
        version_pending_reg <= 1'b1;
      end else if (commit_go) begin
        version_pending_reg <= 1'b0;
      end

      // version done two clocks after the write back
      done_wait_reg   <= write_commit_reg;
      commit_done_reg <= done_wait_reg;
      dwr_done_reg    <= stage_accept || done_wait_reg;
      dwr_error_reg <= stage_accept && stage_conflict;
    end
  end

  always @(posedge clk) begin
    if (version_accept) begin
      version_slot_reg <= s_dwr_slot;
      version_data_reg <= s_dwr_data[7:0];
      version_strb_reg <= s_dwr_strb[0];
    end
  end

  // staging
  integer word_index;
  integer byte_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_words_reg <= {STAGED_WORDS{1'b0}};
      stage_strb_reg  <= {STAGED_WORDS * 4{1'b0}};
    end else if (stage_write) begin
      for (word_index = 0; word_index < STAGED_WORDS; word_index = word_index + 1) begin
        if (s_dwr_word == word_index[2:0]) begin
          stage_words_reg[word_index] <= 1'b1;
          for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
            if (s_dwr_strb[byte_index]) begin
              stage_strb_reg[word_index*4+byte_index] <= 1'b1;
            end
          end
        end
      end
    end else if (data_commit_reg && (stage_owner_reg == data_slot_reg)) begin
      stage_words_reg <= {STAGED_WORDS{1'b0}};
      stage_strb_reg  <= {STAGED_WORDS * 4{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (stage_write) begin
      stage_owner_reg <= s_dwr_slot;
      for (word_index = 0; word_index < STAGED_WORDS; word_index = word_index + 1) begin
        for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
          if ((s_dwr_word == word_index[2:0]) && s_dwr_strb[byte_index]) begin
            stage_data_reg[word_index*32+byte_index*8+:8] <= s_dwr_data[byte_index*8+:8];
          end
        end
      end
    end
  end

  // read requests
  always @(posedge clk) begin
    if (!rst_n) begin
      drd_busy_reg    <= 1'b0;
      drd_pending_reg <= 1'b0;
      drd_done_reg    <= 1'b0;
    end else begin
      if (s_drd_valid && s_drd_ready) begin
        drd_busy_reg    <= 1'b1;
        drd_pending_reg <= 1'b1;
      end else begin
        if (drd_go) begin
          drd_pending_reg <= 1'b0;
        end
        if (drd_done_reg) begin
          drd_busy_reg <= 1'b0;
        end
      end
      drd_done_reg <= data_drd_reg;
    end
  end

  always @(posedge clk) begin
    if (s_drd_valid && s_drd_ready) begin
      drd_slot_reg <= s_drd_slot;
      drd_word_reg <= s_drd_word;
    end
  end

  // pipeline control
  always @(posedge clk) begin
    if (!rst_n) begin
      read_refill_reg  <= {NUM_L1{1'b0}};
      read_drd_reg     <= 1'b0;
      read_commit_reg  <= 1'b0;
      data_refill_reg  <= {NUM_L1{1'b0}};
      data_drd_reg     <= 1'b0;
      data_commit_reg  <= 1'b0;
      write_commit_reg <= 1'b0;
    end else begin
      read_refill_reg  <= refill_pop;
      read_drd_reg     <= drd_go;
      read_commit_reg  <= commit_go;
      data_refill_reg  <= read_refill_reg;
      data_drd_reg     <= read_drd_reg;
      data_commit_reg  <= read_commit_reg;
      write_commit_reg <= data_commit_reg;
    end
  end

  // commit merge
  wire [8*32-1:0] committed_words = desc_words(data_desc_reg);
  reg [8*32-1:0] merged_words;
  wire stage_hit = stage_owner_reg == data_slot_reg;

  always @(*) begin
    merged_words = committed_words;
    for (word_index = 0; word_index < STAGED_WORDS; word_index = word_index + 1) begin
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        if (stage_hit && stage_strb_reg[word_index*4+byte_index]) begin
          merged_words[word_index*32+byte_index*8+:8] =
              stage_data_reg[word_index*32+byte_index*8+:8];
        end
      end
    end
    if (version_strb_reg) begin
      merged_words[7*32+:8] = version_data_reg;
    end
  end

  // pipeline data
  always @(posedge clk) begin
    if (|{refill_pop, drd_go, commit_go}) begin
      read_slot_reg <= ram_addr;
    end
    if (|{read_refill_reg, read_drd_reg, read_commit_reg}) begin
      data_slot_reg <= read_slot_reg;
      data_desc_reg <= ram_rdata;
    end
    if (data_drd_reg) begin
      drd_data_reg <= committed_words[drd_word_reg*32+:32];
    end
    if (data_commit_reg) begin
      write_desc_reg     <= words_desc(merged_words);
      write_old_desc_reg <= data_desc_reg;
    end
  end

  assign s_dwr_ready         = init_done && !dwr_busy_reg;
  assign m_dwr_done          = dwr_done_reg;
  assign m_dwr_error         = dwr_error_reg;
  assign s_drd_ready         = init_done && !drd_busy_reg;
  assign m_drd_done          = drd_done_reg;
  assign m_drd_data          = drd_data_reg;
  assign pending_valid       = version_pending_reg && version_strb_reg;
  assign pending_slot        = version_slot_reg;
  assign pending_version     = version_data_reg;
  assign commit_held         = pending_valid && commit_hold;
  assign commit_done         = commit_done_reg;
  assign commit_slot         = version_slot_reg;
  assign commit_version      = write_desc_reg[`CTC_DESC_VERSION];
  assign m_bcast_valid       = write_commit_reg;
  assign m_bcast_slot        = version_slot_reg;
  assign m_bcast_desc        = write_desc_reg;
  assign m_l1_bcast_valid    = commit_done_reg;
  assign m_l1_bcast_old_desc = write_old_desc_reg;
  assign m_refill_rsp_valid  = data_refill_reg;
  assign m_refill_rsp_slot   = data_slot_reg;
  assign m_refill_rsp_desc   = data_desc_reg;

endmodule
