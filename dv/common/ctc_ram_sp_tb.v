// every instance takes the low bits of its own port slices, so the rest is unused
/* verilator lint_off UNUSEDSIGNAL */
module ctc_ram_sp_tb #(
    parameter CONFIGS   = 8,
    parameter ADDR_MAX  = 10,
    parameter WIDTH_MAX = 512
) (
    input                          clk,
    input  [          CONFIGS-1:0] en,
    input  [          CONFIGS-1:0] we,
    input  [ CONFIGS*ADDR_MAX-1:0] addr,
    input  [CONFIGS*WIDTH_MAX-1:0] wdata,
    output [CONFIGS*WIDTH_MAX-1:0] rdata
);
  /* verilator lint_on UNUSEDSIGNAL */

  // width, depth and address width of each instance
  function integer config_width;
    input integer config_index;
    case (config_index)
      0: config_width = 512;
      1: config_width = 256;
      2: config_width = 100;
      3: config_width = 64;
      4: config_width = 512;
      5: config_width = 48;
      6: config_width = 128;
      default: config_width = 200;
    endcase
  endfunction

  function integer config_depth;
    input integer config_index;
    case (config_index)
      0: config_depth = 64;
      1: config_depth = 256;
      2: config_depth = 768;
      3: config_depth = 128;
      4: config_depth = 512;
      5: config_depth = 64;
      6: config_depth = 1024;
      default: config_depth = 192;
    endcase
  endfunction

  genvar index;
  generate
    for (index = 0; index < CONFIGS; index = index + 1) begin : g_config
      localparam WIDTH = config_width(index);
      localparam DEPTH = config_depth(index);
      localparam ADDR_W = $clog2(DEPTH);

      wire [WIDTH-1:0] ram_rdata;

      ctc_ram_sp #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (en[index]),
          .we   (we[index]),
          .addr (addr[index*ADDR_MAX+:ADDR_W]),
          .wdata(wdata[index*WIDTH_MAX+:WIDTH]),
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
