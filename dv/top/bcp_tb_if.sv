`include "bcp_defines.vh"

interface bcp_dut_if (
    input logic clk
);
  logic                         rst_n;

  logic [`BCP_LINKS_DATA_W-1:0] s_link_data;
  logic [   `BCP_NUM_LINKS-1:0] s_link_valid;
  logic [   `BCP_NUM_LINKS-1:0] s_link_sof;

  logic [                639:0] s_strip_data;
  logic [                  9:0] s_strip_valid;
  logic [                  9:0] s_strip_sof;

  logic [                127:0] s_side_data;
  logic [                  1:0] s_side_valid;
  logic [                  1:0] s_side_sof;

  // what the side inputs of the design see, which a chain of chips takes from another design
  logic [                127:0] side_port_data;
  logic [                  1:0] side_port_valid;
  logic [                  1:0] side_port_sof;

  logic                         s_timing_valid;
  logic                         s_timing_bcr;
  logic                         s_timing_ecr;
  logic                         s_timing_accept;

  logic [      `BCP_WORD_W-1:0] m_result_data;
  logic                         m_result_valid;
  logic                         m_result_sof;

  logic [      `BCP_WORD_W-1:0] m_jet_data;
  logic                         m_jet_valid;
  logic                         m_jet_sof;

  logic [      `BCP_WORD_W-1:0] m_side_data;
  logic                         m_side_valid;
  logic                         m_side_sof;

  logic [      `BCP_WORD_W-1:0] m_readout_tdata;
  logic                         m_readout_tvalid;
  logic                         m_readout_tready;
  logic                         m_readout_tlast;
  logic                         readout_busy;

  logic [ `BCP_AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                         s_axil_awvalid;
  logic                         s_axil_awready;
  logic [  `BCP_REG_DATA_W-1:0] s_axil_wdata;
  logic [                  3:0] s_axil_wstrb;
  logic                         s_axil_wvalid;
  logic                         s_axil_wready;
  logic [                  1:0] s_axil_bresp;
  logic                         s_axil_bvalid;
  logic                         s_axil_bready;
  logic [ `BCP_AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                         s_axil_arvalid;
  logic                         s_axil_arready;
  logic [  `BCP_REG_DATA_W-1:0] s_axil_rdata;
  logic [                  1:0] s_axil_rresp;
  logic                         s_axil_rvalid;
  logic                         s_axil_rready;

  logic                         irq;
endinterface
