module ctc_l2_tag_decide #(
    parameter WAYS    = 16,
    parameter WAY_W   = 4,
    parameter TAG_W   = 44,
    parameter STATE_W = 4
) (
    input                         lookup,
    input                         install,
    input                         req_outdated,
    input                         refuse,
    input      [        WAYS-1:0] mask,
    input      [        WAYS-1:0] exact,
    input      [        WAYS-1:0] other,
    input      [WAYS*STATE_W-1:0] state,
    input      [  WAYS*TAG_W-1:0] tags,
    input      [       TAG_W-1:0] new_tag,
    input                         sweep_clear,
    input      [       WAY_W-1:0] sweep_way,
    output                        hit,
    output reg [       WAY_W-1:0] hit_way,
    output                        fill,
    output reg [       WAY_W-1:0] victim_way,
    output                        state_we,
    output reg [WAYS*STATE_W-1:0] state_next,
    output                        tag_we,
    output reg [  WAYS*TAG_W-1:0] tags_next
);

  localparam ST_VALID = 3;
  localparam ST_STALE = 2;
  localparam [1:0] RRPV_HIT = 2'd0;
  localparam [1:0] RRPV_INSERT = 2'd2;

  reg [WAYS-1:0] valid;
  reg [WAYS-1:0] stale;
  reg [WAYS-1:0] rrpv3;
  reg [WAYS-1:0] rrpv2;
  reg [WAYS-1:0] rrpv1;
  reg [WAYS-1:0] present_vec;
  reg [WAYS-1:0] mark_vec;
  reg [WAYS-1:0] hit_vec;
  reg [WAYS-1:0] hit_onehot;
  reg [WAYS-1:0] pick;
  reg [WAYS-1:0] victim_onehot;
  reg [1:0] age;
  reg [1:0] rrpv;
  integer w;

  // way state
  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      valid[w] = state[w*STATE_W+ST_VALID];
      stale[w] = state[w*STATE_W+ST_STALE];
      rrpv3[w] = mask[w] && (state[w*STATE_W+:2] == 2'd3);
      rrpv2[w] = mask[w] && (state[w*STATE_W+:2] == 2'd2);
      rrpv1[w] = mask[w] && (state[w*STATE_W+:2] == 2'd1);
    end
    present_vec = valid & exact;
    mark_vec    = (lookup || install) ? (valid & other) : {WAYS{1'b0}};
    hit_vec     = (lookup && !req_outdated) ? present_vec : {WAYS{1'b0}};
    hit_onehot  = hit_vec & (~hit_vec + 1'b1);
  end

  assign hit  = |hit_vec;
  assign fill = install && !(|present_vec) && !refuse && (|mask);

  // victim: invalid, then stale, then the most distant rrpv, aging the mask by the shortfall
  always @(*) begin
    age = 2'd0;
    if (|(~valid & mask)) begin
      pick = ~valid & mask;
    end else if (|(valid & (stale | mark_vec) & mask)) begin
      pick = valid & (stale | mark_vec) & mask;
    end else if (|rrpv3) begin
      pick = rrpv3;
    end else if (|rrpv2) begin
      pick = rrpv2;
      age  = 2'd1;
    end else if (|rrpv1) begin
      pick = rrpv1;
      age  = 2'd2;
    end else begin
      pick = mask;
      age  = 2'd3;
    end
    victim_onehot = pick & (~pick + 1'b1);
  end

  always @(*) begin
    hit_way    = {WAY_W{1'b0}};
    victim_way = {WAY_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      if (hit_onehot[w]) begin
        hit_way = hit_way | w[WAY_W-1:0];
      end
      if (victim_onehot[w]) begin
        victim_way = victim_way | w[WAY_W-1:0];
      end
    end
  end

  // next way state and tags
  always @(*) begin
    state_next = state;
    tags_next  = tags;
    for (w = 0; w < WAYS; w = w + 1) begin
      rrpv = state[w*STATE_W+:2];
      if (hit_onehot[w]) begin
        rrpv = RRPV_HIT;
      end
      if (fill && mask[w]) begin
        rrpv = rrpv + age;
      end
      state_next[w*STATE_W+:2] = rrpv;
      state_next[w*STATE_W+ST_STALE] = stale[w] || mark_vec[w];
      if (fill && victim_onehot[w]) begin
        state_next[w*STATE_W+ST_VALID] = 1'b1;
        state_next[w*STATE_W+ST_STALE] = 1'b0;
        state_next[w*STATE_W+:2] = RRPV_INSERT;
        tags_next[w*TAG_W+:TAG_W] = new_tag;
      end
      if (sweep_clear && (sweep_way == w[WAY_W-1:0])) begin
        state_next[w*STATE_W+:STATE_W] = {STATE_W{1'b0}};
      end
    end
  end

  assign state_we = hit || fill || sweep_clear || (|(mark_vec & ~stale));
  assign tag_we   = fill;

endmodule
