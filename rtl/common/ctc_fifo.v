module ctc_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input                clk,
    input                rst_n,
    input                s_valid,
    output               s_ready,
    input  [  WIDTH-1:0] s_data,
    output               m_valid,
    input                m_ready,
    output [  WIDTH-1:0] m_data,
    output [COUNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 2) ? $clog2(DEPTH) : 1;
  localparam [31:0] LAST_ENTRY = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_ENTRY[PTR_W-1:0];
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_WORD[COUNT_W-1:0];

  // elaboration checks
  generate
    if (DEPTH < 2) begin : g_depth_check
      ctc_fifo_depth_below_two u_error ();
    end
    if ((1 << COUNT_W) <= DEPTH) begin : g_count_check
      ctc_fifo_count_too_narrow u_error ();
    end
  endgenerate

  reg [WIDTH-1:0] storage_reg[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg s_ready_reg;
  reg m_valid_reg;

  wire push = s_valid && s_ready_reg;
  wire pop = m_valid_reg && m_ready;

  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  // pointers and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      s_ready_reg   <= 1'b0;
      m_valid_reg   <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_reg <= (write_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= (read_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
      end
      count_reg   <= count_next;
      s_ready_reg <= (count_next != FULL_COUNT);
      m_valid_reg <= (count_next != {COUNT_W{1'b0}});
    end
  end

  // storage
  always @(posedge clk) begin
    if (push) begin
      storage_reg[write_ptr_reg] <= s_data;
    end
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = storage_reg[read_ptr_reg];
  assign count   = count_reg;

endmodule
