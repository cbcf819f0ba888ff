`include "ctc_defs.vh"

module ctc_l1_data (
    input  wire clk,
    input  wire rst_n,
    input  wire enable,
    output wire init_done,

    // reorder queue push from the tag unit
    input  wire                                     rob_push_valid,
    output wire                                     rob_push_ready,
    input  wire [                   `CTC_LANES-1:0] rob_push_lane_valid,
    input  wire [                   `CTC_LANES-1:0] rob_push_lane_error,
    input  wire [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] rob_push_lane_line,
    input  wire [                   `CTC_LANES-1:0] rob_push_lane_half,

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

    // reference release to the tag unit
    output wire                                     retire_valid,
    output wire [                   `CTC_LANES-1:0] retire_lane_valid,
    output wire [`CTC_LANES*`CTC_L1_LINE_IDX_W-1:0] retire_lane_line,

    // sector fill from the crossbar
    input  wire                   s_fill_valid,
    output wire                   s_fill_ready,
    input  wire [`CTC_FILL_W-1:0] s_fill_data,

    // texture response
    output wire                                m_tex_rsp_valid,
    input  wire                                m_tex_rsp_ready,
    output wire [              `CTC_LANES-1:0] m_tex_rsp_lane_valid,
    output wire [              `CTC_LANES-1:0] m_tex_rsp_lane_error,
    output wire [`CTC_LANES*`CTC_SECTOR_W-1:0] m_tex_rsp_data
);

  localparam LANES = `CTC_LANES;
  localparam LINE_W = `CTC_L1_LINE_IDX_W;
  localparam SECTOR_W = `CTC_SECTOR_W;
  localparam RAMS = 2 * `CTC_L1_BANKS;
  localparam ROW_W = `CTC_L1_ROW_W;
  localparam RAM_W = LINE_W - ROW_W + 1;
  localparam ROWS = 1 << ROW_W;

  reg                        init_done_reg;

  wire [2*`CTC_L1_LINES-1:0] sector_done;
  wire [2*`CTC_L1_LINES-1:0] sector_error;
  wire                       write_valid;
  wire [         LINE_W-1:0] write_line;
  wire                       write_half;
  wire [       SECTOR_W-1:0] write_data;
  wire [          RAM_W-1:0] write_ram = {write_line[LINE_W-1:ROW_W], write_half};
  wire [           RAMS-1:0] read_enable;
  wire [     RAMS*ROW_W-1:0] read_row;
  wire [  RAMS*SECTOR_W-1:0] ram_rdata;
  wire                       read_fire;
  wire                       read_room;
  wire                       read_last;
  wire [          LANES-1:0] read_lane_go;
  wire [    LANES*RAM_W-1:0] read_lane_ram;
  wire [          LANES-1:0] read_lane_valid;
  wire [          LANES-1:0] read_lane_error;

  // nothing but control state needs clearing
  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
    end
  end

  assign init_done = init_done_reg;

  // fills, miss map and sector state
  ctc_l1_data_fill u_fill (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .s_fill_valid    (s_fill_valid),
      .s_fill_ready    (s_fill_ready),
      .s_fill_data     (s_fill_data),
      .line_alloc_valid(line_alloc_valid),
      .line_alloc_line (line_alloc_line),
      .miss_alloc_valid(miss_alloc_valid),
      .miss_alloc_id   (miss_alloc_id),
      .miss_alloc_line (miss_alloc_line),
      .miss_alloc_half (miss_alloc_half),
      .fill_done_valid (fill_done_valid),
      .fill_done_id    (fill_done_id),
      .fill_done_line  (fill_done_line),
      .fill_done_half  (fill_done_half),
      .fill_done_error (fill_done_error),
      .write_valid     (write_valid),
      .write_line      (write_line),
      .write_half      (write_half),
      .write_data      (write_data),
      .sector_done     (sector_done),
      .sector_error    (sector_error)
  );

  // reorder queue and read issue
  ctc_l1_data_rob u_rob (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (enable),
      .rob_push_valid     (rob_push_valid),
      .rob_push_ready     (rob_push_ready),
      .rob_push_lane_valid(rob_push_lane_valid),
      .rob_push_lane_error(rob_push_lane_error),
      .rob_push_lane_line (rob_push_lane_line),
      .rob_push_lane_half (rob_push_lane_half),
      .sector_done        (sector_done),
      .sector_error       (sector_error),
      .write_valid        (write_valid),
      .write_ram          (write_ram),
      .read_enable        (read_enable),
      .read_row           (read_row),
      .read_fire          (read_fire),
      .read_room          (read_room),
      .read_last          (read_last),
      .read_lane_go       (read_lane_go),
      .read_lane_ram      (read_lane_ram),
      .read_lane_valid    (read_lane_valid),
      .read_lane_error    (read_lane_error),
      .retire_valid       (retire_valid),
      .retire_lane_valid  (retire_lane_valid),
      .retire_lane_line   (retire_lane_line)
  );

  // data banks, one RAM per bank half, fills before reads
  genvar ram;
  generate
    for (ram = 0; ram < RAMS; ram = ram + 1) begin : g_ram
      wire fill_write = write_valid && (write_ram == ram);

      ctc_ram_sp #(
          .WIDTH (SECTOR_W),
          .DEPTH (ROWS),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (fill_write || read_enable[ram]),
          .we   (fill_write),
          .addr (fill_write ? write_line[ROW_W-1:0] : read_row[ram*ROW_W+:ROW_W]),
          .wdata(write_data),
          .rdata(ram_rdata[ram*SECTOR_W+:SECTOR_W])
      );
    end
  endgenerate

  // response assembly
  ctc_l1_data_out u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .read_fire           (read_fire),
      .read_room           (read_room),
      .read_last           (read_last),
      .read_lane_go        (read_lane_go),
      .read_lane_ram       (read_lane_ram),
      .read_lane_valid     (read_lane_valid),
      .read_lane_error     (read_lane_error),
      .ram_rdata           (ram_rdata),
      .m_tex_rsp_valid     (m_tex_rsp_valid),
      .m_tex_rsp_ready     (m_tex_rsp_ready),
      .m_tex_rsp_lane_valid(m_tex_rsp_lane_valid),
      .m_tex_rsp_lane_error(m_tex_rsp_lane_error),
      .m_tex_rsp_data      (m_tex_rsp_data)
  );

endmodule
