`include "bcp_defines.vh"

module bcp_link_rx #(
    parameter LINK = 0
) (
    input  wire                         clk,
    input  wire                         rst_n,

    input  wire [`BCP_WORD_W-1:0]       s_link_data,
    input  wire                         s_link_valid,
    input  wire                         s_link_sof,
    input  wire                         resync,

    output wire                         m_valid,
    output wire [`BCP_WORD_W-1:0]       m_data,
    output wire                         m_first,
    output wire                         m_last,
    output wire [`BCP_BUNCH_W-1:0]      m_tag,
    output wire                         m_crc_ok,
    output wire                         m_bcn_ok,
    output wire                         m_abort,
    output wire                         locked,
    output wire                         lock_lost,
    output wire                         error,

    input  wire [`BCP_REG_ADDR_W-1:0]   s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0]   s_reg_wdata,
    input  wire                         s_reg_write,
    input  wire                         s_reg_read,
    input  wire                         s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0]   m_reg_rdata,
    output wire                         m_reg_ack,
    output wire                         m_reg_err
);

endmodule
