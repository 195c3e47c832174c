`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

interface bcp_pulse_lane_if (
    input logic clk
);
  logic [           `BCP_WORD_W-1:0] s_sample_data;
  logic                              s_sample_valid;
  logic                              s_sample_sof;

  logic [           `BCP_WORD_W-1:0] m_link_data;
  logic                              m_link_valid;
  logic                              m_link_sof;

  logic [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                              s_axil_awvalid;
  logic                              s_axil_awready;
  logic [       `BCP_REG_DATA_W-1:0] s_axil_wdata;
  logic [                       3:0] s_axil_wstrb;
  logic                              s_axil_wvalid;
  logic                              s_axil_wready;
  logic [                       1:0] s_axil_bresp;
  logic                              s_axil_bvalid;
  logic                              s_axil_bready;
  logic [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                              s_axil_arvalid;
  logic                              s_axil_arready;
  logic [       `BCP_REG_DATA_W-1:0] s_axil_rdata;
  logic [                       1:0] s_axil_rresp;
  logic                              s_axil_rvalid;
  logic                              s_axil_rready;
endinterface
