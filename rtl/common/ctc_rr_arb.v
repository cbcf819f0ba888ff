module ctc_rr_arb #(
    parameter N     = 4,
    parameter IDX_W = 2
) (
    input                  clk,
    input                  rst_n,
    input      [    N-1:0] req,
    input                  advance,
    output reg [    N-1:0] grant,
    output reg [IDX_W-1:0] grant_idx,
    output                 grant_valid
);

  localparam [31:0] LAST_REQUESTER = N - 1;
  localparam [IDX_W-1:0] LAST_IDX = LAST_REQUESTER[IDX_W-1:0];

  generate
    if ((1 << IDX_W) < N) begin : g_idx_check
      ctc_rr_arb_index_too_narrow u_error ();
    end
  endgenerate

  reg [IDX_W-1:0] pointer_reg;
  reg [N-1:0] upper_mask;
  reg [N-1:0] upper_req;
  reg [N-1:0] pick_req;
  integer i;

  // requesters at or above the pointer win first
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      upper_mask[i] = (i >= pointer_reg);
    end
    upper_req = req & upper_mask;
    pick_req  = (|upper_req) ? upper_req : req;
    grant     = pick_req & (~pick_req + 1'b1);
  end

  always @(*) begin
    grant_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        grant_idx = grant_idx | i[IDX_W-1:0];
      end
    end
  end

  assign grant_valid = |req;

  always @(posedge clk) begin
    if (!rst_n) begin
      pointer_reg <= {IDX_W{1'b0}};
    end else if (advance && grant_valid) begin
      pointer_reg <= (grant_idx == LAST_IDX) ? {IDX_W{1'b0}} : grant_idx + 1'b1;
    end
  end

endmodule
