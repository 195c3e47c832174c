`include "bcp_defines.vh"

module bcp_reg_merge #(
    parameter PORTS = 2
) (
    input  wire [PORTS*`BCP_REG_DATA_W-1:0] s_rdata,
    input  wire [PORTS-1:0]                 s_ack,
    input  wire [PORTS-1:0]                 s_err,
    output reg  [`BCP_REG_DATA_W-1:0]       m_rdata,
    output wire                             m_ack,
    output wire                             m_err
);

  integer port;

  always @(*) begin
    m_rdata = {`BCP_REG_DATA_W{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      m_rdata = m_rdata | s_rdata[port*`BCP_REG_DATA_W+:`BCP_REG_DATA_W];
    end
  end

  assign m_ack = |s_ack;
  assign m_err = |s_err;

endmodule
