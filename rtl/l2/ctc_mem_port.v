`include "ctc_defs.vh"

module ctc_mem_port #(
    parameter NUM_CTX     = `CTC_NUM_CTX,
    parameter QUEUE_DEPTH = 8
) (
    input                                clk,
    input                                rst_n,
    input                                enable,
    input  [        `CTC_BEAT_CAP_W-1:0] cfg_beat_cap,
    input  [  NUM_CTX*`CTC_WEIGHT_W-1:0] cfg_weight,
    input  [ NUM_CTX*`CTC_TB_RATE_W-1:0] cfg_tb_rate,
    input  [NUM_CTX*`CTC_TB_DEPTH_W-1:0] cfg_tb_depth,
    input  [   NUM_CTX*`CTC_QUOTA_W-1:0] cfg_floor,
    input                                s_rd_valid,
    output [                NUM_CTX-1:0] s_rd_ready,
    input  [          `CTC_AXI_ID_W-1:0] s_rd_id,
    input  [            `CTC_ADDR_W-1:0] s_rd_addr,
    input  [         `CTC_AXI_LEN_W-1:0] s_rd_len,
    input  [             `CTC_CTX_W-1:0] s_rd_ctx,
    output                               m_beat_valid,
    output [          `CTC_AXI_ID_W-1:0] m_beat_id,
    output [        `CTC_AXI_DATA_W-1:0] m_beat_data,
    output                               m_beat_error,
    output                               m_beat_last,
    output                               m_axi_arvalid,
    input                                m_axi_arready,
    output [          `CTC_AXI_ID_W-1:0] m_axi_arid,
    output [            `CTC_ADDR_W-1:0] m_axi_araddr,
    output [         `CTC_AXI_LEN_W-1:0] m_axi_arlen,
    output [                        2:0] m_axi_arsize,
    output [                        1:0] m_axi_arburst,
    output [                        3:0] m_axi_arcache,
    output [                        2:0] m_axi_arprot,
    input                                m_axi_rvalid,
    output                               m_axi_rready,
    input  [          `CTC_AXI_ID_W-1:0] m_axi_rid,
    input  [        `CTC_AXI_DATA_W-1:0] m_axi_rdata,
    input  [                        1:0] m_axi_rresp,
    input                                m_axi_rlast,
    output                               fill_stat_beat,
    output [             `CTC_CTX_W-1:0] fill_stat_ctx
);

  localparam ID_W = `CTC_AXI_ID_W;
  localparam NUM_ID = 1 << ID_W;
  localparam BEAT_SHIFT = 5;
  localparam BEAT_ADDR_W = `CTC_ADDR_W - BEAT_SHIFT;
  localparam BURST_W = 3;
  localparam COST_W = BURST_W + 1;
  localparam ENTRY_W = ID_W + BEAT_ADDR_W + BURST_W;
  localparam CTX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [31:0] QUEUE_DEPTH_WORD = QUEUE_DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = QUEUE_DEPTH_WORD[COUNT_W-1:0];
  localparam CAP_W = `CTC_BEAT_CAP_W;
  localparam SUM_W = CAP_W + 3;
  localparam [CAP_W-1:0] MAX_BURST_BEATS = 10'd8;
  localparam FLOOR_W = `CTC_QUOTA_W;
  localparam FLOOR_SUM_W = FLOOR_W + 3;
  localparam RECIPROCAL_SHIFT = 10;
  localparam RECIPROCAL_W = RECIPROCAL_SHIFT + 1;
  localparam MAX_FLOOR_SUM = 64;
  localparam UNIT_W = CAP_W + RECIPROCAL_W;
  localparam PART_PRODUCT_W = UNIT_W + FLOOR_W;
  localparam [COST_W:0] TILE_AFTER_META = 5'd9;
  localparam DEBT_MAX = 255;
  localparam DEBT_W = 8;

  // beats are charged against the deficit, eight per weight unit per round
  localparam BEAT_QUANTUM = 8;
  localparam MAX_BURST = 8;
  localparam BEAT_DEFICIT_W = 7;

  // elaboration checks
  generate
    if ((NUM_CTX < 1) || (NUM_CTX > `CTC_NUM_CTX)) begin : g_ctx_check
      ctc_mem_port_ctx_count_unsupported u_error ();
    end
  endgenerate

  wire [        NUM_CTX-1:0] queue_valid;
  wire [        NUM_CTX-1:0] queue_pop;
  wire [NUM_CTX*ENTRY_W-1:0] queue_data;
  wire [ NUM_CTX*COST_W-1:0] queue_cost;
  wire [  NUM_CTX*CAP_W-1:0] queue_demand;
  wire [        NUM_CTX-1:0] bucket_ok;
  wire [        NUM_CTX-1:0] cap_ok;
  wire [        NUM_CTX-1:0] part_ok;
  wire [        NUM_CTX-1:0] debt_ok;
  wire [ NUM_CTX*DEBT_W-1:0] debt_limit;
  wire [        NUM_CTX-1:0] round_fit;
  wire [        NUM_CTX-1:0] fits;
  wire [        NUM_CTX-1:0] bypass_req;

  wire [        NUM_CTX-1:0] grant;
  wire [          CTX_W-1:0] grant_idx;
  wire                       grant_valid;
  wire                       grant_paid;
  wire [        NUM_CTX-1:0] bypass_grant;
  wire [          CTX_W-1:0] bypass_idx;
  wire                       bypass_valid;
  wire                       ar_ready;
  wire                       main_issue;
  wire                       bypass_issue;
  wire                       issue;
  wire [        NUM_CTX-1:0] issue_grant;
  wire [          CTX_W-1:0] issue_idx;
  wire [        ENTRY_W-1:0] issue_entry;
  wire [           ID_W-1:0] issue_id;

  wire                       r_beat = m_axi_rvalid && m_axi_rready;
  reg  [          CAP_W-1:0] outstanding_reg;
  reg  [          CAP_W-1:0] outstanding_next;

  reg  [        NUM_CTX-1:0] floored_reg;
  reg  [          CAP_W-1:0] reserve_reg;
  reg  [          CAP_W-1:0] part_reg                                                 [0:NUM_CTX-1];
  reg  [          CAP_W-1:0] ctx_beats_reg                                            [0:NUM_CTX-1];
  reg  [          SUM_W-1:0] held_sum_reg;
  reg  [         COST_W-1:0] last_cost_reg;
  wire [            SUM_W:0] round_room;

  // address bits below a beat and length bits above a tile burst are zero by contract, and the bound
  // checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    `CTC_ADDR_W-1:0] rd_addr = s_rd_addr;
  wire [ `CTC_AXI_LEN_W-1:0] rd_len = s_rd_len;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    BEAT_ADDR_W-1:0] rd_beat_addr = rd_addr[`CTC_ADDR_W-1:BEAT_SHIFT];
  wire [        BURST_W-1:0] rd_burst = rd_len[BURST_W-1:0];

  // request stage
  // a read is registered before it reaches its queue, to keep the MSHR read pick off the queue storage.
  // Ready is registered from an occupancy that counts the stage and the head with the queue, so reads are
  // still taken one per clock.
  wire [        NUM_CTX-1:0] take;
  reg  [        NUM_CTX-1:0] stage_take_reg;
  reg  [        ENTRY_W-1:0] stage_entry_reg;
  wire [        NUM_CTX-1:0] rd_ready;
  wire [         COST_W-1:0] stage_cost = {1'b0, stage_entry_reg[BURST_W-1:0]} + 1'b1;

  // the occupancy and the queue flags are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_CTX*COUNT_W-1:0] occupancy;
  wire [        NUM_CTX-1:0] queue_ready;
  wire [NUM_CTX*COUNT_W-1:0] queue_count;
  wire [        NUM_CTX-1:0] queue_push;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_take_reg <= {NUM_CTX{1'b0}};
    end else begin
      stage_take_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (s_rd_valid) begin
      stage_entry_reg <= {s_rd_id, rd_beat_addr, rd_burst};
    end
  end

  // context read queues
  genvar ctx;
  generate
    for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin : g_ctx
      localparam [31:0] CTX_WORD = ctx;
      localparam [`CTC_CTX_W-1:0] CTX_ID = CTX_WORD[`CTC_CTX_W-1:0];

      reg [COUNT_W-1:0] occupancy_reg;
      reg [COUNT_W-1:0] occupancy_next;
      reg ready_reg;
      reg head_valid_reg;
      reg [ENTRY_W-1:0] head_entry_reg;
      reg [COST_W-1:0] head_cost_reg;

      wire stored_valid;
      wire [ENTRY_W-1:0] stored_head;
      wire [COST_W-1:0] stored_cost = {1'b0, stored_head[BURST_W-1:0]} + 1'b1;
      wire [ENTRY_W-1:0] head = head_entry_reg;
      wire [COST_W-1:0] cost = head_cost_reg;
      wire [CAP_W:0] demand = {1'b0, outstanding_reg} + {{(CAP_W + 1 - COST_W) {1'b0}}, cost};
      wire [CAP_W-1:0] demand_after = demand[CAP_W-1:0] - {{(CAP_W - 1) {1'b0}}, r_beat};

      assign take[ctx] = s_rd_valid && (s_rd_ctx == CTX_ID) && ready_reg;

      always @(*) begin
        occupancy_next = occupancy_reg;
        if (take[ctx] && !queue_pop[ctx]) begin
          occupancy_next = occupancy_reg + 1'b1;
        end else if (queue_pop[ctx] && !take[ctx]) begin
          occupancy_next = occupancy_reg - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          occupancy_reg <= {COUNT_W{1'b0}};
          ready_reg     <= 1'b0;
        end else begin
          occupancy_reg <= occupancy_next;
          ready_reg     <= (occupancy_next != FULL_COUNT);
        end
      end

      assign rd_ready[ctx] = ready_reg;
      assign occupancy[ctx*COUNT_W+:COUNT_W] = occupancy_reg;

      // head register
      // the head of each queue is held in a register with its cost, so that the issue checks start from
      // flops. A read that finds its queue empty goes from the stage straight into the head.
      wire head_free = !head_valid_reg || queue_pop[ctx];

      assign queue_push[ctx] = stage_take_reg[ctx] && !(head_free && !stored_valid);

      always @(posedge clk) begin
        if (!rst_n) begin
          head_valid_reg <= 1'b0;
        end else if (head_free) begin
          head_valid_reg <= stored_valid || stage_take_reg[ctx];
        end
      end

      wire [COST_W-1:0] load_cost = stored_valid ? stored_cost : stage_cost;
      wire [COST_W-1:0] held_cost = head_valid_reg ? head_cost_reg : load_cost;

      always @(posedge clk) begin
        if (head_free) begin
          head_entry_reg <= stored_valid ? stored_head : stage_entry_reg;
          head_cost_reg  <= load_cost;
        end
      end

      ctc_fifo #(
          .WIDTH  (ENTRY_W),
          .DEPTH  (QUEUE_DEPTH - 1),
          .COUNT_W(COUNT_W)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(queue_push[ctx]),
          .s_ready(queue_ready[ctx]),
          .s_data (stage_entry_reg),
          .m_valid(stored_valid),
          .m_ready(head_free),
          .m_data (stored_head),
          .count  (queue_count[ctx*COUNT_W+:COUNT_W])
      );

      assign queue_valid[ctx] = head_valid_reg;

      ctc_mem_port_bucket #(
          .COST_W(COST_W)
      ) u_bucket (
          .clk         (clk),
          .rst_n       (rst_n),
          .rate        (cfg_tb_rate[ctx*`CTC_TB_RATE_W+:`CTC_TB_RATE_W]),
          .depth       (cfg_tb_depth[ctx*`CTC_TB_DEPTH_W+:`CTC_TB_DEPTH_W]),
          .cost        (cost),
          .charged_cost(load_cost),
          .held_cost   (held_cost),
          .charge      (queue_pop[ctx]),
          .ok          (bucket_ok[ctx])
      );

      assign queue_data[ctx*ENTRY_W+:ENTRY_W] = head;
      assign queue_cost[ctx*COST_W+:COST_W]   = cost;
      assign queue_demand[ctx*CAP_W+:CAP_W]   = demand_after;
      // a one-beat read is admitted to the part only with room for the 8-beat tile read that follows a
      // metadata read under the same id. The tile read is the next head of this queue, so nothing else can
      // take that room before it.
      wire one_beat = (head[BURST_W-1:0] == {BURST_W{1'b0}});
      wire [COST_W:0] admit_cost = one_beat ? TILE_AFTER_META : {1'b0, cost};
      wire [CAP_W:0] own_demand = {1'b0, ctx_beats_reg[ctx]} + {{(CAP_W - COST_W) {1'b0}}, admit_cost};
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CAP_W-1:0] admit_limit = one_beat ? part_reg[ctx] - MAX_BURST_BEATS : part_reg[ctx];
      /* verilator lint_on UNUSEDSIGNAL */

      assign cap_ok[ctx] = (demand <= {1'b0, cfg_beat_cap});
      assign part_ok[ctx] = (own_demand <= {1'b0, part_reg[ctx]});
      assign round_fit[ctx] = (reserve_reg == {CAP_W{1'b0}}) ||
          (!round_room[SUM_W] && ({{(SUM_W + 1 - COST_W) {1'b0}}, cost} <= round_room));
      assign debt_limit[ctx*DEBT_W+:DEBT_W] = admit_limit[DEBT_W-1:0];
      assign fits[ctx] = cap_ok[ctx] && round_fit[ctx];
      assign bypass_req[ctx] = floored_reg[ctx] && queue_valid[ctx] && bucket_ok[ctx] && cap_ok[ctx] &&
          part_ok[ctx] && debt_ok[ctx];
    end
  endgenerate

  // deficit round robin in beats
  ctc_dwrr_arb #(
      .N        (NUM_CTX),
      .IDX_W    (CTX_W),
      .WEIGHT_W (`CTC_WEIGHT_W),
      .COST_W   (COST_W),
      .QUANTUM  (BEAT_QUANTUM),
      .MAX_COST (MAX_BURST),
      .DEFICIT_W(BEAT_DEFICIT_W),
      .DEBT_MAX (DEBT_MAX),
      .DEBT_W   (DEBT_W)
  ) u_ctx_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (queue_valid & bucket_ok),
      .weight      (cfg_weight),
      .cost        (queue_cost),
      .advance     (main_issue),
      .charge      (bypass_issue),
      .charge_grant(bypass_grant),
      .debt_limit  (debt_limit),
      .grant       (grant),
      .grant_idx   (grant_idx),
      .grant_valid (grant_valid),
      .grant_paid  (grant_paid),
      .debt_ok     (debt_ok)
  );

  // reads that fit their own part of the reserve pass a held grant
  ctc_rr_arb #(
      .N    (NUM_CTX),
      .IDX_W(CTX_W)
  ) u_bypass_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (bypass_req),
      .advance    (bypass_issue),
      .grant      (bypass_grant),
      .grant_idx  (bypass_idx),
      .grant_valid(bypass_valid)
  );

  // issue starts a clock after enable rises, to keep the enable input off the queue storage, whose write
  // depends on the pop of the head
  reg issue_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_enable_reg <= 1'b0;
    end else begin
      issue_enable_reg <= enable;
    end
  end

  // a grant that does not fit is held rather than skipped, so short reads cannot starve long ones. Only a
  // context with a floor may pass it, and only inside its own part of the reserve, which the held read's
  // room never includes.
  wire grant_fits = grant_paid && |(grant & fits);

  assign main_issue = issue_enable_reg && ar_ready && grant_valid && grant_fits;
  assign bypass_issue = issue_enable_reg && ar_ready && !grant_fits && bypass_valid;
  assign issue = main_issue || bypass_issue;
  assign issue_grant = main_issue ? grant : bypass_grant;
  assign issue_idx = main_issue ? grant_idx : bypass_idx;
  assign queue_pop = issue_grant & {NUM_CTX{issue}};
  assign issue_entry = queue_data[issue_idx*ENTRY_W+:ENTRY_W];
  assign issue_id = issue_entry[ENTRY_W-1-:ID_W];

  reg [COST_W-1:0] issue_cost;
  integer pop_ctx;

  always @(*) begin
    issue_cost = {COST_W{1'b0}};
    for (pop_ctx = 0; pop_ctx < NUM_CTX; pop_ctx = pop_ctx + 1) begin
      issue_cost = issue_cost | ({COST_W{queue_pop[pop_ctx]}} & queue_cost[pop_ctx*COST_W+:COST_W]);
    end
  end

  // read address register
  wire [ENTRY_W-1:0] ar_entry;

  ctc_skid #(
      .WIDTH(ENTRY_W)
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue),
      .s_ready(ar_ready),
      .s_data (issue_entry),
      .m_valid(m_axi_arvalid),
      .m_ready(m_axi_arready),
      .m_data (ar_entry)
  );

  assign m_axi_arid = ar_entry[ENTRY_W-1-:ID_W];
  assign m_axi_araddr = {ar_entry[BURST_W+:BEAT_ADDR_W], {BEAT_SHIFT{1'b0}}};
  assign m_axi_arlen = {{(`CTC_AXI_LEN_W - BURST_W) {1'b0}}, ar_entry[BURST_W-1:0]};
  assign m_axi_arsize = `CTC_AXI_SIZE_32B;
  assign m_axi_arburst = `CTC_AXI_BURST_INCR;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;

  // outstanding beats, counted from the grant
  // every context's count after its own grant is formed ahead, so the grant only selects
  integer candidate;

  always @(*) begin
    outstanding_next = outstanding_reg - {{(CAP_W - 1) {1'b0}}, r_beat};
    if (issue) begin
      outstanding_next = {CAP_W{1'b0}};
      for (candidate = 0; candidate < NUM_CTX; candidate = candidate + 1) begin
        outstanding_next = outstanding_next | ({CAP_W{issue_grant[candidate]}} &
            queue_demand[candidate*CAP_W+:CAP_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {CAP_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_next;
    end
  end

  // context of each id for the beat statistics
  reg [`CTC_CTX_W-1:0] id_ctx_reg[0:NUM_ID-1];
  wire [`CTC_CTX_W-1:0] issue_ctx;
  integer id;

  generate
    if (CTX_W == `CTC_CTX_W) begin : g_ctx_full
      assign issue_ctx = issue_idx;
    end else begin : g_ctx_narrow
      assign issue_ctx = {{(`CTC_CTX_W - CTX_W) {1'b0}}, issue_idx};
    end
  endgenerate

  // the table is written a clock after the grant to keep the grant off its 64 write enables. No beat
  // of the id can arrive before then, because its read address leaves at the earliest in that clock.
  reg                  record_valid_reg;
  reg [      ID_W-1:0] record_id_reg;
  reg [`CTC_CTX_W-1:0] record_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_valid_reg <= 1'b0;
    end else begin
      record_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      record_id_reg  <= issue_id;
      record_ctx_reg <= issue_ctx;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (id = 0; id < NUM_ID; id = id + 1) begin
        id_ctx_reg[id] <= {`CTC_CTX_W{1'b0}};
      end
    end else if (record_valid_reg) begin
      id_ctx_reg[record_id_reg] <= record_ctx_reg;
    end
  end

  // read data register, every beat is passed on in the next clock
  reg                       beat_valid_reg;
  reg [  `CTC_AXI_ID_W-1:0] beat_id_reg;
  reg [`CTC_AXI_DATA_W-1:0] beat_data_reg;
  reg                       beat_error_reg;
  reg                       beat_last_reg;
  reg [     `CTC_CTX_W-1:0] beat_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= r_beat;
    end
  end

  always @(posedge clk) begin
    if (r_beat) begin
      beat_id_reg <= m_axi_rid;
      beat_data_reg <= m_axi_rdata;
      beat_error_reg <= (m_axi_rresp == `CTC_AXI_RESP_SLVERR) || (m_axi_rresp == `CTC_AXI_RESP_DECERR);
      beat_last_reg <= m_axi_rlast;
      beat_ctx_reg <= id_ctx_reg[m_axi_rid];
    end
  end

  // reserve for contexts with a floor
  // a quarter of the cap is held back while any context has a floor, but never more than leaves room for
  // one 8-beat read beside it, so a read held for the cap always fits once only the reserve is in flight.
  reg                       any_floor;
  reg     [      CAP_W-1:0] quarter_cap;
  reg     [      CAP_W-1:0] spare_cap;
  reg     [      CAP_W-1:0] reserve_next;
  reg     [FLOOR_SUM_W-1:0] floor_sum_next;
  integer                   floor_ctx;

  always @(*) begin
    any_floor = 1'b0;
    floor_sum_next = {FLOOR_SUM_W{1'b0}};
    for (floor_ctx = 0; floor_ctx < NUM_CTX; floor_ctx = floor_ctx + 1) begin
      any_floor = any_floor || (cfg_floor[floor_ctx*FLOOR_W+:FLOOR_W] != {FLOOR_W{1'b0}});
      floor_sum_next = floor_sum_next + {3'b000, cfg_floor[floor_ctx*FLOOR_W+:FLOOR_W]};
    end
    quarter_cap = {2'b00, cfg_beat_cap[CAP_W-1:2]};
    spare_cap   = cfg_beat_cap - MAX_BURST_BEATS;
    if (!any_floor || (cfg_beat_cap < MAX_BURST_BEATS)) begin
      reserve_next = {CAP_W{1'b0}};
    end else if (quarter_cap <= spare_cap) begin
      reserve_next = quarter_cap;
    end else begin
      reserve_next = spare_cap;
    end
  end

  // parts of the reserve
  // each floored context owns R * f / sum f beats, rounded down, formed as R * (1024 / sum f) * f / 1024 from a
  // constant table of reciprocals. The rounding never hands out more than R in all. A change of FLOOR or
  // BEAT_CAP starts a walk that takes a copy of the settings, forms the unit and then one part per clock
  // through one multiplier. The parts, the reserve and the floored flags are replaced together when the
  // walk ends, and the old ones stay in force until then. A change that arrives during a walk is taken up
  // by the next walk.
  localparam WALK_W = 2;
  localparam [WALK_W-1:0] WALK_IDLE = 2'd0;
  localparam [WALK_W-1:0] WALK_UNIT = 2'd1;
  localparam [WALK_W-1:0] WALK_PARTS = 2'd2;
  localparam [31:0] LAST_CTX_WORD = NUM_CTX - 1;
  localparam [CTX_W-1:0] LAST_CTX = LAST_CTX_WORD[CTX_W-1:0];

  wire [RECIPROCAL_W-1:0] reciprocal_table[0:MAX_FLOOR_SUM];

  genvar entry;
  generate
    for (entry = 0; entry <= MAX_FLOOR_SUM; entry = entry + 1) begin : g_reciprocal
      localparam [31:0] RECIPROCAL = (entry == 0) ? 0 : (1 << RECIPROCAL_SHIFT) / entry;
      assign reciprocal_table[entry] = RECIPROCAL[RECIPROCAL_W-1:0];
    end
  endgenerate

  reg [WALK_W-1:0] walk_state_reg;
  reg [CTX_W-1:0] walk_ctx_reg;
  reg [CAP_W-1:0] walk_cap_reg;
  reg [FLOOR_W-1:0] walk_floor_reg[0:NUM_CTX-1];
  reg [FLOOR_SUM_W-1:0] floor_sum_reg;
  reg [CAP_W-1:0] staged_reserve_reg;
  reg [UNIT_W-1:0] unit_reg;
  reg [CAP_W-1:0] pending_part_reg[0:NUM_CTX-1];
  reg [RECIPROCAL_W-1:0] reciprocal;
  reg settings_changed;
  wire [UNIT_W-1:0] unit_next = staged_reserve_reg * reciprocal;
  wire walk_start = (walk_state_reg == WALK_IDLE) && settings_changed;
  wire walk_last = (walk_state_reg == WALK_PARTS) && (walk_ctx_reg == LAST_CTX);

  // the product keeps its upper bits only for the width rules, a part never exceeds the reserve
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PART_PRODUCT_W-1:0] part_product = unit_reg *
      {{(UNIT_W - FLOOR_W) {1'b0}}, walk_floor_reg[walk_ctx_reg]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CAP_W-1:0] part_next = part_product[RECIPROCAL_SHIFT+:CAP_W];

  always @(*) begin
    if (floor_sum_reg > MAX_FLOOR_SUM[FLOOR_SUM_W-1:0]) begin
      reciprocal = {RECIPROCAL_W{1'b0}};
    end else begin
      reciprocal = reciprocal_table[floor_sum_reg[6:0]];
    end
    settings_changed = (cfg_beat_cap != walk_cap_reg);
    for (floor_ctx = 0; floor_ctx < NUM_CTX; floor_ctx = floor_ctx + 1) begin
      if (cfg_floor[floor_ctx*FLOOR_W+:FLOOR_W] != walk_floor_reg[floor_ctx]) begin
        settings_changed = 1'b1;
      end
    end
  end

  // walk state
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_state_reg <= WALK_IDLE;
      walk_ctx_reg   <= {CTX_W{1'b0}};
    end else begin
      case (walk_state_reg)
        WALK_IDLE: begin
          if (settings_changed) begin
            walk_state_reg <= WALK_UNIT;
          end
        end
        WALK_UNIT: begin
          walk_state_reg <= WALK_PARTS;
          walk_ctx_reg   <= {CTX_W{1'b0}};
        end
        default: begin
          if (walk_ctx_reg == LAST_CTX) begin
            walk_state_reg <= WALK_IDLE;
          end else begin
            walk_ctx_reg <= walk_ctx_reg + 1'b1;
          end
        end
      endcase
    end
  end

  // settings of the walk
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_cap_reg       <= {CAP_W{1'b0}};
      floor_sum_reg      <= {FLOOR_SUM_W{1'b0}};
      staged_reserve_reg <= {CAP_W{1'b0}};
      for (floor_ctx = 0; floor_ctx < NUM_CTX; floor_ctx = floor_ctx + 1) begin
        walk_floor_reg[floor_ctx] <= {FLOOR_W{1'b0}};
      end
    end else if (walk_start) begin
      walk_cap_reg       <= cfg_beat_cap;
      floor_sum_reg      <= floor_sum_next;
      staged_reserve_reg <= reserve_next;
      for (floor_ctx = 0; floor_ctx < NUM_CTX; floor_ctx = floor_ctx + 1) begin
        walk_floor_reg[floor_ctx] <= cfg_floor[floor_ctx*FLOOR_W+:FLOOR_W];
      end
    end
  end

  // unit and parts
  always @(posedge clk) begin
    if (walk_state_reg == WALK_UNIT) begin
      unit_reg <= unit_next;
    end
    if (walk_state_reg == WALK_PARTS) begin
      pending_part_reg[walk_ctx_reg] <= part_next;
    end
  end

  // the last part goes straight from the multiplier into its register
  always @(posedge clk) begin
    if (!rst_n) begin
      floored_reg <= {NUM_CTX{1'b0}};
      reserve_reg <= {CAP_W{1'b0}};
      for (floor_ctx = 0; floor_ctx < NUM_CTX; floor_ctx = floor_ctx + 1) begin
        part_reg[floor_ctx] <= {CAP_W{1'b0}};
      end
    end else if (walk_last) begin
      reserve_reg <= staged_reserve_reg;
      for (floor_ctx = 0; floor_ctx < NUM_CTX; floor_ctx = floor_ctx + 1) begin
        floored_reg[floor_ctx] <= (walk_floor_reg[floor_ctx] != {FLOOR_W{1'b0}});
        if (floor_ctx == NUM_CTX - 1) begin
          part_reg[floor_ctx] <= part_next;
        end else begin
          part_reg[floor_ctx] <= pending_part_reg[floor_ctx];
        end
      end
    end
  end

  // beats in flight per context
  // a beat is released from the beat register a clock late, so the counts never read low. Both counts
  // are formed ahead and the pop only selects.
  integer count_ctx;
  reg [CAP_W-1:0] released_beats[0:NUM_CTX-1];
  reg [CAP_W-1:0] charged_beats[0:NUM_CTX-1];

  always @(*) begin
    for (count_ctx = 0; count_ctx < NUM_CTX; count_ctx = count_ctx + 1) begin
      released_beats[count_ctx] = ctx_beats_reg[count_ctx] -
          {{(CAP_W - 1) {1'b0}}, beat_valid_reg && (beat_ctx_reg == count_ctx[`CTC_CTX_W-1:0])};
      charged_beats[count_ctx] = released_beats[count_ctx] +
          {{(CAP_W - COST_W) {1'b0}}, queue_cost[count_ctx*COST_W+:COST_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (count_ctx = 0; count_ctx < NUM_CTX; count_ctx = count_ctx + 1) begin
        ctx_beats_reg[count_ctx] <= {CAP_W{1'b0}};
      end
    end else begin
      for (count_ctx = 0; count_ctx < NUM_CTX; count_ctx = count_ctx + 1) begin
        ctx_beats_reg[count_ctx] <= queue_pop[count_ctx] ? charged_beats[count_ctx] : released_beats[count_ctx];
      end
    end
  end

  // beats held, a clock behind the counts
  // every context holds its beats in flight or its part of the reserve, whichever is larger. The read
  // issued in that clock is added back from the last-issue register, which can only overstate the sum.
  reg [SUM_W-1:0] held_sum_next;

  always @(*) begin
    held_sum_next = {SUM_W{1'b0}};
    for (count_ctx = 0; count_ctx < NUM_CTX; count_ctx = count_ctx + 1) begin
      if (ctx_beats_reg[count_ctx] > part_reg[count_ctx]) begin
        held_sum_next = held_sum_next + {3'b000, ctx_beats_reg[count_ctx]};
      end else begin
        held_sum_next = held_sum_next + {3'b000, part_reg[count_ctx]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_sum_reg  <= {SUM_W{1'b0}};
      last_cost_reg <= {COST_W{1'b0}};
    end else begin
      held_sum_reg  <= held_sum_next;
      last_cost_reg <= issue_cost;
    end
  end

  // a grant in the round may take only what no context holds
  assign round_room = {4'b0000, cfg_beat_cap} - {1'b0, held_sum_reg} -
      {{(SUM_W + 1 - COST_W) {1'b0}}, last_cost_reg};

  assign s_rd_ready = rd_ready;
  assign m_axi_rready = enable;
  assign m_beat_valid = beat_valid_reg;
  assign m_beat_id = beat_id_reg;
  assign m_beat_data = beat_data_reg;
  assign m_beat_error = beat_error_reg;
  assign m_beat_last = beat_last_reg;
  assign fill_stat_beat = beat_valid_reg;
  assign fill_stat_ctx = beat_ctx_reg;

endmodule
