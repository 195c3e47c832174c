// pin lists of the ASAP7 SRAM macros, for lint of the macro build only

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  assign rd_out = {256{1'b0}};
endmodule

module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);
  assign rd_out = {256{1'b0}};
endmodule

module fakeram_256x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);
  assign rd_out = {64{1'b0}};
endmodule

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        wen_in,
    input  wire        ren_in,
    output wire [63:0] rdata_out
);
  assign rdata_out = {64{1'b0}};
endmodule

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire [ 5:0] raddr_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        wen_in,
    input  wire        ren_in,
    output wire [63:0] rdata_out
);
  assign rdata_out = {64{1'b0}};
endmodule
