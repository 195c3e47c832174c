`include "bcp_defines.vh"

// read data appears the cycle after rd_en; a read of the address being written returns the old word
module bcp_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 128,
    parameter ADDR_W = 7,
    parameter SHALLOW_MACROS = 0
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

`ifdef BCP_ASAP7_MACROS
  localparam USE_MACROS = 1;
`else
  localparam USE_MACROS = 0;
`endif

  genvar slice;

  // A 64-deep memory takes fakeregfile_64x64 slices only when the instance asks for them, because
  // the derandomizer's 64 x 64 descriptor memory stays in flops.
  generate
    if (USE_MACROS && WIDTH == 64 && DEPTH == 128) begin : g_regfile
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .raddr_in (rd_addr),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({WIDTH{1'b1}}),
          .wen_in   (wr_en),
          .ren_in   (rd_en),
          .rdata_out(rd_data)
      );
    end else if (USE_MACROS && SHALLOW_MACROS && DEPTH == 64 && WIDTH % 64 == 0) begin : g_slices
      for (slice = 0; slice < WIDTH / 64; slice = slice + 1) begin : g_slice
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .raddr_in (rd_addr),
            .waddr_in (wr_addr),
            .wdata_in (wr_data[slice*64+:64]),
            .wmask_in ({64{1'b1}}),
            .wen_in   (wr_en),
            .ren_in   (rd_en),
            .rdata_out(rd_data[slice*64+:64])
        );
      end
    end else begin : g_flops
      bcp_ram_1r1w_model #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_model (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end
  endgenerate

endmodule
