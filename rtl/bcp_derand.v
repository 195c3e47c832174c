`include "bcp_defines.vh"

module bcp_derand (
    input  wire                              clk,
    input  wire                              rst_n,

    input  wire                              s_acc_valid,
    input  wire [`BCP_EVENT_W-1:0]           s_acc_event,
    input  wire [`BCP_BUNCH_W-1:0]           s_acc_bunch,
    input  wire [`BCP_SLICE_CNT_W-1:0]       s_acc_ntower,
    input  wire [`BCP_SLICE_CNT_W-1:0]       s_acc_nresult,
    output wire                              m_acc_resp_valid,
    output wire [`BCP_EVQ_W-1:0]             m_acc_resp_slot,
    output wire                              m_acc_resp_keep,

    input  wire                              s_tcopy_valid,
    input  wire [`BCP_EVQ_W-1:0]             s_tcopy_slot,
    input  wire [`BCP_SLICE_CNT_W-1:0]       s_tcopy_index,
    input  wire                              s_tcopy_empty,
    input  wire [`BCP_SLICE_BITS-1:0]        s_tcopy_data,
    input  wire                              s_rcopy_valid,
    input  wire [`BCP_EVQ_W-1:0]             s_rcopy_slot,
    input  wire [`BCP_SLICE_CNT_W-1:0]       s_rcopy_index,
    input  wire                              s_rcopy_empty,
    input  wire [`BCP_ROW_BITS-1:0]          s_rcopy_data,
    input  wire [`BCP_SLICE_CNT_W-1:0]       s_cfg_ntower_active,
    input  wire [`BCP_SLICE_CNT_W-1:0]       s_cfg_nresult_active,
    input  wire [`BCP_SLICE_CNT_W-1:0]       s_cfg_ntower_shadow,
    input  wire [`BCP_SLICE_CNT_W-1:0]       s_cfg_nresult_shadow,
    input  wire                              commit_armed,

    output wire [`BCP_WORD_W-1:0]            m_axis_tdata,
    output wire                              m_axis_tvalid,
    input  wire                              m_axis_tready,
    output wire                              m_axis_tlast,
    output wire                              busy,
    output wire [1:0]                        error,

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
