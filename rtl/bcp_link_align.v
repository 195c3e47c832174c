`include "bcp_defines.vh"

module bcp_link_align (
    input  wire                                  clk,
    input  wire                                  rst_n,

    input  wire [`BCP_NUM_LINKS-1:0]             s_rx_valid,
    input  wire [`BCP_LINKS_DATA_W-1:0]          s_rx_data,
    input  wire [`BCP_NUM_LINKS-1:0]             s_rx_first,
    input  wire [`BCP_NUM_LINKS-1:0]             s_rx_last,
    input  wire [`BCP_NUM_LINKS*`BCP_BUNCH_W-1:0] s_rx_tag,
    input  wire [`BCP_NUM_LINKS-1:0]             s_rx_crc_ok,
    input  wire [`BCP_NUM_LINKS-1:0]             s_rx_bcn_ok,
    input  wire [`BCP_NUM_LINKS-1:0]             s_rx_abort,
    input  wire [`BCP_NUM_LINKS-1:0]             s_rx_locked,
    input  wire [`BCP_NUM_LINKS-1:0]             s_rx_lock_lost,

    input  wire                                  s_xing_valid,
    input  wire [`BCP_BUNCH_W-1:0]               s_xing_bunch,
    input  wire [`BCP_SEQ_W-1:0]                 s_xing_seq,
    input  wire                                  s_xing_commit,
    input  wire                                  timing_resync,

    output wire                                  m_valid,
    output wire [`BCP_WORD_INDEX_W-1:0]          m_index,
    output wire [`BCP_LINKS_DATA_W-1:0]          m_data,
    output wire [`BCP_BUNCH_W-1:0]               m_bunch,
    output wire [`BCP_SEQ_W-1:0]                 m_seq,
    output wire                                  m_token,
    output wire [`BCP_LSTS_W-1:0]                m_status,
    output wire [`BCP_NUM_LINKS-1:0]             error,

    input  wire [`BCP_REG_ADDR_W-1:0]            s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0]            s_reg_wdata,
    input  wire                                  s_reg_write,
    input  wire                                  s_reg_read,
    input  wire                                  s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0]            m_reg_rdata,
    output wire                                  m_reg_ack,
    output wire                                  m_reg_err
);

endmodule
