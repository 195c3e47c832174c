`include "bcp_defines.vh"

// one port, whole-word writes; read data appears the cycle after a read and is undefined after a write
module bcp_ram_1p #(
    parameter WIDTH  = 640,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef BCP_ASAP7_MACROS
  localparam USE_MACROS = 1;
`else
  localparam USE_MACROS = 0;
`endif

  localparam MACRO_W = (DEPTH == 256 && WIDTH <= 64) ? 64 : 256;
  localparam TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = TILES * MACRO_W;

  genvar tile;
  generate
    if (!USE_MACROS || WIDTH * DEPTH <= 4096 || !(DEPTH == 256 || DEPTH == 64)) begin : g_flops
      bcp_ram_1p_model #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_model (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_macros
      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] rdata_pad;

      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      assign rdata = rdata_pad[WIDTH-1:0];

      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (MACRO_W == 64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (en),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wdata_pad[tile*MACRO_W+:MACRO_W]),
              .rd_out (rdata_pad[tile*MACRO_W+:MACRO_W])
          );
        end else if (DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (en),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wdata_pad[tile*MACRO_W+:MACRO_W]),
              .rd_out (rdata_pad[tile*MACRO_W+:MACRO_W])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (en),
              .we_in  (we),
              .addr_in(addr),
              .wd_in  (wdata_pad[tile*MACRO_W+:MACRO_W]),
              .rd_out (rdata_pad[tile*MACRO_W+:MACRO_W])
          );
        end
      end
    end
  endgenerate

endmodule
