`include "bcp_defines.vh"

module bcp_readout_pipe (
    input  wire                              clk,
    input  wire                              rst_n,

    input  wire                              s_xing_valid,
    input  wire [`BCP_BUNCH_W-1:0]           s_xing_bunch,
    input  wire [`BCP_SEQ_W-1:0]             s_xing_seq,
    input  wire                              s_xing_accept,
    input  wire [`BCP_EVENT_W-1:0]           s_xing_event,
    input  wire                              s_xing_commit,

    input  wire                              s_aligned_valid,
    input  wire [`BCP_WORD_INDEX_W-1:0]      s_aligned_index,
    input  wire [`BCP_LINKS_DATA_W-1:0]      s_aligned_data,
    input  wire [`BCP_BUNCH_W-1:0]           s_aligned_bunch,
    input  wire [`BCP_SEQ_W-1:0]             s_aligned_seq,
    input  wire [`BCP_LSTS_W-1:0]            s_aligned_status,

    input  wire                              s_row_valid,
    input  wire [`BCP_NUM_LINKS-1:0]         s_row_zeroed,
    input  wire [`BCP_NUM_SLOTS-1:0]         s_row_enable,
    input  wire [`BCP_MAP_VERSION_W-1:0]     s_row_map_version,

    input  wire [`BCP_WORD_W-1:0]            s_result_data,
    input  wire                              s_result_valid,
    input  wire                              s_result_sof,
    input  wire [`BCP_SEQ_W-1:0]             s_result_seq,

    output wire                              m_acc_valid,
    output wire [`BCP_EVENT_W-1:0]           m_acc_event,
    output wire [`BCP_BUNCH_W-1:0]           m_acc_bunch,
    output wire [`BCP_SLICE_CNT_W-1:0]       m_acc_ntower,
    output wire [`BCP_SLICE_CNT_W-1:0]       m_acc_nresult,
    input  wire                              s_acc_resp_valid,
    input  wire [`BCP_EVQ_W-1:0]             s_acc_resp_slot,
    input  wire                              s_acc_resp_keep,

    output wire                              m_tcopy_valid,
    output wire [`BCP_EVQ_W-1:0]             m_tcopy_slot,
    output wire [`BCP_SLICE_CNT_W-1:0]       m_tcopy_index,
    output wire                              m_tcopy_empty,
    output wire [`BCP_SLICE_BITS-1:0]        m_tcopy_data,
    output wire                              m_rcopy_valid,
    output wire [`BCP_EVQ_W-1:0]             m_rcopy_slot,
    output wire [`BCP_SLICE_CNT_W-1:0]       m_rcopy_index,
    output wire                              m_rcopy_empty,
    output wire [`BCP_ROW_BITS-1:0]          m_rcopy_data,
    output wire [`BCP_SLICE_CNT_W-1:0]       m_cfg_ntower_active,
    output wire [`BCP_SLICE_CNT_W-1:0]       m_cfg_nresult_active,
    output wire [`BCP_SLICE_CNT_W-1:0]       m_cfg_ntower_shadow,
    output wire [`BCP_SLICE_CNT_W-1:0]       m_cfg_nresult_shadow,

    input  wire [`BCP_REG_ADDR_W-1:0]        s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0]        s_reg_wdata,
    input  wire                              s_reg_write,
    input  wire                              s_reg_read,
    input  wire                              s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0]        m_reg_rdata,
    output wire                              m_reg_ack,
    output wire                              m_reg_err
);

endmodule
