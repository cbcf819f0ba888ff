// every instance takes the low bits of its own port slices, so the rest is unused
/* verilator lint_off UNUSEDSIGNAL */
module ctc_ram_1r1w_tb #(
    parameter CONFIGS   = 6,
    parameter ADDR_MAX  = 8,
    parameter WIDTH_MAX = 800
) (
    input                          clk,
    input  [          CONFIGS-1:0] we,
    input  [ CONFIGS*ADDR_MAX-1:0] waddr,
    input  [CONFIGS*WIDTH_MAX-1:0] wdata,
    input  [          CONFIGS-1:0] re,
    input  [ CONFIGS*ADDR_MAX-1:0] raddr,
    output [CONFIGS*WIDTH_MAX-1:0] rdata
);
  /* verilator lint_on UNUSEDSIGNAL */

  // width, depth and address width of each instance
  function integer config_width;
    input integer config_index;
    case (config_index)
      0: config_width = 800;
      1: config_width = 64;
      2: config_width = 100;
      3: config_width = 64;
      4: config_width = 70;
      default: config_width = 16;
    endcase
  endfunction

  function integer config_depth;
    input integer config_index;
    case (config_index)
      0: config_depth = 128;
      1: config_depth = 128;
      2: config_depth = 96;
      3: config_depth = 256;
      4: config_depth = 192;
      default: config_depth = 64;
    endcase
  endfunction

  genvar index;
  generate
    for (index = 0; index < CONFIGS; index = index + 1) begin : g_config
      localparam WIDTH = config_width(index);
      localparam DEPTH = config_depth(index);
      localparam ADDR_W = $clog2(DEPTH);

      wire [WIDTH-1:0] ram_rdata;

      ctc_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .we   (we[index]),
          .waddr(waddr[index*ADDR_MAX+:ADDR_W]),
          .wdata(wdata[index*WIDTH_MAX+:WIDTH]),
          .re   (re[index]),
          .raddr(raddr[index*ADDR_MAX+:ADDR_W]),
          .rdata(ram_rdata)
      );

      if (WIDTH < WIDTH_MAX) begin : g_pad
        assign rdata[index*WIDTH_MAX+:WIDTH_MAX] = {{(WIDTH_MAX - WIDTH) {1'b0}}, ram_rdata};
      end else begin : g_full
        assign rdata[index*WIDTH_MAX+:WIDTH_MAX] = ram_rdata;
      end
    end
  endgenerate

endmodule
