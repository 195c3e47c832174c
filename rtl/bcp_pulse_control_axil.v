`include "bcp_pulse_defines.vh"

module bcp_pulse_control_axil (
    input wire clk,
    input wire rst_n,

    input  wire [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                              s_axil_awvalid,
    output wire                              s_axil_awready,
    input  wire [                      31:0] s_axil_wdata,
    input  wire [                       3:0] s_axil_wstrb,
    input  wire                              s_axil_wvalid,
    output wire                              s_axil_wready,
    output wire [                       1:0] s_axil_bresp,
    output wire                              s_axil_bvalid,
    input  wire                              s_axil_bready,
    input  wire [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                              s_axil_arvalid,
    output wire                              s_axil_arready,
    output wire [                      31:0] s_axil_rdata,
    output wire [                       1:0] s_axil_rresp,
    output wire                              s_axil_rvalid,
    input  wire                              s_axil_rready,

    output wire                              access_valid,
    output wire                              access_write,
    output wire [`BCP_PULSE_AXIL_ADDR_W-1:0] access_addr,
    output wire [                      31:0] access_wdata,
    input  wire                              reply_valid,
    input  wire                              reply_err,
    input  wire [                      31:0] reply_rdata
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ACCEPT = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_RESP = 2'd3;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  reg [                       1:0] state_reg;
  reg [                       1:0] state_next;
  reg                              write_reg;
  reg                              write_next;
  reg [`BCP_PULSE_AXIL_ADDR_W-3:0] addr_reg;
  reg [`BCP_PULSE_AXIL_ADDR_W-3:0] addr_next;
  reg [                      31:0] wdata_reg;
  reg [                      31:0] wdata_next;
  reg                              awready_reg;
  reg                              awready_next;
  reg                              arready_reg;
  reg                              arready_next;
  reg                              bvalid_reg;
  reg                              bvalid_next;
  reg                              rvalid_reg;
  reg                              rvalid_next;
  reg [                       1:0] resp_reg;
  reg [                       1:0] resp_next;
  reg [                      31:0] rdata_reg;
  reg [                      31:0] rdata_next;

  always @(*) begin
    state_next   = state_reg;
    write_next   = write_reg;
    addr_next    = addr_reg;
    wdata_next   = wdata_reg;
    awready_next = 1'b0;
    arready_next = 1'b0;
    bvalid_next  = bvalid_reg;
    rvalid_next  = rvalid_reg;
    resp_next    = resp_reg;
    rdata_next   = rdata_reg;

    case (state_reg)
      // the write goes first when both are presented
      ST_IDLE: begin
        if (s_axil_awvalid && s_axil_wvalid) begin
          state_next   = ST_ACCEPT;
          write_next   = 1'b1;
          addr_next    = s_axil_awaddr[`BCP_PULSE_AXIL_ADDR_W-1:2];
          wdata_next   = s_axil_wdata;
          awready_next = 1'b1;
        end else if (s_axil_arvalid) begin
          state_next   = ST_ACCEPT;
          write_next   = 1'b0;
          addr_next    = s_axil_araddr[`BCP_PULSE_AXIL_ADDR_W-1:2];
          arready_next = 1'b1;
        end
      end

      ST_ACCEPT, ST_WAIT: begin
        if (reply_valid) begin
          state_next  = ST_RESP;
          resp_next   = reply_err ? RESP_SLVERR : RESP_OKAY;
          rdata_next  = (reply_err || write_reg) ? 32'd0 : reply_rdata;
          bvalid_next = write_reg;
          rvalid_next = !write_reg;
        end else begin
          state_next = ST_WAIT;
        end
      end

      default: begin
        if ((bvalid_reg && s_axil_bready) || (rvalid_reg && s_axil_rready)) begin
          state_next  = ST_IDLE;
          bvalid_next = 1'b0;
          rvalid_next = 1'b0;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      awready_reg <= 1'b0;
      arready_reg <= 1'b0;
      bvalid_reg  <= 1'b0;
      rvalid_reg  <= 1'b0;
    end else begin
      state_reg   <= state_next;
      awready_reg <= awready_next;
      arready_reg <= arready_next;
      bvalid_reg  <= bvalid_next;
      rvalid_reg  <= rvalid_next;
    end
  end

  // payload registers need no reset
  always @(posedge clk) begin
    write_reg <= write_next;
    addr_reg  <= addr_next;
    wdata_reg <= wdata_next;
    resp_reg  <= resp_next;
    rdata_reg <= rdata_next;
  end

  // gated so that nothing is offered in the first cycle of reset either
  assign s_axil_awready = awready_reg && rst_n;
  assign s_axil_wready  = awready_reg && rst_n;
  assign s_axil_arready = arready_reg && rst_n;
  assign s_axil_bvalid  = bvalid_reg && rst_n;
  assign s_axil_bresp   = resp_reg;
  assign s_axil_rvalid  = rvalid_reg && rst_n;
  assign s_axil_rresp   = resp_reg;
  assign s_axil_rdata   = rdata_reg;

  assign access_valid   = (state_reg == ST_ACCEPT) && rst_n;
  assign access_write   = write_reg;
  assign access_addr    = {addr_reg, 2'b00};
  assign access_wdata   = wdata_reg;

  // every write writes the whole register
  wire unused_inputs;

  assign unused_inputs = &{1'b0, s_axil_wstrb, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

endmodule
