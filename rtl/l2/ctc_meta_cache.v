`include "ctc_defs.vh"

module ctc_meta_cache #(
    parameter LINE_W = `CTC_ADDR_W - 5,
    parameter NIBBLE_W = 6,
    parameter CODE_W = 4,
    parameter DONE_TAG_W = 3
) (
    input                                     clk,
    input                                     rst_n,
    input                                     enable,
    output                                    init_done,
    input  [            `CTC_PART_MODE_W-1:0] cfg_part_mode,
    input  [                  `CTC_CTX_W-1:0] cfg_stereo_a,
    input  [                  `CTC_CTX_W-1:0] cfg_stereo_b,
    input  [`CTC_NUM_CTX*`CTC_WAY_MASK_W-1:0] cfg_way_mask,
    input                                     bcast_valid,
    input  [                 `CTC_SLOT_W-1:0] bcast_slot,
    input  [                 `CTC_DESC_W-1:0] bcast_desc,
    input                                     s_look_valid,
    input  [                      LINE_W-1:0] s_look_line,
    input  [                 `CTC_SLOT_W-1:0] s_look_slot,
    input  [                  `CTC_VER_W-1:0] s_look_version,
    input  [                    NIBBLE_W-1:0] s_look_nibble,
    output                                    m_look_valid,
    output                                    m_look_hit,
    output [                      CODE_W-1:0] m_look_code,
    input                                     s_inst_valid,
    output                                    s_inst_ready,
    input  [                      LINE_W-1:0] s_inst_line,
    input  [                 `CTC_SLOT_W-1:0] s_inst_slot,
    input  [                  `CTC_VER_W-1:0] s_inst_version,
    input  [                  `CTC_CTX_W-1:0] s_inst_ctx,
    input  [             `CTC_AXI_DATA_W-1:0] s_inst_data,
    input  [                  DONE_TAG_W-1:0] s_inst_tag,
    output                                    m_inst_done_valid,
    output [                  DONE_TAG_W-1:0] m_inst_done_tag,
    input                                     sweep_valid,
    output                                    sweep_ready,
    input  [          `CTC_SWEEP_INDEX_W-1:0] sweep_index
);

  localparam WAYS = 16;
  localparam WAY_W = 4;
  localparam SETS = 16;
  localparam SET_W = 4;
  localparam ADDR_TAG_W = LINE_W - SET_W;
  localparam TAG_W = ADDR_TAG_W + `CTC_SLOT_W + `CTC_VER_W;
  localparam STATE_W = 4;
  localparam ST_VALID = 3;
  localparam ROW_W = SET_W + WAY_W;
  localparam INIT_ROWS = 128;
  localparam INIT_ADDR_W = 7;
  localparam [31:0] LAST_ROW_WORD = INIT_ROWS - 1;
  localparam [INIT_ADDR_W-1:0] LAST_ROW = LAST_ROW_WORD[INIT_ADDR_W-1:0];

  // only the version of a broadcast descriptor is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CTC_DESC_W-1:0] unused_desc = bcast_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // initialization walk of the shadow
  wire init_busy;
  wire [INIT_ADDR_W-1:0] init_addr;

  ctc_init_walk #(
      .ADDR_W(INIT_ADDR_W),
      .LAST  (LAST_ROW)
  ) u_init_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (init_busy),
      .done (init_done),
      .addr (init_addr)
  );

  wire run = enable && init_done;

  // broadcast history for installs in flight
  reg [2:0] bcast_hist_reg;
  reg [`CTC_SLOT_W-1:0] bcast_slot_hist_reg[0:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      bcast_hist_reg <= 3'b000;
    end else begin
      bcast_hist_reg <= {bcast_hist_reg[1:0], bcast_valid};
    end
    bcast_slot_hist_reg[0] <= bcast_slot;
    bcast_slot_hist_reg[1] <= bcast_slot_hist_reg[0];
    bcast_slot_hist_reg[2] <= bcast_slot_hist_reg[1];
  end

  function bcast_kills;
    input [`CTC_SLOT_W-1:0] slot;
    begin
      bcast_kills = (bcast_hist_reg[0] && (bcast_slot_hist_reg[0] == slot)) ||
          (bcast_hist_reg[2] && (bcast_slot_hist_reg[2] == slot)) ||
          (bcast_hist_reg[1] && (bcast_slot_hist_reg[1] == slot));
    end
  endfunction

  // issue order install, sweep, lookup
  // A lookup that loses the slot reports no result and the MSHR file treats it as a miss.
  // A sweep step that took the slot of a lookup leaves the next contested slot to a lookup,
  // so lookups keep at least every other slot while the scrubber runs at full rate.
  reg  sweep_yield_reg;
  wire sweep_meta = (sweep_index[`CTC_SWEEP_INDEX_W-1:8] == 3'd0);
  assign s_inst_ready = run;
  assign sweep_ready  = run && !s_inst_valid && !(sweep_meta && sweep_yield_reg && s_look_valid);
  wire i_inst = s_inst_valid && run;
  wire i_sweep = sweep_valid && sweep_ready && sweep_meta;
  wire i_look = s_look_valid && run && !s_inst_valid && !i_sweep;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_yield_reg <= 1'b0;
    end else if (i_sweep && s_look_valid) begin
      sweep_yield_reg <= 1'b1;
    end else if (i_look) begin
      sweep_yield_reg <= 1'b0;
    end
  end

  wire [LINE_W-1:0] i_line = i_inst ? s_inst_line : s_look_line;
  wire [`CTC_SLOT_W-1:0] i_slot = i_inst ? s_inst_slot : s_look_slot;
  wire [SET_W-1:0] i_set = i_sweep ? sweep_index[SET_W-1:0] :
      (i_line[SET_W-1:0] ^ i_slot[SET_W-1:0]);

  // compare stage registers
  reg c_look_reg;
  reg c_inst_reg;
  reg c_sweep_reg;
  reg c_kill_reg;
  reg [SET_W-1:0] c_set_reg;
  reg [WAY_W-1:0] c_sweep_way_reg;
  reg [ADDR_TAG_W-1:0] c_addr_reg;
  reg [`CTC_SLOT_W-1:0] c_slot_reg;
  reg [`CTC_VER_W-1:0] c_version_reg;
  reg [NIBBLE_W-1:0] c_nibble_reg;
  reg [`CTC_CTX_W-1:0] c_ctx_reg;
  reg [`CTC_AXI_DATA_W-1:0] c_data_reg;
  reg [DONE_TAG_W-1:0] c_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_look_reg  <= 1'b0;
      c_inst_reg  <= 1'b0;
      c_sweep_reg <= 1'b0;
    end else begin
      c_look_reg  <= i_look;
      c_inst_reg  <= i_inst;
      c_sweep_reg <= i_sweep;
    end
    c_kill_reg      <= i_inst && bcast_kills(s_inst_slot);
    c_set_reg       <= i_set;
    c_sweep_way_reg <= sweep_index[SET_W+:WAY_W];
    c_addr_reg      <= i_line[LINE_W-1:SET_W];
    c_slot_reg      <= i_slot;
    c_version_reg   <= i_inst ? s_inst_version : s_look_version;
    c_nibble_reg    <= s_look_nibble;
    c_ctx_reg       <= s_inst_ctx;
    c_data_reg      <= s_inst_data;
    c_tag_reg       <= s_inst_tag;
  end

  // tag array
  wire [WAYS*TAG_W-1:0] tag_rdata;
  wire tag_we;
  wire [SET_W-1:0] tag_waddr;
  wire [WAYS*TAG_W-1:0] tag_wdata;

  ctc_ram_1r1w #(
      .WIDTH (WAYS * TAG_W),
      .DEPTH (2 * SETS),
      .ADDR_W(SET_W + 1)
  ) u_tags (
      .clk  (clk),
      .we   (tag_we),
      .waddr({1'b0, tag_waddr}),
      .wdata(tag_wdata),
      .re   (i_inst || i_sweep || i_look),
      .raddr({1'b0, i_set}),
      .rdata(tag_rdata)
  );

  // last tag write, forwarded to the two operations behind it
  reg last_valid_reg;
  reg [SET_W-1:0] last_set_reg;
  reg [WAY_W-1:0] last_way_reg;
  reg [TAG_W-1:0] last_tag_reg;

  wire [TAG_W-1:0] c_key = {c_addr_reg, c_slot_reg, c_version_reg};
  wire c_forward = last_valid_reg && (last_set_reg == c_set_reg);
  reg [WAYS*TAG_W-1:0] c_tags;
  integer w;

  always @(*) begin
    c_tags = tag_rdata;
    if (c_forward) begin
      c_tags[last_way_reg*TAG_W+:TAG_W] = last_tag_reg;
    end
  end

  reg [WAYS-1:0] c_exact;
  reg [WAYS-1:0] c_other;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      c_exact[w] = c_tags[w*TAG_W+:TAG_W] == c_key;
      c_other[w] = (c_tags[w*TAG_W+`CTC_VER_W+:TAG_W-`CTC_VER_W] == c_key[TAG_W-1:`CTC_VER_W]) &&
          !c_exact[w];
    end
  end

  // sweep target and its shadow version
  wire [`CTC_SLOT_W-1:0] c_sweep_slot = c_tags[c_sweep_way_reg*TAG_W+`CTC_VER_W+:`CTC_SLOT_W];
  wire [`CTC_VER_W-1:0] c_sweep_version = c_tags[c_sweep_way_reg*TAG_W+:`CTC_VER_W];
  wire [`CTC_VER_W-1:0] shadow_version;
  wire bump_valid;
  wire [`CTC_SLOT_W-1:0] bump_slot;
  wire [`CTC_VER_W-1:0] bump_version;

  // the sweep reads the shadow through the lookup port, which it has to itself in the compare stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CTC_VER_W-1:0] unused_sweep_version;
  /* verilator lint_on UNUSEDSIGNAL */

  ctc_l2_tag_shadow #(
      .SWEEP_COPY(0)
  ) u_shadow (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid        (init_busy),
      .init_addr         (init_addr),
      .bcast_valid       (bcast_valid),
      .bcast_slot        (bcast_slot),
      .bcast_version     (bcast_desc[`CTC_DESC_VERSION]),
      .read_valid        (c_sweep_reg),
      .read_slot         (c_sweep_slot),
      .read_version      (shadow_version),
      .sweep_read_valid  (1'b0),
      .sweep_read_slot   ({`CTC_SLOT_W{1'b0}}),
      .sweep_read_version(unused_sweep_version),
      .bump_valid        (bump_valid),
      .bump_slot         (bump_slot),
      .bump_version      (bump_version)
  );

  // write stage registers
  reg w_look_reg;
  reg w_inst_reg;
  reg w_sweep_reg;
  reg w_kill_reg;
  reg [SET_W-1:0] w_set_reg;
  reg [WAY_W-1:0] w_sweep_way_reg;
  reg [TAG_W-1:0] w_key_reg;
  reg [NIBBLE_W-1:0] w_nibble_reg;
  reg [`CTC_CTX_W-1:0] w_ctx_reg;
  reg [`CTC_AXI_DATA_W-1:0] w_data_reg;
  reg [DONE_TAG_W-1:0] w_tag_reg;
  reg [WAYS*TAG_W-1:0] w_tags_reg;
  reg [WAYS-1:0] w_exact_reg;
  reg [WAYS-1:0] w_other_reg;
  reg w_fix_exact_reg;
  reg w_fix_other_reg;
  reg [`CTC_VER_W-1:0] w_sweep_version_reg;
  reg [`CTC_SLOT_W-1:0] w_sweep_slot_reg;
  reg w_sweep_bump_reg;
  reg [`CTC_VER_W-1:0] w_sweep_bump_version_reg;

  // the write in this clock, compared now and applied a clock later
  wire w_write;
  wire [WAY_W-1:0] w_write_way;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_look_reg  <= 1'b0;
      w_inst_reg  <= 1'b0;
      w_sweep_reg <= 1'b0;
    end else begin
      w_look_reg  <= c_look_reg;
      w_inst_reg  <= c_inst_reg;
      w_sweep_reg <= c_sweep_reg;
    end
    w_kill_reg <= c_kill_reg || (c_inst_reg && bcast_kills(c_slot_reg));
    w_set_reg <= c_set_reg;
    w_sweep_way_reg <= c_sweep_way_reg;
    w_key_reg <= c_key;
    w_nibble_reg <= c_nibble_reg;
    w_ctx_reg <= c_ctx_reg;
    w_data_reg <= c_data_reg;
    w_tag_reg <= c_tag_reg;
    w_tags_reg <= c_tags;
    w_exact_reg <= c_exact;
    w_other_reg <= c_other;
    w_fix_exact_reg <= w_key_reg == c_key;
    w_fix_other_reg <= (w_key_reg[TAG_W-1:`CTC_VER_W] == c_key[TAG_W-1:`CTC_VER_W]) &&
        (w_key_reg != c_key);
    w_sweep_version_reg <= c_sweep_version;
    w_sweep_slot_reg <= c_sweep_slot;
    w_sweep_bump_reg <= bump_valid && (bump_slot == c_sweep_slot);
    w_sweep_bump_version_reg <= bump_version;
  end

  // take the write of the previous clock
  wire w_forward = last_valid_reg && (last_set_reg == w_set_reg);
  reg [WAYS*TAG_W-1:0] w_tags;
  reg [WAYS-1:0] w_exact;
  reg [WAYS-1:0] w_other;

  always @(*) begin
    w_tags  = w_tags_reg;
    w_exact = w_exact_reg;
    w_other = w_other_reg;
    if (w_forward) begin
      w_tags[last_way_reg*TAG_W+:TAG_W] = last_tag_reg;
      w_exact[last_way_reg] = w_fix_exact_reg;
      w_other[last_way_reg] = w_fix_other_reg;
    end
  end

  // way state in flops, read and written in this stage
  reg [WAYS*STATE_W-1:0] state_reg[0:SETS-1];
  wire [WAYS*STATE_W-1:0] w_state = state_reg[w_set_reg];

  // allocation mask
  reg [WAYS-1:0] w_mask;
  always @(*) begin
    case (cfg_part_mode)
      `CTC_PART_SHARED: w_mask = {WAYS{1'b1}};
      `CTC_PART_STEREO: begin
        if ((w_ctx_reg == cfg_stereo_a) || (w_ctx_reg == cfg_stereo_b)) begin
          w_mask = cfg_way_mask[cfg_stereo_a*`CTC_WAY_MASK_W+:`CTC_WAY_MASK_W] |
              cfg_way_mask[cfg_stereo_b*`CTC_WAY_MASK_W+:`CTC_WAY_MASK_W];
        end else begin
          w_mask = cfg_way_mask[w_ctx_reg*`CTC_WAY_MASK_W+:`CTC_WAY_MASK_W];
        end
      end
      default: w_mask = cfg_way_mask[w_ctx_reg*`CTC_WAY_MASK_W+:`CTC_WAY_MASK_W];
    endcase
  end

  wire w_live_inst = w_inst_reg && !w_kill_reg && !bcast_kills(w_key_reg[`CTC_VER_W+:`CTC_SLOT_W]);
  wire hit;
  wire [WAY_W-1:0] hit_way;
  wire fill;
  wire [WAY_W-1:0] victim_way;
  wire state_we;
  wire [WAYS*STATE_W-1:0] state_next;

  ctc_l2_tag_decide #(
      .WAYS   (WAYS),
      .WAY_W  (WAY_W),
      .TAG_W  (TAG_W),
      .STATE_W(STATE_W)
  ) u_decide (
      .lookup      (w_look_reg),
      .install     (w_live_inst),
      .req_outdated(1'b0),
      .sweep_clear (1'b0),
      .sweep_way   ({WAY_W{1'b0}}),
      .refuse      (1'b0),
      .mask        (w_mask),
      .exact       (w_exact),
      .other       (w_other),
      .state       (w_state),
      .tags        (w_tags),
      .new_tag     (w_key_reg),
      .hit         (hit),
      .hit_way     (hit_way),
      .fill        (fill),
      .victim_way  (victim_way),
      .state_we    (state_we),
      .state_next  (state_next),
      .tag_we      (tag_we),
      .tags_next   (tag_wdata)
  );

  assign tag_waddr = w_set_reg;
  assign w_write = tag_we;
  assign w_write_way = victim_way;

  // sweep drops a line whose version is not the shadow's
  wire sweep_fresh = w_forward && (last_way_reg == w_sweep_way_reg);
  wire [`CTC_SLOT_W-1:0] sweep_slot = sweep_fresh ? last_tag_reg[`CTC_VER_W+:`CTC_SLOT_W] :
      w_sweep_slot_reg;
  wire [`CTC_VER_W-1:0] sweep_line_version = sweep_fresh ? last_tag_reg[`CTC_VER_W-1:0] :
      w_sweep_version_reg;
  wire sweep_bump_now = bump_valid && (bump_slot == sweep_slot);
  reg [`CTC_VER_W-1:0] sweep_shadow;

  // A line installed one clock earlier passed the install check, so its own version stands for
  // the shadow read at Compare. A broadcast of its slot landing now still overrides it.
  always @(*) begin
    if (sweep_bump_now) begin
      sweep_shadow = bump_version;
    end else if (sweep_fresh) begin
      sweep_shadow = sweep_line_version;
    end else if (w_sweep_bump_reg) begin
      sweep_shadow = w_sweep_bump_version_reg;
    end else begin
      sweep_shadow = shadow_version;
    end
  end

  wire sweep_drop = w_sweep_reg && w_state[w_sweep_way_reg*STATE_W+ST_VALID] &&
      (sweep_line_version != sweep_shadow);

  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SETS; s = s + 1) begin
        state_reg[s] <= {WAYS * STATE_W{1'b0}};
      end
    end else if (sweep_drop) begin
      state_reg[w_set_reg][w_sweep_way_reg*STATE_W+ST_VALID] <= 1'b0;
    end else if (state_we) begin
      state_reg[w_set_reg] <= state_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= w_write;
    end
    last_set_reg <= w_set_reg;
    last_way_reg <= w_write_way;
    last_tag_reg <= w_key_reg;
  end

  // data array, row {set, way}
  wire [`CTC_AXI_DATA_W-1:0] data_rdata;

  ctc_ram_1r1w #(
      .WIDTH (`CTC_AXI_DATA_W),
      .DEPTH (SETS * WAYS),
      .ADDR_W(ROW_W)
  ) u_data (
      .clk  (clk),
      .we   (fill),
      .waddr({w_set_reg, victim_way}),
      .wdata(w_data_reg),
      .re   (w_look_reg && hit),
      .raddr({w_set_reg, hit_way}),
      .rdata(data_rdata)
  );

  // results
  reg r_look_reg;
  reg r_hit_reg;
  reg r_done_reg;
  reg [NIBBLE_W-1:0] r_nibble_reg;
  reg [DONE_TAG_W-1:0] r_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_look_reg <= 1'b0;
      r_done_reg <= 1'b0;
    end else begin
      r_look_reg <= w_look_reg;
      r_done_reg <= w_inst_reg;
    end
    r_hit_reg    <= hit;
    r_nibble_reg <= w_nibble_reg;
    r_tag_reg    <= w_tag_reg;
  end

  assign m_look_valid = r_look_reg;
  assign m_look_hit = r_look_reg && r_hit_reg;
  assign m_look_code = data_rdata[r_nibble_reg*CODE_W+:CODE_W];
  assign m_inst_done_valid = r_done_reg;
  assign m_inst_done_tag = r_tag_reg;

endmodule
