`include "ctc_defs.vh"

module ctc_l1_data_rob (
    input wire clk,
    input wire rst_n,
    input wire enable,

    // quads from the tag unit
    input  wire                                     rob_push_valid,
    output wire                                     rob_push_ready,
    input  wire [                   `CTC_LANES-1:0] rob_push_lane_valid,
    input  wire [                   `CTC_LANES-1:0] rob_push_lane_error,
    input  wire [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] rob_push_lane_line,
    input  wire [                   `CTC_LANES-1:0] rob_push_lane_half,

    // sector state, indexed by {line, half}
    input wire [2*`CTC_L1_LINES-1:0] sector_done,
    input wire [2*`CTC_L1_LINES-1:0] sector_error,

    // bank half written by a fill in this clock
    input wire                                      write_valid,
    input wire [`CTC_L1_LINE_IDX_W-`CTC_L1_ROW_W:0] write_ram,

    // bank reads, one row per bank half
    output wire [2*`CTC_L1_BANKS-1:0] read_enable,
    output wire [2*`CTC_L1_BANKS*`CTC_L1_ROW_W-1:0] read_row,

    // read pass to the response stage
    output wire                                                       read_fire,
    input  wire                                                       read_room,
    output wire                                                       read_last,
    output wire [                                     `CTC_LANES-1:0] read_lane_go,
    output wire [`CTC_LANES*(`CTC_L1_LINE_IDX_W-`CTC_L1_ROW_W+1)-1:0] read_lane_ram,
    output wire [                                     `CTC_LANES-1:0] read_lane_valid,
    output wire [                                     `CTC_LANES-1:0] read_lane_error,

    // reference release to the tag unit
    output wire                                     retire_valid,
    output wire [                   `CTC_LANES-1:0] retire_lane_valid,
    output wire [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] retire_lane_line
);

  localparam LANES = `CTC_LANES;
  localparam LINE_W = `CTC_L1_LINE_IDX_W;
  localparam ROW_W = `CTC_L1_ROW_W;
  localparam RAM_W = `CTC_L1_LINE_IDX_W - `CTC_L1_ROW_W + 1;
  localparam RAMS = 2 * `CTC_L1_BANKS;
  localparam DEPTH = `CTC_ROB_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH;
  localparam ENTRY_W = LANES * (LINE_W + 3);

  // entry fields
  localparam VALID_LSB = 0;
  localparam ERROR_LSB = LANES;
  localparam HALF_LSB = 2 * LANES;
  localparam LINE_LSB = 3 * LANES;

  // queue storage and pointers
  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] push_ptr_reg;
  reg [PTR_W-1:0] head_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg push_ready_reg;

  // next quad, read from the queue one clock ahead of the head
  reg next_valid_reg;
  reg [ENTRY_W-1:0] next_entry_reg;

  // head quad
  reg head_valid_reg;
  reg [LANES-1:0] head_lane_valid_reg;
  reg [LANES-1:0] head_lane_error_reg;
  reg [LANES-1:0] head_half_reg;
  reg [LANES*LINE_W-1:0] head_line_reg;
  reg [LANES-1:0] head_pending_reg;
  reg [LANES-1:0] head_done_reg;
  reg [LANES-1:0] head_error_reg;

  // read pass
  reg pass_valid_reg;
  reg pass_last_reg;
  reg [LANES-1:0] pass_go_reg;
  reg [LANES*RAM_W-1:0] pass_lane_ram_reg;
  reg [LANES-1:0] pass_lane_valid_reg;
  reg [LANES-1:0] pass_lane_error_reg;
  reg [LANES-1:0] pass_ref_reg;
  reg [LANES*LINE_W-1:0] pass_line_reg;
  reg [RAMS-1:0] pass_ram_enable_reg;
  reg [RAMS*ROW_W-1:0] pass_ram_row_reg;

  // retire
  reg retire_valid_reg;
  reg [LANES-1:0] retire_lane_valid_reg;
  reg [LANES*LINE_W-1:0] retire_lane_line_reg;

  wire push = rob_push_valid && push_ready_reg;
  wire [ENTRY_W-1:0] push_entry = {
    rob_push_lane_line, rob_push_lane_half, rob_push_lane_error, rob_push_lane_valid
  };

  wire [1:0] held = {1'b0, head_valid_reg} + {1'b0, next_valid_reg};
  wire [PTR_W-1:0] fetch_ptr = head_ptr_reg + {{(PTR_W - 2) {1'b0}}, held};
  wire queued_available = count_reg > {{(COUNT_W - 2) {1'b0}}, held};
  wire fetch_available = queued_available || push;
  wire [ENTRY_W-1:0] fetch_entry = queued_available ? entry_reg[fetch_ptr] : push_entry;

  wire [LANES-1:0] next_half = next_entry_reg[HALF_LSB+:LANES];
  wire [LANES*LINE_W-1:0] next_line = next_entry_reg[LINE_LSB+:LANES*LINE_W];

  reg [LANES-1:0] lane_done;
  reg [LANES-1:0] lane_sector_error;
  reg [LANES-1:0] next_done;
  reg [LANES-1:0] next_sector_error;
  reg [LANES*RAM_W-1:0] lane_ram;
  reg [LANES*ROW_W-1:0] lane_row;
  reg [LANES-1:0] lane_go;
  reg [RAMS-1:0] ram_enable;
  reg [RAMS*ROW_W-1:0] ram_row;
  reg found;
  reg blocked;
  integer lane;
  integer other;
  integer ram;

  // sector state of the head and of the next quad
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_done[lane] = sector_done[{head_line_reg[lane*LINE_W+:LINE_W], head_half_reg[lane]}];
      lane_sector_error[lane] = sector_error[{
        head_line_reg[lane*LINE_W+:LINE_W], head_half_reg[lane]
      }];
      next_done[lane] = sector_done[{next_line[lane*LINE_W+:LINE_W], next_half[lane]}];
      next_sector_error[lane] = sector_error[{next_line[lane*LINE_W+:LINE_W], next_half[lane]}];
      lane_ram[lane*RAM_W+:RAM_W] = {
        head_line_reg[lane*LINE_W+ROW_W+:LINE_W-ROW_W], head_half_reg[lane]
      };
      lane_row[lane*ROW_W+:ROW_W] = head_line_reg[lane*LINE_W+:ROW_W];
    end
  end

  // pass selection
  // a lane joins this pass when the lowest pending lane on its bank half reads the same row
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      found   = 1'b0;
      blocked = 1'b0;
      for (other = 0; other < lane; other = other + 1) begin
        if (!found && head_pending_reg[other] &&
            lane_ram[other*RAM_W+:RAM_W] == lane_ram[lane*RAM_W+:RAM_W]) begin
          found   = 1'b1;
          blocked = lane_row[other*ROW_W+:ROW_W] != lane_row[lane*ROW_W+:ROW_W];
        end
      end
      lane_go[lane] = head_pending_reg[lane] && !blocked;
    end
  end

  always @(*) begin
    ram_enable = {RAMS{1'b0}};
    ram_row    = {(RAMS * ROW_W) {1'b0}};
    for (ram = 0; ram < RAMS; ram = ram + 1) begin
      for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
        if (lane_go[lane] && lane_ram[lane*RAM_W+:RAM_W] == ram[RAM_W-1:0]) begin
          ram_enable[ram] = 1'b1;
          ram_row[ram*ROW_W+:ROW_W] = lane_row[lane*ROW_W+:ROW_W];
        end
      end
    end
  end

  // issue
  wire [LANES-1:0] head_ref = head_lane_valid_reg & ~head_lane_error_reg;
  wire [LANES-1:0] head_remaining = head_pending_reg & ~lane_go;
  wire head_ready = &(head_done_reg | ~head_pending_reg);
  wire write_conflict = write_valid && pass_ram_enable_reg[write_ram];
  wire pass_fire = pass_valid_reg && !write_conflict && read_room;
  wire issue = head_valid_reg && head_ready && (!pass_valid_reg || pass_fire);
  wire consume = issue && (head_remaining == {LANES{1'b0}});
  wire load = (!head_valid_reg || consume) && next_valid_reg;
  wire fetch = (!next_valid_reg || load) && fetch_available;

  always @(*) begin
    count_next = count_reg;
    if (push && !consume) begin
      count_next = count_reg + 1'b1;
    end else if (consume && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  // queue control
  always @(posedge clk) begin
    if (!rst_n) begin
      push_ptr_reg   <= {PTR_W{1'b0}};
      head_ptr_reg   <= {PTR_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      push_ready_reg <= 1'b0;
      head_valid_reg <= 1'b0;
      next_valid_reg <= 1'b0;
    end else begin
      if (push) begin
        push_ptr_reg <= push_ptr_reg + 1'b1;
      end
      if (consume) begin
        head_ptr_reg <= head_ptr_reg + 1'b1;
      end
      count_reg      <= count_next;
      push_ready_reg <= enable && (count_next != FULL_COUNT);
      head_valid_reg <= load || (head_valid_reg && !consume);
      next_valid_reg <= fetch || (next_valid_reg && !load);
    end
  end

  always @(posedge clk) begin
    if (push) begin
      entry_reg[push_ptr_reg] <= push_entry;
    end
  end

  always @(posedge clk) begin
    if (fetch) begin
      next_entry_reg <= fetch_entry;
    end
  end

  // head quad
  always @(posedge clk) begin
    if (!rst_n) begin
      head_pending_reg <= {LANES{1'b0}};
    end else if (load) begin
      head_pending_reg <= next_entry_reg[VALID_LSB+:LANES] & ~next_entry_reg[ERROR_LSB+:LANES];
    end else if (issue) begin
      head_pending_reg <= head_remaining;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      head_lane_valid_reg <= next_entry_reg[VALID_LSB+:LANES];
      head_lane_error_reg <= next_entry_reg[ERROR_LSB+:LANES];
      head_half_reg       <= next_half;
      head_line_reg       <= next_line;
    end
  end

  // The sector state of the head is kept one clock behind the fill unit to take the sector
  // multiplexers off the issue path. A referenced sector only goes from pending to done, so a
  // late copy only delays the read, and its done and error bits are always taken together.
  always @(posedge clk) begin
    if (!rst_n) begin
      head_done_reg  <= {LANES{1'b0}};
      head_error_reg <= {LANES{1'b0}};
    end else if (load) begin
      head_done_reg  <= next_done;
      head_error_reg <= next_sector_error;
    end else begin
      head_done_reg  <= lane_done;
      head_error_reg <= lane_sector_error;
    end
  end

  // read pass
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_valid_reg      <= 1'b0;
      pass_last_reg       <= 1'b0;
      pass_ram_enable_reg <= {RAMS{1'b0}};
    end else if (issue) begin
      pass_valid_reg      <= 1'b1;
      pass_last_reg       <= head_remaining == {LANES{1'b0}};
      pass_ram_enable_reg <= ram_enable;
    end else if (pass_fire) begin
      pass_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      pass_go_reg         <= lane_go;
      pass_lane_ram_reg   <= lane_ram;
      pass_lane_valid_reg <= head_lane_valid_reg;
      pass_lane_error_reg <= head_lane_error_reg | (head_ref & head_error_reg);
      pass_ref_reg        <= head_ref;
      pass_line_reg       <= head_line_reg;
      pass_ram_row_reg    <= ram_row;
    end
  end

  // retire only after the last read, because the tag unit may then refill the line at once
  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_reg      <= 1'b0;
      retire_lane_valid_reg <= {LANES{1'b0}};
      retire_lane_line_reg  <= {(LANES * LINE_W) {1'b0}};
    end else begin
      retire_valid_reg <= pass_fire && pass_last_reg;
      if (pass_fire && pass_last_reg) begin
        retire_lane_valid_reg <= pass_ref_reg;
        retire_lane_line_reg  <= pass_line_reg;
      end
    end
  end

  assign rob_push_ready    = push_ready_reg;

  assign read_enable       = pass_ram_enable_reg & {RAMS{pass_fire}};
  assign read_row          = pass_ram_row_reg;

  assign read_fire         = pass_fire;
  assign read_last         = pass_last_reg;
  assign read_lane_go      = pass_go_reg;
  assign read_lane_ram     = pass_lane_ram_reg;
  assign read_lane_valid   = pass_lane_valid_reg;
  assign read_lane_error   = pass_lane_error_reg;

  assign retire_valid      = retire_valid_reg;
  assign retire_lane_valid = retire_lane_valid_reg;
  assign retire_lane_line  = retire_lane_line_reg;

endmodule
