`include "bcp_defines.vh"

module bcp_control (
    input  wire                                     clk,
    input  wire                                     rst_n,

    input  wire [`BCP_AXIL_ADDR_W-1:0]              s_axil_awaddr,
    input  wire                                     s_axil_awvalid,
    output wire                                     s_axil_awready,
    input  wire [`BCP_REG_DATA_W-1:0]               s_axil_wdata,
    input  wire [3:0]                               s_axil_wstrb,
    input  wire                                     s_axil_wvalid,
    output wire                                     s_axil_wready,
    output wire [1:0]                               s_axil_bresp,
    output wire                                     s_axil_bvalid,
    input  wire                                     s_axil_bready,
    input  wire [`BCP_AXIL_ADDR_W-1:0]              s_axil_araddr,
    input  wire                                     s_axil_arvalid,
    output wire                                     s_axil_arready,
    output wire [`BCP_REG_DATA_W-1:0]               s_axil_rdata,
    output wire [1:0]                               s_axil_rresp,
    output wire                                     s_axil_rvalid,
    input  wire                                     s_axil_rready,

    input  wire                                     s_timing_valid,
    input  wire                                     s_timing_bcr,
    input  wire                                     s_timing_ecr,
    input  wire                                     s_timing_accept,

    output wire [`BCP_REG_ADDR_W-1:0]               m_reg_addr,
    output wire [`BCP_REG_DATA_W-1:0]               m_reg_wdata,
    output wire                                     m_reg_write,
    output wire                                     m_reg_read,
    output wire [`BCP_RB_UNITS-1:0]                 m_reg_sel,
    input  wire [`BCP_RB_UNITS*`BCP_REG_DATA_W-1:0] s_reg_rdata,
    input  wire [`BCP_RB_UNITS-1:0]                 s_reg_ack,
    input  wire [`BCP_RB_UNITS-1:0]                 s_reg_err,

    output wire                                     m_xing_valid,
    output wire [`BCP_BUNCH_W-1:0]                  m_xing_bunch,
    output wire [`BCP_SEQ_W-1:0]                    m_xing_seq,
    output wire                                     m_xing_accept,
    output wire [`BCP_EVENT_W-1:0]                  m_xing_event,
    output wire                                     m_xing_commit,
    output wire                                     m_timing_resync,
    output wire [`BCP_NUM_LINKS-1:0]                m_link_resync,
    output wire                                     m_commit_armed,
    output wire                                     m_commit_pending,
    input  wire                                     s_commit_done,

    input  wire [`BCP_NUM_LINKS-1:0]                s_rx_locked,
    input  wire [`BCP_NUM_LINKS-1:0]                s_rx_error,
    input  wire [`BCP_NUM_LINKS-1:0]                s_align_error,
    input  wire [1:0]                               s_readout_error,
    input  wire                                     s_readout_busy,
    output wire                                     irq
);

endmodule
