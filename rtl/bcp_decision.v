`include "bcp_defines.vh"

module bcp_decision (
    input  wire                                    clk,
    input  wire                                    rst_n,

    input  wire                                    s_valid,
    input  wire [`BCP_COL_W-1:0]                   s_col,
    input  wire [`BCP_EM_PAIRS_W-1:0]              s_em_pairs,
    input  wire [`BCP_HAD_CORES_W-1:0]             s_had_core,
    input  wire [`BCP_RINGS_W-1:0]                 s_em_ring,
    input  wire [`BCP_RINGS_W-1:0]                 s_had_ring,
    input  wire [`BCP_ROI_COL_W-1:0]               s_roi_prev,
    input  wire [`BCP_ROI_COL_W-1:0]               s_roi_cur,
    input  wire [`BCP_ROI_COL_W-1:0]               s_roi_next,
    input  wire [`BCP_WIN_PER_COL-1:0]             s_sat,
    input  wire [`BCP_WIN_PER_COL-1:0]             s_link_err,
    input  wire [`BCP_BUNCH_W-1:0]                 s_bunch,
    input  wire [`BCP_SEQ_W-1:0]                   s_seq,
    input  wire                                    s_token,
    input  wire [`BCP_NUM_LINKS-1:0]               s_zeroed,
    input  wire                                    commit_pending,

    output wire                                    m_valid,
    output wire [`BCP_COL_W-1:0]                   m_col,
    output wire [`BCP_HITS_W-1:0]                  m_hits,
    output wire [`BCP_WIN_PER_COL-1:0]             m_tau,
    output wire [`BCP_WIN_PER_COL*`BCP_ET_W-1:0]   m_em_et,
    output wire [`BCP_WIN_PER_COL*`BCP_ET_W-1:0]   m_tau_et,
    output wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0]  m_roi,
    output wire [`BCP_WIN_PER_COL-1:0]             m_local_max,
    output wire [`BCP_WIN_PER_COL-1:0]             m_sat,
    output wire [`BCP_WIN_PER_COL-1:0]             m_link_err,
    output wire [`BCP_BUNCH_W-1:0]                 m_bunch,
    output wire [`BCP_SEQ_W-1:0]                   m_seq,
    output wire                                    m_token,
    output wire [`BCP_NUM_LINKS-1:0]               m_zeroed,

    input  wire [`BCP_REG_ADDR_W-1:0]              s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0]              s_reg_wdata,
    input  wire                                    s_reg_write,
    input  wire                                    s_reg_read,
    input  wire                                    s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0]              m_reg_rdata,
    output wire                                    m_reg_ack,
    output wire                                    m_reg_err
);

endmodule
