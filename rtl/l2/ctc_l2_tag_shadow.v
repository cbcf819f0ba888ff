`include "ctc_defs.vh"

module ctc_l2_tag_shadow #(
    parameter SWEEP_COPY = 1
) (
    input                    clk,
    input                    rst_n,
    input                    init_valid,
    input  [            6:0] init_addr,
    input                    bcast_valid,
    input  [`CTC_SLOT_W-1:0] bcast_slot,
    input  [ `CTC_VER_W-1:0] bcast_version,
    input                    read_valid,
    input  [`CTC_SLOT_W-1:0] read_slot,
    output [ `CTC_VER_W-1:0] read_version,
    input                    sweep_read_valid,
    input  [`CTC_SLOT_W-1:0] sweep_read_slot,
    output [ `CTC_VER_W-1:0] sweep_read_version,
    output                   bump_valid,
    output [`CTC_SLOT_W-1:0] bump_slot,
    output [ `CTC_VER_W-1:0] bump_version
);

  localparam WORD_W = 64;
  localparam ROW_W = 7;
  localparam LANE_W = 3;

  // registered broadcast, first step of the read-modify-write
  reg bcast_valid_reg;
  reg [`CTC_SLOT_W-1:0] bcast_slot_reg;
  reg [`CTC_VER_W-1:0] bcast_version_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bcast_valid_reg <= 1'b0;
    end else begin
      bcast_valid_reg <= bcast_valid;
    end
    bcast_slot_reg    <= bcast_slot;
    bcast_version_reg <= bcast_version;
  end

  // merge step
  reg merge_valid_reg;
  reg [`CTC_SLOT_W-1:0] merge_slot_reg;
  reg [`CTC_VER_W-1:0] merge_version_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_valid_reg <= 1'b0;
    end else begin
      merge_valid_reg <= bcast_valid_reg;
    end
    merge_slot_reg    <= bcast_slot_reg;
    merge_version_reg <= bcast_version_reg;
  end

  // last write, for reads that were issued in the clock of that write
  reg last_valid_reg;
  reg [ROW_W-1:0] last_addr_reg;
  reg [WORD_W-1:0] last_data_reg;

  wire [WORD_W-1:0] merge_rdata;
  wire merge_bypass = last_valid_reg && (last_addr_reg == merge_slot_reg[`CTC_SLOT_W-1:LANE_W]);
  wire [WORD_W-1:0] merge_base = merge_bypass ? last_data_reg : merge_rdata;
  reg [WORD_W-1:0] merge_word;
  integer lane;

  always @(*) begin
    merge_word = merge_base;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (merge_slot_reg[LANE_W-1:0] == lane[LANE_W-1:0]) begin
        merge_word[lane*`CTC_VER_W+:`CTC_VER_W] = merge_version_reg;
      end
    end
  end

  wire write_valid = init_valid || merge_valid_reg;
  wire [ROW_W-1:0] write_addr = init_valid ? init_addr : merge_slot_reg[`CTC_SLOT_W-1:LANE_W];
  wire [WORD_W-1:0] write_data = init_valid ? {WORD_W{1'b0}} : merge_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= write_valid;
    end
    last_addr_reg <= write_addr;
    last_data_reg <= write_data;
  end

  // Two copies are kept so the broadcast's read never takes the pipeline's read port.
  ctc_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (128),
      .ADDR_W(ROW_W)
  ) u_merge_copy (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_addr),
      .wdata(write_data),
      .re   (bcast_valid_reg),
      .raddr(bcast_slot_reg[`CTC_SLOT_W-1:LANE_W]),
      .rdata(merge_rdata)
  );

  wire [WORD_W-1:0] lookup_rdata;

  ctc_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (128),
      .ADDR_W(ROW_W)
  ) u_lookup_copy (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_addr),
      .wdata(write_data),
      .re   (read_valid),
      .raddr(read_slot[`CTC_SLOT_W-1:LANE_W]),
      .rdata(lookup_rdata)
  );

  // pipeline read
  reg [`CTC_SLOT_W-1:0] read_slot_reg;

  always @(posedge clk) begin
    if (read_valid) begin
      read_slot_reg <= read_slot;
    end
  end

  wire read_bypass = last_valid_reg && (last_addr_reg == read_slot_reg[`CTC_SLOT_W-1:LANE_W]);
  wire [WORD_W-1:0] read_word = read_bypass ? last_data_reg : lookup_rdata;

  assign read_version = read_word[read_slot_reg[LANE_W-1:0]*`CTC_VER_W+:`CTC_VER_W];

  // A sweep learns its slot only from the tags, a stage after the pipeline read, so it has a
  // copy of its own.
  generate
    if (SWEEP_COPY != 0) begin : g_sweep
      wire [WORD_W-1:0] sweep_rdata;

      ctc_ram_1r1w #(
          .WIDTH (WORD_W),
          .DEPTH (128),
          .ADDR_W(ROW_W)
      ) u_sweep_copy (
          .clk  (clk),
          .we   (write_valid),
          .waddr(write_addr),
          .wdata(write_data),
          .re   (sweep_read_valid),
          .raddr(sweep_read_slot[`CTC_SLOT_W-1:LANE_W]),
          .rdata(sweep_rdata)
      );

      reg [`CTC_SLOT_W-1:0] sweep_slot_reg;

      always @(posedge clk) begin
        if (sweep_read_valid) begin
          sweep_slot_reg <= sweep_read_slot;
        end
      end

      wire sweep_bypass = last_valid_reg && (last_addr_reg == sweep_slot_reg[`CTC_SLOT_W-1:LANE_W]);
      wire [WORD_W-1:0] sweep_word = sweep_bypass ? last_data_reg : sweep_rdata;

      assign sweep_read_version = sweep_word[sweep_slot_reg[LANE_W-1:0]*`CTC_VER_W+:`CTC_VER_W];
    end else begin : g_no_sweep
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_sweep = sweep_read_valid || (|sweep_read_slot);
      /* verilator lint_on UNUSEDSIGNAL */

      assign sweep_read_version = {`CTC_VER_W{1'b0}};
    end
  endgenerate

  assign bump_valid   = bcast_valid_reg;
  assign bump_slot    = bcast_slot_reg;
  assign bump_version = bcast_version_reg;

endmodule
