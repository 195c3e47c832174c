`include "bcp_defines.vh"

module bcp_tower_map (
    input  wire                             clk,
    input  wire                             rst_n,

    input  wire                             s_valid,
    input  wire [`BCP_WORD_INDEX_W-1:0]     s_index,
    input  wire [`BCP_LINKS_DATA_W-1:0]     s_data,
    input  wire [`BCP_BUNCH_W-1:0]          s_bunch,
    input  wire [`BCP_SEQ_W-1:0]            s_seq,
    input  wire                             s_token,
    input  wire [`BCP_LSTS_W-1:0]           s_status,

    output wire                             m_row_valid,
    output wire [`BCP_NUM_LINKS-1:0]        m_row_zeroed,
    output wire [`BCP_NUM_SLOTS-1:0]        m_row_enable,
    output wire [`BCP_MAP_VERSION_W-1:0]    m_row_map_version,

    output wire                             m_image_valid,
    output wire [`BCP_IMAGE_W-1:0]          m_image_towers,
    output wire [`BCP_NUM_POS-1:0]          m_image_link_err,
    output wire [`BCP_BUNCH_W-1:0]          m_image_bunch,
    output wire [`BCP_SEQ_W-1:0]            m_image_seq,
    output wire                             m_image_token,
    output wire [`BCP_NUM_LINKS-1:0]        m_image_zeroed,

    input  wire [`BCP_REG_ADDR_W-1:0]       s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0]       s_reg_wdata,
    input  wire                             s_reg_write,
    input  wire                             s_reg_read,
    input  wire                             s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0]       m_reg_rdata,
    output wire                             m_reg_ack,
    output wire                             m_reg_err
);

endmodule
