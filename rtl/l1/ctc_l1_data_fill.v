`include "ctc_defs.vh"

module ctc_l1_data_fill (
    input wire clk,
    input wire rst_n,
    input wire enable,

    // sector fill from the crossbar
    input wire s_fill_valid,
    output wire s_fill_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the L1 number only steers the crossbar
    input wire [`CTC_FILL_W-1:0] s_fill_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // allocation from the tag unit
    input wire                          line_alloc_valid,
    input wire [`CTC_L1_LINE_IDX_W-1:0] line_alloc_line,
    input wire                          miss_alloc_valid,
    input wire [    `CTC_MISS_ID_W-1:0] miss_alloc_id,
    input wire [`CTC_L1_LINE_IDX_W-1:0] miss_alloc_line,
    input wire                          miss_alloc_half,

    // fill completion to the tag unit
    output wire                          fill_done_valid,
    output wire [    `CTC_MISS_ID_W-1:0] fill_done_id,
    output wire [`CTC_L1_LINE_IDX_W-1:0] fill_done_line,
    output wire                          fill_done_half,
    output wire                          fill_done_error,

    // bank write
    output wire                          write_valid,
    output wire [`CTC_L1_LINE_IDX_W-1:0] write_line,
    output wire                          write_half,
    output wire [     `CTC_SECTOR_W-1:0] write_data,

    // sector state, indexed by {line, half}
    output wire [2*`CTC_L1_LINES-1:0] sector_done,
    output wire [2*`CTC_L1_LINES-1:0] sector_error
);

  localparam LINE_W = `CTC_L1_LINE_IDX_W;
  localparam ID_W = `CTC_MISS_ID_W;
  localparam MISSES = `CTC_L1_MISSES;
  localparam SECTORS = 2 * `CTC_L1_LINES;

  reg                         fill_ready_reg;
  reg                         fill_valid_reg;
  reg     [         ID_W-1:0] fill_id_reg;
  reg     [       LINE_W-1:0] fill_line_reg;
  reg                         fill_half_reg;
  reg                         fill_error_reg;
  reg     [`CTC_SECTOR_W-1:0] fill_data_reg;

  reg     [       LINE_W-1:0] map_line_reg                                 [0:MISSES-1];
  reg                         map_half_reg                                 [0:MISSES-1];

  reg     [      SECTORS-1:0] done_reg;
  reg     [      SECTORS-1:0] error_reg;

  wire                        fill_accept = s_fill_valid && fill_ready_reg;
  wire    [         ID_W-1:0] fill_id = s_fill_data[`CTC_FILL_MISS_ID];
  integer                     entry;

  // miss map
  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < MISSES; entry = entry + 1) begin
        map_line_reg[entry] <= {LINE_W{1'b0}};
        map_half_reg[entry] <= 1'b0;
      end
    end else if (miss_alloc_valid) begin
      map_line_reg[miss_alloc_id] <= miss_alloc_line;
      map_half_reg[miss_alloc_id] <= miss_alloc_half;
    end
  end

  // fill register
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_ready_reg <= 1'b0;
      fill_valid_reg <= 1'b0;
      fill_id_reg    <= {ID_W{1'b0}};
      fill_line_reg  <= {LINE_W{1'b0}};
      fill_half_reg  <= 1'b0;
      fill_error_reg <= 1'b0;
    end else begin
      fill_ready_reg <= enable;
      fill_valid_reg <= fill_accept;
      if (fill_accept) begin
        fill_id_reg    <= fill_id;
        fill_line_reg  <= map_line_reg[fill_id];
        fill_half_reg  <= map_half_reg[fill_id];
        fill_error_reg <= s_fill_data[`CTC_FILL_ERROR];
      end
    end
  end

  always @(posedge clk) begin
    if (fill_accept) begin
      fill_data_reg <= s_fill_data[`CTC_FILL_DATA];
    end
  end

  // sector state
  // the state is set in the clock the bank is written, so a lane found ready is read no earlier
  // than one clock after its data landed. a reallocation in the same clock wins over the fill.
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg  <= {SECTORS{1'b0}};
      error_reg <= {SECTORS{1'b0}};
    end else begin
      if (fill_valid_reg) begin
        done_reg[{fill_line_reg, fill_half_reg}]  <= 1'b1;
        error_reg[{fill_line_reg, fill_half_reg}] <= fill_error_reg;
      end
      if (line_alloc_valid) begin
        done_reg[{line_alloc_line, 1'b0}]  <= 1'b0;
        done_reg[{line_alloc_line, 1'b1}]  <= 1'b0;
        error_reg[{line_alloc_line, 1'b0}] <= 1'b0;
        error_reg[{line_alloc_line, 1'b1}] <= 1'b0;
      end
    end
  end

  assign s_fill_ready    = fill_ready_reg;

  assign fill_done_valid = fill_valid_reg;
  assign fill_done_id    = fill_id_reg;
  assign fill_done_line  = fill_line_reg;
  assign fill_done_half  = fill_half_reg;
  assign fill_done_error = fill_error_reg;

  assign write_valid     = fill_valid_reg && !fill_error_reg;
  assign write_line      = fill_line_reg;
  assign write_half      = fill_half_reg;
  assign write_data      = fill_data_reg;

  assign sector_done     = done_reg;
  assign sector_error    = error_reg;

endmodule
