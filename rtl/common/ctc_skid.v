module ctc_skid #(
    parameter WIDTH = 8
) (
    input              clk,
    input              rst_n,
    input              s_valid,
    output             s_ready,
    input  [WIDTH-1:0] s_data,
    output             m_valid,
    input              m_ready,
    output [WIDTH-1:0] m_data
);

  reg              m_valid_reg;
  reg  [WIDTH-1:0] m_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  reg              s_ready_reg;

  wire             push = s_valid && s_ready_reg;
  wire             out_free = m_ready || !m_valid_reg;

  // control
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg    <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg    <= 1'b0;
    end else if (out_free) begin
      m_valid_reg    <= skid_valid_reg || push;
      skid_valid_reg <= 1'b0;
      s_ready_reg    <= 1'b1;
    end else if (push) begin
      skid_valid_reg <= 1'b1;
      s_ready_reg    <= 1'b0;
    end else begin
      s_ready_reg <= !skid_valid_reg;
    end
  end

  // data
  always @(posedge clk) begin
    if (out_free && (skid_valid_reg || push)) begin
      m_data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
    if (push && !out_free) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

endmodule
