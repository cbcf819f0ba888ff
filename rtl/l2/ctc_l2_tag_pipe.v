`include "ctc_defs.vh"

module ctc_l2_tag_pipe #(
    parameter FIFO_DEPTH   = 7,
    parameter FIFO_COUNT_W = 4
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
    input  [                  `CTC_VER_W-1:0] bcast_version,
    input                                     s_req_valid,
    output                                    s_req_ready,
    input  [                  `CTC_REQ_W-1:0] s_req_data,
    input                                     s_retry_valid,
    output                                    s_retry_ready,
    input  [                  `CTC_REQ_W-1:0] s_retry_data,
    input                                     s_inst_valid,
    output                                    s_inst_ready,
    input  [             `CTC_MSHR_IDX_W-1:0] s_inst_entry,
    input  [                 `CTC_SLOT_W-1:0] s_inst_slot,
    input  [                  `CTC_VER_W-1:0] s_inst_version,
    input  [                  `CTC_CTX_W-1:0] s_inst_ctx,
    input  [            `CTC_TILE_ADDR_W-1:0] s_inst_tile,
    input                                     s_inst_line,
    input  [                 `CTC_LINE_W-1:0] s_inst_data,
    output                                    m_inst_done_valid,
    output [             `CTC_MSHR_IDX_W-1:0] m_inst_done_entry,
    output                                    m_miss_valid,
    output [                  `CTC_REQ_W-1:0] m_miss_data,
    output                                    m_miss_outdated,
    output                                    stat_hit,
    output                                    stat_miss,
    output [                  `CTC_CTX_W-1:0] stat_ctx,
    input                                     sweep_valid,
    output                                    sweep_ready,
    input  [          `CTC_SWEEP_INDEX_W-1:0] sweep_index,
    output                                    data_read_valid,
    output                                    data_write_valid,
    output [                             3:0] data_way,
    output                                    data_sector,
    output [                             6:0] data_set,
    output [                 `CTC_LINE_W-1:0] data_write_data,
    output                                    hit_valid,
    output [              `CTC_MISS_ID_W-1:0] hit_miss_id,
    output [                `CTC_L1_ID_W-1:0] hit_l1,
    input  [                FIFO_COUNT_W-1:0] fifo_count
);

  localparam SET_W = 7;
  localparam WAYS = 16;
  localparam WAY_W = 4;
  localparam LINE_ADDR_W = 33;
  localparam ADDR_HI_W = 26;
  localparam TAG_W = ADDR_HI_W + `CTC_SLOT_W + `CTC_VER_W;
  localparam TAGS_W = WAYS * TAG_W;
  localparam STATE_W = 4;
  localparam STATES_W = WAYS * STATE_W;
  localparam STATE_VALID = 3;
  localparam [SET_W-1:0] LAST_SET = 7'd127;
  localparam [FIFO_COUNT_W-1:0] FIFO_SLOTS = FIFO_DEPTH;

  // tag fields
  localparam TAG_VER_LSB = 0;
  localparam TAG_KEY_LSB = `CTC_VER_W;
  localparam TAG_KEY_W = ADDR_HI_W + `CTC_SLOT_W;
  localparam SWEEP_W = `CTC_SLOT_W + `CTC_VER_W;

  // The set is the XOR of the 7-bit groups of the line address, so the upper
  // 26 bits and the set together name the line and only those bits are stored.
  function [SET_W-1:0] set_of;
    input [LINE_ADDR_W-1:0] line_addr;
    begin
      set_of = line_addr[6:0] ^ line_addr[13:7] ^ line_addr[20:14] ^ line_addr[27:21]
          ^ {2'b00, line_addr[32:28]};
    end
  endfunction

  // init walk
  wire init_busy;
  wire [SET_W-1:0] init_addr;

  ctc_init_walk #(
      .ADDR_W(SET_W),
      .LAST  (LAST_SET)
  ) u_init_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (init_busy),
      .done (init_done),
      .addr (init_addr)
  );

  wire run = enable && init_done;

  // pipeline registers
  reg r_valid_reg;
  reg r_install_reg;
  reg r_sweep_reg;
  reg [WAY_W-1:0] r_way_reg;
  reg r_first_reg;
  reg [SET_W-1:0] r_set_reg;
  reg [ADDR_HI_W-1:0] r_addr_reg;
  reg [`CTC_SLOT_W-1:0] r_slot_reg;
  reg [`CTC_VER_W-1:0] r_version_reg;
  reg [`CTC_CTX_W-1:0] r_ctx_reg;
  reg r_sector_reg;
  reg r_outdated_reg;
  reg r_bumped_reg;
  reg [`CTC_MSHR_IDX_W-1:0] r_entry_reg;
  reg [`CTC_LINE_W-1:0] r_payload_reg;

  reg c_valid_reg;
  reg c_install_reg;
  reg c_sweep_reg;
  reg [WAY_W-1:0] c_way_reg;
  reg c_first_reg;
  reg [SET_W-1:0] c_set_reg;
  reg [ADDR_HI_W-1:0] c_addr_reg;
  reg [`CTC_SLOT_W-1:0] c_slot_reg;
  reg [`CTC_VER_W-1:0] c_version_reg;
  reg [`CTC_CTX_W-1:0] c_ctx_reg;
  reg c_sector_reg;
  reg c_outdated_reg;
  reg c_version_old_reg;
  reg [`CTC_MSHR_IDX_W-1:0] c_entry_reg;
  reg [`CTC_LINE_W-1:0] c_payload_reg;
  reg [TAGS_W-1:0] c_tags_reg;
  reg [STATES_W-1:0] c_state_reg;
  reg [`CTC_VER_W-1:0] c_shadow_reg;
  reg [WAYS-1:0] c_mask_reg;
  reg c_forward_reg;

  reg d_valid_reg;
  reg d_install_reg;
  reg d_sweep_reg;
  reg [WAY_W-1:0] d_way_reg;
  reg [`CTC_SLOT_W-1:0] d_sweep_slot_reg;
  reg [`CTC_VER_W-1:0] d_sweep_version_reg;
  reg d_sweep_bumped_reg;
  reg [`CTC_VER_W-1:0] d_sweep_bump_version_reg;
  reg d_first_reg;
  reg [SET_W-1:0] d_set_reg;
  reg [ADDR_HI_W-1:0] d_addr_reg;
  reg [`CTC_SLOT_W-1:0] d_slot_reg;
  reg [`CTC_VER_W-1:0] d_version_reg;
  reg [`CTC_CTX_W-1:0] d_ctx_reg;
  reg d_sector_reg;
  reg d_outdated_reg;
  reg d_version_old_reg;
  reg [`CTC_MSHR_IDX_W-1:0] d_entry_reg;
  reg [`CTC_LINE_W-1:0] d_payload_reg;
  reg [TAGS_W-1:0] d_tags_reg;
  reg [STATES_W-1:0] d_state_reg;
  reg [WAYS-1:0] d_mask_reg;
  reg [WAYS-1:0] d_exact_reg;
  reg [WAYS-1:0] d_other_reg;
  reg d_new_exact_reg;
  reg d_new_other_reg;
  reg d_forward_reg;

  reg w1_valid_reg;
  reg [SET_W-1:0] w1_set_reg;
  reg [TAGS_W-1:0] w1_tags_reg;
  reg [STATES_W-1:0] w1_state_reg;
  reg w1_tag_written_reg;
  reg [WAY_W-1:0] w1_way_reg;
  reg [`CTC_SLOT_W-1:0] w1_slot_reg;
  reg [`CTC_VER_W-1:0] w1_version_reg;

  reg q_hit_reg;
  reg [`CTC_MISS_ID_W-1:0] q_miss_id_reg;
  reg [`CTC_L1_ID_W-1:0] q_l1_reg;

  reg o_valid_reg;
  reg o_install_reg;
  reg o_sweep_reg;
  reg o_hit_reg;
  reg o_first_reg;
  reg o_version_old_reg;
  reg [`CTC_CTX_W-1:0] o_ctx_reg;
  reg [`CTC_MSHR_IDX_W-1:0] o_entry_reg;
  reg [`CTC_REQ_W-1:0] o_packet_reg;

  // output credit
  wire r_lookup = r_valid_reg && !r_install_reg && !r_sweep_reg;
  wire c_lookup = c_valid_reg && !c_install_reg && !c_sweep_reg;
  wire d_lookup = d_valid_reg && !d_install_reg && !d_sweep_reg;
  wire [3:0] in_flight = {3'b000, r_lookup}
      + {3'b000, c_lookup}
      + {3'b000, d_lookup}
      + {3'b000, o_valid_reg && o_hit_reg}
      + {3'b000, q_hit_reg};
  wire credit_ok = (fifo_count + in_flight) < FIFO_SLOTS;

  // issue, installs first, then sweep steps, retries and new requests
  // A sweep step that took a slot from a waiting lookup gives the next contested slot to the
  // lookup, so a scrubber at full rate leaves lookups at least every other slot.
  reg sweep_yield_reg;
  wire lookup_waiting = credit_ok && (s_retry_valid || s_req_valid);
  wire sweep_ok = run && !s_inst_valid && !(sweep_yield_reg && lookup_waiting);
  wire lookup_ok = run && !s_inst_valid && credit_ok && (!sweep_valid || sweep_yield_reg);
  wire issue_inst = run && s_inst_valid;
  wire issue_sweep = sweep_ok && sweep_valid;
  wire issue_retry = lookup_ok && s_retry_valid;
  wire issue_req = lookup_ok && !s_retry_valid && s_req_valid;
  wire issue = issue_inst || issue_sweep || issue_retry || issue_req;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_yield_reg <= 1'b0;
    end else if (issue_sweep && lookup_waiting) begin
      sweep_yield_reg <= 1'b1;
    end else if (issue_retry || issue_req) begin
      sweep_yield_reg <= 1'b0;
    end
  end

  assign s_inst_ready  = run;
  assign sweep_ready   = sweep_ok;
  assign s_retry_ready = lookup_ok;
  assign s_req_ready   = lookup_ok && !s_retry_valid;

  wire [`CTC_REQ_W-1:0] lookup_packet = s_retry_valid ? s_retry_data : s_req_data;
  wire [LINE_ADDR_W-1:0] i_line_addr = s_inst_valid ? {s_inst_tile, s_inst_line} :
      {lookup_packet[`CTC_REQ_TILE], lookup_packet[`CTC_REQ_LINE]};
  wire [`CTC_SLOT_W-1:0] i_slot = s_inst_valid ? s_inst_slot : lookup_packet[`CTC_REQ_SLOT];
  wire [`CTC_VER_W-1:0] i_version = s_inst_valid ? s_inst_version : lookup_packet[`CTC_REQ_VERSION];
  wire [`CTC_CTX_W-1:0] i_ctx = s_inst_valid ? s_inst_ctx : lookup_packet[`CTC_REQ_CTX];
  wire [SET_W-1:0] i_set = issue_sweep ? sweep_index[SET_W-1:0] : set_of(i_line_addr);

  // slot and version of every way, for the sweep compare
  reg [WAYS*SWEEP_W-1:0] c_sweep_fields;
  wire [`CTC_SLOT_W-1:0] c_sweep_slot;
  wire c_sweep_read = c_valid_reg && c_sweep_reg;
  wire [`CTC_VER_W-1:0] sweep_shadow_version;

  // version shadow
  wire [`CTC_VER_W-1:0] shadow_version;
  wire bump_valid;
  wire [`CTC_SLOT_W-1:0] bump_slot;
  wire [`CTC_VER_W-1:0] bump_version;

  ctc_l2_tag_shadow u_shadow (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_valid        (init_busy),
      .init_addr         (init_addr),
      .bcast_valid       (bcast_valid),
      .bcast_slot        (bcast_slot),
      .bcast_version     (bcast_version),
      .read_valid        (issue),
      .read_slot         (i_slot),
      .read_version      (shadow_version),
      .sweep_read_valid  (c_sweep_read),
      .sweep_read_slot   (c_sweep_slot),
      .sweep_read_version(sweep_shadow_version),
      .bump_valid        (bump_valid),
      .bump_slot         (bump_slot),
      .bump_version      (bump_version)
  );

  // A commit that reaches an operation in flight after its shadow read marks
  // it as carrying an old version, so an install never writes it.
  wire i_bump = bump_valid && (bump_slot == i_slot) && (bump_version != i_version);
  wire r_bump = bump_valid && (bump_slot == r_slot_reg) && (bump_version != r_version_reg);
  wire c_bump = bump_valid && (bump_slot == c_slot_reg) && (bump_version != c_version_reg);
  wire d_bump = bump_valid && (bump_slot == d_slot_reg) && (bump_version != d_version_reg);
  wire o_bump = bump_valid && (bump_slot == o_packet_reg[`CTC_REQ_SLOT])
      && (bump_version != o_packet_reg[`CTC_REQ_VERSION]);

  // issue to read
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= issue;
    end
    if (issue) begin
      r_install_reg <= s_inst_valid;
      r_sweep_reg <= issue_sweep;
      r_way_reg <= sweep_index[SET_W+:WAY_W];
      r_first_reg <= issue_req;
      r_set_reg <= i_set;
      r_addr_reg <= i_line_addr[LINE_ADDR_W-1:SET_W];
      r_slot_reg <= i_slot;
      r_version_reg <= i_version;
      r_ctx_reg <= i_ctx;
      r_sector_reg <= lookup_packet[`CTC_REQ_SECTOR];
      r_outdated_reg <= !s_inst_valid && !issue_sweep && lookup_packet[`CTC_REQ_OUTDATED];
      r_bumped_reg <= i_bump;
      r_entry_reg <= s_inst_entry;
      r_payload_reg  <= s_inst_valid ? s_inst_data :
          {{(`CTC_LINE_W - `CTC_REQ_W) {1'b0}}, lookup_packet};
    end
  end

  // tag and way state arrays
  wire [TAGS_W-1:0] tag_rdata;
  wire [STATES_W-1:0] state_rdata;
  wire tag_we;
  wire state_we;
  wire [TAGS_W-1:0] tags_next;
  wire [STATES_W-1:0] state_next;

  ctc_ram_1r1w #(
      .WIDTH (TAGS_W),
      .DEPTH (128),
      .ADDR_W(SET_W)
  ) u_tags (
      .clk  (clk),
      .we   (tag_we),
      .waddr(d_set_reg),
      .wdata(tags_next),
      .re   (issue),
      .raddr(i_set),
      .rdata(tag_rdata)
  );

  ctc_ram_1r1w #(
      .WIDTH (STATES_W),
      .DEPTH (128),
      .ADDR_W(SET_W)
  ) u_state (
      .clk  (clk),
      .we   (init_busy || state_we),
      .waddr(init_busy ? init_addr : d_set_reg),
      .wdata(init_busy ? {STATES_W{1'b0}} : state_next),
      .re   (issue),
      .raddr(i_set),
      .rdata(state_rdata)
  );

  // Every write is forwarded for three clocks after it is issued: to the read
  // stage, whose array read missed it, then to the compare stage input, then
  // to the decision stage as a patch of the one way the write replaced.
  wire r_forward = w1_valid_reg && (w1_set_reg == r_set_reg);
  wire [TAGS_W-1:0] r_tags = r_forward ? w1_tags_reg : tag_rdata;
  wire [STATES_W-1:0] r_state = r_forward ? w1_state_reg : state_rdata;

  // allocation mask
  reg [WAYS-1:0] r_mask;

  always @(*) begin
    case (cfg_part_mode)
      `CTC_PART_PARTITIONED: begin
        r_mask = cfg_way_mask[r_ctx_reg*`CTC_WAY_MASK_W+:`CTC_WAY_MASK_W];
      end
      `CTC_PART_STEREO: begin
        if ((r_ctx_reg == cfg_stereo_a) || (r_ctx_reg == cfg_stereo_b)) begin
          r_mask = cfg_way_mask[cfg_stereo_a*`CTC_WAY_MASK_W+:`CTC_WAY_MASK_W]
              | cfg_way_mask[cfg_stereo_b*`CTC_WAY_MASK_W+:`CTC_WAY_MASK_W];
        end else begin
          r_mask = cfg_way_mask[r_ctx_reg*`CTC_WAY_MASK_W+:`CTC_WAY_MASK_W];
        end
      end
      default: begin
        r_mask = {WAYS{1'b1}};
      end
    endcase
  end

  // read to compare
  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= r_valid_reg;
    end
    if (r_valid_reg) begin
      c_install_reg     <= r_install_reg;
      c_sweep_reg       <= r_sweep_reg;
      c_way_reg         <= r_way_reg;
      c_first_reg       <= r_first_reg;
      c_set_reg         <= r_set_reg;
      c_addr_reg        <= r_addr_reg;
      c_slot_reg        <= r_slot_reg;
      c_version_reg     <= r_version_reg;
      c_ctx_reg         <= r_ctx_reg;
      c_sector_reg      <= r_sector_reg;
      c_outdated_reg    <= r_outdated_reg;
      c_version_old_reg <= r_bumped_reg || r_bump || (shadow_version != r_version_reg);
      c_entry_reg       <= r_entry_reg;
      c_payload_reg     <= r_payload_reg;
      c_tags_reg        <= r_tags;
      c_state_reg       <= r_state;
      c_shadow_reg      <= shadow_version;
      c_mask_reg        <= r_mask;
      c_forward_reg     <= d_valid_reg && (d_set_reg == r_set_reg);
    end
  end

  // compare
  wire [TAGS_W-1:0] c_tags = c_forward_reg ? w1_tags_reg : c_tags_reg;
  wire [STATES_W-1:0] c_state = c_forward_reg ? w1_state_reg : c_state_reg;
  reg [WAYS-1:0] c_exact;
  reg [WAYS-1:0] c_other;
  reg [TAG_W-1:0] c_way_tag;
  reg c_key_equal;
  integer w;

  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      c_way_tag = c_tags[w*TAG_W+:TAG_W];
      c_key_equal = (c_way_tag[TAG_KEY_LSB+:TAG_KEY_W] == {c_addr_reg, c_slot_reg});
      c_exact[w] = c_key_equal && (c_way_tag[TAG_VER_LSB+:`CTC_VER_W] == c_version_reg);
      c_other[w] = c_key_equal && (c_way_tag[TAG_VER_LSB+:`CTC_VER_W] != c_shadow_reg);
      c_sweep_fields[w*SWEEP_W+:SWEEP_W] = c_way_tag[TAG_VER_LSB+:SWEEP_W];
    end
  end

  // The swept way's tag is complete here except for the write decided this clock, so its slot
  // addresses the sweep copy of the shadow now. A commit of that slot registered this clock
  // is not in the copy yet and replaces the version read.
  wire [SWEEP_W-1:0] c_sweep_tag = c_sweep_fields[c_way_reg*SWEEP_W+:SWEEP_W];
  assign c_sweep_slot = c_sweep_tag[`CTC_VER_W+:`CTC_SLOT_W];
  wire c_sweep_bump = bump_valid && (bump_slot == c_sweep_slot);

  // the line the decision stage may write now, seen by this operation's patch
  wire c_new_key_equal = ({d_addr_reg, d_slot_reg} == {c_addr_reg, c_slot_reg});

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
    end
    if (c_valid_reg) begin
      d_install_reg            <= c_install_reg;
      d_sweep_reg              <= c_sweep_reg;
      d_way_reg                <= c_way_reg;
      d_sweep_slot_reg         <= c_sweep_slot;
      d_sweep_version_reg      <= c_sweep_tag[`CTC_VER_W-1:0];
      d_sweep_bumped_reg       <= c_sweep_bump;
      d_sweep_bump_version_reg <= bump_version;
      d_first_reg              <= c_first_reg;
      d_set_reg                <= c_set_reg;
      d_addr_reg               <= c_addr_reg;
      d_slot_reg               <= c_slot_reg;
      d_version_reg            <= c_version_reg;
      d_ctx_reg                <= c_ctx_reg;
      d_sector_reg             <= c_sector_reg;
      d_outdated_reg           <= c_outdated_reg;
      d_version_old_reg        <= c_version_old_reg || c_bump;
      d_entry_reg              <= c_entry_reg;
      d_payload_reg            <= c_payload_reg;
      d_tags_reg               <= c_tags;
      d_state_reg              <= c_state;
      d_mask_reg               <= c_mask_reg;
      d_exact_reg              <= c_exact;
      d_other_reg              <= c_other;
      d_new_exact_reg          <= c_new_key_equal && (d_version_reg == c_version_reg);
      d_new_other_reg          <= c_new_key_equal && (d_version_reg != c_shadow_reg);
      d_forward_reg            <= d_valid_reg && (d_set_reg == c_set_reg);
    end
  end

  // decision
  wire [TAGS_W-1:0] d_tags = d_forward_reg ? w1_tags_reg : d_tags_reg;
  wire [STATES_W-1:0] d_state = d_forward_reg ? w1_state_reg : d_state_reg;
  wire [WAYS-1:0] d_patch = (d_forward_reg && w1_tag_written_reg) ?
      ({{(WAYS - 1) {1'b0}}, 1'b1} << w1_way_reg) : {WAYS{1'b0}};
  wire [WAYS-1:0] d_exact = (d_exact_reg & ~d_patch) | (d_patch & {WAYS{d_new_exact_reg}});
  wire [WAYS-1:0] d_other = (d_other_reg & ~d_patch) | (d_patch & {WAYS{d_new_other_reg}});
  wire d_refuse = d_version_old_reg || d_bump;
  wire d_inst = d_valid_reg && d_install_reg;

  // sweep compare against the shadow in force now
  wire d_sweep_patched = d_patch[d_way_reg];
  wire [`CTC_SLOT_W-1:0] d_sweep_slot = d_sweep_patched ? w1_slot_reg : d_sweep_slot_reg;
  wire [`CTC_VER_W-1:0] d_sweep_line_version = d_sweep_patched ? w1_version_reg :
      d_sweep_version_reg;
  wire d_sweep_bump = bump_valid && (bump_slot == d_sweep_slot);
  reg [`CTC_VER_W-1:0] d_sweep_shadow;

  // A line installed one clock earlier passed the install check against the shadow, so its
  // own version stands for the shadow until a later commit.
  always @(*) begin
    if (d_sweep_bump) begin
      d_sweep_shadow = bump_version;
    end else if (d_sweep_patched) begin
      d_sweep_shadow = w1_version_reg;
    end else if (d_sweep_bumped_reg) begin
      d_sweep_shadow = d_sweep_bump_version_reg;
    end else begin
      d_sweep_shadow = sweep_shadow_version;
    end
  end

  wire d_sweep_clear = d_valid_reg && d_sweep_reg && d_state[d_way_reg*STATE_W+STATE_VALID]
      && (d_sweep_line_version != d_sweep_shadow);
  wire d_hit;
  wire [WAY_W-1:0] d_hit_way;
  wire d_fill;
  wire [WAY_W-1:0] d_victim;

  ctc_l2_tag_decide #(
      .WAYS   (WAYS),
      .WAY_W  (WAY_W),
      .TAG_W  (TAG_W),
      .STATE_W(STATE_W)
  ) u_decide (
      .lookup      (d_lookup),
      .install     (d_inst),
      .req_outdated(d_outdated_reg),
      .refuse      (d_refuse),
      .mask        (d_mask_reg),
      .exact       (d_exact),
      .other       (d_other),
      .state       (d_state),
      .tags        (d_tags),
      .new_tag     ({d_addr_reg, d_slot_reg, d_version_reg}),
      .sweep_clear (d_sweep_clear),
      .sweep_way   (d_way_reg),
      .hit         (d_hit),
      .hit_way     (d_hit_way),
      .fill        (d_fill),
      .victim_way  (d_victim),
      .state_we    (state_we),
      .state_next  (state_next),
      .tag_we      (tag_we),
      .tags_next   (tags_next)
  );

  // data array access
  assign data_read_valid = d_hit;
  assign data_write_valid = d_fill;
  assign data_way = d_fill ? d_victim : d_hit_way;
  assign data_sector = d_sector_reg;
  assign data_set = d_set_reg;
  assign data_write_data = d_payload_reg;

  // last write
  always @(posedge clk) begin
    if (!rst_n) begin
      w1_valid_reg <= 1'b0;
    end else begin
      w1_valid_reg <= d_valid_reg;
    end
    if (d_valid_reg) begin
      w1_set_reg         <= d_set_reg;
      w1_tags_reg        <= tags_next;
      w1_state_reg       <= state_next;
      w1_tag_written_reg <= tag_we;
      w1_way_reg         <= d_victim;
      w1_slot_reg        <= d_slot_reg;
      w1_version_reg     <= d_version_reg;
    end
  end

  // output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      o_valid_reg <= 1'b0;
    end else begin
      o_valid_reg <= d_valid_reg;
    end
    if (d_valid_reg) begin
      o_install_reg     <= d_install_reg;
      o_sweep_reg       <= d_sweep_reg;
      o_hit_reg         <= d_hit;
      o_first_reg       <= d_first_reg;
      o_version_old_reg <= d_refuse;
      o_ctx_reg         <= d_ctx_reg;
      o_entry_reg       <= d_entry_reg;
      o_packet_reg      <= d_payload_reg[`CTC_REQ_W-1:0];
    end
  end

  wire o_lookup = o_valid_reg && !o_install_reg && !o_sweep_reg;

  assign m_miss_valid = o_lookup && !o_hit_reg;
  assign m_miss_data = o_packet_reg;
  assign m_miss_outdated = o_packet_reg[`CTC_REQ_OUTDATED] || o_version_old_reg || o_bump;
  assign m_inst_done_valid = o_valid_reg && o_install_reg;
  assign m_inst_done_entry = o_entry_reg;
  assign stat_hit = o_lookup && o_first_reg && o_hit_reg;
  assign stat_miss = o_lookup && o_first_reg && !o_hit_reg;
  assign stat_ctx = o_ctx_reg;

  // hit output queue
  // the bank output of a hit arrives one clock after Output
  always @(posedge clk) begin
    if (!rst_n) begin
      q_hit_reg <= 1'b0;
    end else begin
      q_hit_reg <= o_lookup && o_hit_reg;
    end
    if (o_lookup && o_hit_reg) begin
      q_miss_id_reg <= o_packet_reg[`CTC_REQ_MISS_ID];
      q_l1_reg      <= o_packet_reg[`CTC_REQ_L1];
    end
  end

  assign hit_valid = q_hit_reg;
  assign hit_miss_id = q_miss_id_reg;
  assign hit_l1 = q_l1_reg;

endmodule
