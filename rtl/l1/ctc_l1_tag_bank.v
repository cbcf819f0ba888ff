`include "ctc_defs.vh"

module ctc_l1_tag_bank #(
    parameter SET_W = 4,
    parameter WAY_W = 2,
    parameter TAG_W = 45,
    parameter REF_W = 9
) (
    input clk,
    input rst_n,

    // compare stage
    input      [       SET_W-1:0] c_set,
    input      [       TAG_W-1:0] c_tag,
    output reg [`CTC_L1_WAYS-1:0] c_tag_equal,

    // commit stage
    input                     m_valid,
    input  [       SET_W-1:0] m_set,
    input  [       TAG_W-1:0] m_tag,
    input  [`CTC_L1_WAYS-1:0] m_tag_equal,
    input  [             1:0] m_need_half,
    input                     m_outdated,
    input                     m_bound,
    input  [             1:0] m_sent_half,
    input  [       WAY_W-1:0] m_bound_way,
    output [       WAY_W-1:0] m_way,
    output                    m_alloc,
    output                    m_blocked,
    output [             1:0] m_miss_half,

    // commit actions
    input       miss_issue,
    input       miss_half,
    input       complete,
    input [2:0] complete_count,

    // sector fill, one clock after the data unit reported it
    input                   fill_valid,
    input [SET_W+WAY_W-1:0] fill_index,
    input                   fill_half,
    input                   fill_error,

    // retired lanes of this bank
    input [              `CTC_LANES-1:0] retire_valid,
    input [`CTC_LANES*(SET_W+WAY_W)-1:0] retire_index,

    // scrubber read and invalidate
    input  [SET_W+WAY_W-1:0] sweep_index,
    output                   sweep_tag_valid,
    output [`CTC_SLOT_W-1:0] sweep_slot,
    output [ `CTC_VER_W-1:0] sweep_version,
    input                    inv_valid,
    input  [SET_W+WAY_W-1:0] inv_index,
    input  [`CTC_SLOT_W-1:0] inv_slot,
    input  [ `CTC_VER_W-1:0] inv_version
);

  localparam WAYS = `CTC_L1_WAYS;
  localparam LANES = `CTC_LANES;
  localparam INDEX_W = SET_W + WAY_W;
  localparam LINES = 1 << INDEX_W;
  localparam SETS = 1 << SET_W;
  localparam [1:0] SECTOR_INVALID = 2'd0;
  localparam [1:0] SECTOR_PENDING = 2'd1;
  localparam [1:0] SECTOR_VALID = 2'd2;
  localparam KEY_W = `CTC_SLOT_W + `CTC_VER_W;

  // line state, indexed by {set, way}
  reg [LINES*TAG_W-1:0] tag_reg;
  reg [LINES-1:0] valid_reg;
  reg [LINES*4-1:0] sector_reg;
  reg [LINES*REF_W-1:0] refcount_reg;
  reg [SETS*WAY_W-1:0] victim_ptr_reg;

  reg [LINES*REF_W-1:0] refcount_next;
  reg [LINES-1:0] unreferenced;
  reg [REF_W-1:0] count_up;
  reg [REF_W-1:0] count_down;
  reg [INDEX_W:0] line;
  integer lane;

  // The increment of a completed pass is applied one clock later to keep the way choice out of
  // the count adders. The line it names is not a victim meanwhile.
  reg increment_valid_reg;
  reg [INDEX_W-1:0] increment_index_reg;
  reg [2:0] increment_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      increment_valid_reg <= 1'b0;
    end else begin
      increment_valid_reg <= complete;
    end
  end

  always @(posedge clk) begin
    if (complete) begin
      increment_index_reg <= {m_set, m_way};
      increment_count_reg <= complete_count;
    end
  end

  // reference counts
  always @(*) begin
    for (line = 0; line < LINES; line = line + 1) begin
      count_up = {REF_W{1'b0}};
      if (increment_valid_reg && (increment_index_reg == line[INDEX_W-1:0])) begin
        count_up = {{(REF_W - 3) {1'b0}}, increment_count_reg};
      end
      count_down = {REF_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (retire_valid[lane] && (retire_index[lane*INDEX_W+:INDEX_W] == line[INDEX_W-1:0])) begin
          count_down = count_down + 1'b1;
        end
      end
      refcount_next[line*REF_W+:REF_W] = refcount_reg[line*REF_W+:REF_W] + count_up - count_down;
      unreferenced[line[INDEX_W-1:0]]  = (refcount_reg[line*REF_W+:REF_W] == {REF_W{1'b0}});
    end
  end

  // tag compare, forwarding the tag written this clock
  reg [TAG_W-1:0] stored_tag;
  wire forward = miss_issue && m_alloc && (c_set == m_set);
  wire forward_equal = (c_tag == m_tag);
  integer way;

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      stored_tag = tag_reg[{c_set, way[WAY_W-1:0]}*TAG_W+:TAG_W];
      if (forward && (m_way == way[WAY_W-1:0])) begin
        c_tag_equal[way] = forward_equal;
      end else begin
        c_tag_equal[way] = (stored_tag == c_tag);
      end
    end
  end

  // state of the set at commit
  reg [WAYS-1:0] way_valid;
  reg [WAYS-1:0] way_pending;
  reg [WAYS-1:0] way_unreferenced;
  reg [WAYS*4-1:0] way_sector;
  reg [INDEX_W-1:0] way_index;

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      way_index = {m_set, way[WAY_W-1:0]};
      way_valid[way] = valid_reg[way_index];
      way_sector[way*4+:4] = sector_reg[way_index*4+:4];
      way_pending[way] = (sector_reg[way_index*4+:2] == SECTOR_PENDING) ||
          (sector_reg[way_index*4+2+:2] == SECTOR_PENDING);
      way_unreferenced[way] = unreferenced[way_index] &&
          !(increment_valid_reg && (increment_index_reg == way_index));
    end
  end

  // hit, or victim with an empty way first and then round robin from the set pointer
  wire [WAYS-1:0] hit_vector = m_tag_equal & way_valid & {WAYS{!m_outdated}};
  wire [WAYS-1:0] eligible = way_unreferenced & ~way_pending;
  wire [WAYS-1:0] eligible_empty = eligible & ~way_valid;
  wire [WAY_W-1:0] pointer = victim_ptr_reg[m_set*WAY_W+:WAY_W];
  reg [WAY_W-1:0] hit_way;
  reg [WAY_W-1:0] victim;
  reg [WAY_W-1:0] candidate;
  reg victim_found;

  always @(*) begin
    hit_way = {WAY_W{1'b0}};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (hit_vector[way]) begin
        hit_way = way[WAY_W-1:0];
      end
    end
    victim = {WAY_W{1'b0}};
    victim_found = 1'b0;
    for (way = 0; way < WAYS; way = way + 1) begin
      if (eligible_empty[way] && !victim_found) begin
        victim = way[WAY_W-1:0];
        victim_found = 1'b1;
      end
    end
    for (way = 0; way < WAYS; way = way + 1) begin
      candidate = pointer + way[WAY_W-1:0];
      if (eligible[candidate] && !victim_found) begin
        victim = candidate;
        victim_found = 1'b1;
      end
    end
  end

  // the sector state never waits for the victim choice, a new line has both sectors invalid
  wire hit = |hit_vector;
  wire alloc = m_valid && !m_bound && !hit;
  wire [WAY_W-1:0] found_way = m_bound ? m_bound_way : hit_way;
  wire [WAY_W-1:0] own_way = (m_bound || hit) ? found_way : victim;
  wire [3:0] own_sector = way_sector[found_way*4+:4];
  wire [1:0] sector_low = alloc ? SECTOR_INVALID : own_sector[1:0];
  wire [1:0] sector_high = alloc ? SECTOR_INVALID : own_sector[3:2];

  assign m_way = own_way;
  assign m_alloc = alloc;
  assign m_blocked = alloc && !(|eligible);
  // a sector this pass already requested is not requested again after a failed fill
  assign m_miss_half[0] = m_valid && m_need_half[0] && !m_sent_half[0] &&
      (sector_low == SECTOR_INVALID);
  assign m_miss_half[1] = m_valid && m_need_half[1] && !m_sent_half[1] &&
      (sector_high == SECTOR_INVALID);

  // scrubber read
  assign sweep_tag_valid = valid_reg[sweep_index];
  assign {sweep_slot, sweep_version} = tag_reg[sweep_index*TAG_W+:KEY_W];

  // An invalidate clears only the tag valid bit, as a failed fill does, so the line keeps its
  // references and pending sectors and is freed by the usual rules.
  wire [KEY_W-1:0] inv_key = tag_reg[inv_index*TAG_W+:KEY_W];
  wire inv_match = inv_valid && valid_reg[inv_index] && (inv_key == {inv_slot, inv_version});

  // state update
  wire [INDEX_W-1:0] own_index = {m_set, own_way};
  wire [1:0] miss_low = (miss_half == 1'b0) ? SECTOR_PENDING : SECTOR_INVALID;
  wire [1:0] miss_high = (miss_half == 1'b1) ? SECTOR_PENDING : SECTOR_INVALID;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {LINES{1'b0}};
      sector_reg     <= {LINES * 4{1'b0}};
      refcount_reg   <= {LINES * REF_W{1'b0}};
      victim_ptr_reg <= {SETS * WAY_W{1'b0}};
    end else begin
      refcount_reg <= refcount_next;
      // an allocation of the same line in this clock is newer and keeps its valid bit
      if (inv_match) begin
        valid_reg[inv_index] <= 1'b0;
      end
      if (miss_issue && alloc) begin
        // lines of outdated quads stay invisible to every other lookup
        valid_reg[own_index]               <= !m_outdated;
        sector_reg[own_index*4+:4]         <= {miss_high, miss_low};
        victim_ptr_reg[m_set*WAY_W+:WAY_W] <= own_way + 1'b1;
      end else if (miss_issue) begin
        sector_reg[{own_index, miss_half, 1'b0}+:2] <= SECTOR_PENDING;
      end
      if (fill_valid) begin
        sector_reg[{fill_index, fill_half, 1'b0}+:2] <= fill_error ? SECTOR_INVALID : SECTOR_VALID;
        if (fill_error) begin
          valid_reg[fill_index] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (miss_issue && alloc) begin
      tag_reg[own_index*TAG_W+:TAG_W] <= m_tag;
    end
  end

endmodule
