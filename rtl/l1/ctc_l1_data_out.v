`include "ctc_defs.vh"

module ctc_l1_data_out (
    input wire clk,
    input wire rst_n,

    // read pass from the issue stage, bank data one clock later
    input  wire                                                       read_fire,
    output wire                                                       read_room,
    input  wire                                                       read_last,
    input  wire [                                     `CTC_LANES-1:0] read_lane_go,
    input  wire [`CTC_LANES*(`CTC_L1_LINE_IDX_W-`CTC_L1_ROW_W+1)-1:0] read_lane_ram,
    input  wire [                                     `CTC_LANES-1:0] read_lane_valid,
    input  wire [                                     `CTC_LANES-1:0] read_lane_error,
    input  wire [                  2*`CTC_L1_BANKS*`CTC_SECTOR_W-1:0] ram_rdata,

    // texture response
    output wire                                m_tex_rsp_valid,
    input  wire                                m_tex_rsp_ready,
    output wire [              `CTC_LANES-1:0] m_tex_rsp_lane_valid,
    output wire [              `CTC_LANES-1:0] m_tex_rsp_lane_error,
    output wire [`CTC_LANES*`CTC_SECTOR_W-1:0] m_tex_rsp_data
);

  localparam LANES = `CTC_LANES;
  localparam SECTOR_W = `CTC_SECTOR_W;
  localparam RAM_W = `CTC_L1_LINE_IDX_W - `CTC_L1_ROW_W + 1;
  localparam SLOTS = 2;

  // pass in flight through the banks
  reg                       data_valid_reg;
  reg                       data_last_reg;
  reg     [      LANES-1:0] data_go_reg;
  reg     [LANES*RAM_W-1:0] data_lane_ram_reg;
  reg     [      LANES-1:0] data_lane_valid_reg;
  reg     [      LANES-1:0] data_lane_error_reg;

  // response slots
  reg     [   SECTOR_W-1:0] slot_data_reg                           [0:SLOTS*LANES-1];
  reg     [      LANES-1:0] slot_lane_valid_reg                     [      0:SLOTS-1];
  reg     [      LANES-1:0] slot_lane_error_reg                     [      0:SLOTS-1];
  reg                       write_slot_reg;
  reg                       read_slot_reg;
  reg     [            1:0] count_reg;
  reg     [            1:0] count_next;
  reg                       full_reg;
  reg                       valid_reg;

  // the full flag is registered, so a pass in the bank outputs waits one clock after a pop from
  // a full pair. bank outputs hold while no read is issued, which keeps the waiting data.
  wire                      data_move = data_valid_reg && !full_reg;
  wire                      complete = data_move && data_last_reg;
  wire                      pop = valid_reg && m_tex_rsp_ready;
  integer                   lane;

  always @(*) begin
    count_next = count_reg;
    if (complete && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !complete) begin
      count_next = count_reg - 1'b1;
    end
  end

  // bank data stage
  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg <= 1'b0;
    end else if (read_fire) begin
      data_valid_reg <= 1'b1;
    end else if (data_move) begin
      data_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_fire) begin
      data_last_reg       <= read_last;
      data_go_reg         <= read_lane_go;
      data_lane_ram_reg   <= read_lane_ram;
      data_lane_valid_reg <= read_lane_valid;
      data_lane_error_reg <= read_lane_error;
    end
  end

  // slot control
  always @(posedge clk) begin
    if (!rst_n) begin
      write_slot_reg <= 1'b0;
      read_slot_reg  <= 1'b0;
      count_reg      <= 2'd0;
      full_reg       <= 1'b0;
      valid_reg      <= 1'b0;
    end else begin
      if (complete) begin
        write_slot_reg <= !write_slot_reg;
      end
      if (pop) begin
        read_slot_reg <= !read_slot_reg;
      end
      count_reg <= count_next;
      full_reg  <= count_next == SLOTS[1:0];
      valid_reg <= count_next != 2'd0;
    end
  end

  // lanes of a quad read in several passes collect in the write slot
  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (data_move && data_go_reg[lane]) begin
        slot_data_reg[{
          write_slot_reg, lane[1:0]
        }] <= ram_rdata[data_lane_ram_reg[lane*RAM_W+:RAM_W]*SECTOR_W+:SECTOR_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_lane_valid_reg[0] <= {LANES{1'b0}};
      slot_lane_valid_reg[1] <= {LANES{1'b0}};
      slot_lane_error_reg[0] <= {LANES{1'b0}};
      slot_lane_error_reg[1] <= {LANES{1'b0}};
    end else if (complete) begin
      slot_lane_valid_reg[write_slot_reg] <= data_lane_valid_reg;
      slot_lane_error_reg[write_slot_reg] <= data_lane_error_reg;
    end
  end

  assign read_room = !data_valid_reg || !full_reg;

  assign m_tex_rsp_valid = valid_reg;
  assign m_tex_rsp_lane_valid = slot_lane_valid_reg[read_slot_reg];
  assign m_tex_rsp_lane_error = slot_lane_error_reg[read_slot_reg];

  genvar out_lane;
  generate
    for (out_lane = 0; out_lane < LANES; out_lane = out_lane + 1) begin : g_out_lane
      assign m_tex_rsp_data[out_lane*SECTOR_W+:SECTOR_W] = slot_data_reg[{
        read_slot_reg, out_lane[1:0]
      }];
    end
  endgenerate

endmodule
