`include "bcp_defines.vh"

module bcp_sum_engine (
    input  wire                             clk,
    input  wire                             rst_n,

    input  wire                             s_image_valid,
    input  wire [`BCP_IMAGE_W-1:0]          s_image_towers,
    input  wire [`BCP_NUM_POS-1:0]          s_image_link_err,
    input  wire [`BCP_BUNCH_W-1:0]          s_image_bunch,
    input  wire [`BCP_SEQ_W-1:0]            s_image_seq,
    input  wire                             s_image_token,
    input  wire [`BCP_NUM_LINKS-1:0]        s_image_zeroed,

    output wire                             m_valid,
    output wire [`BCP_COL_W-1:0]            m_col,
    output wire [`BCP_EM_PAIRS_W-1:0]       m_em_pairs,
    output wire [`BCP_HAD_CORES_W-1:0]      m_had_core,
    output wire [`BCP_RINGS_W-1:0]          m_em_ring,
    output wire [`BCP_RINGS_W-1:0]          m_had_ring,
    output wire [`BCP_ROI_COL_W-1:0]        m_roi_prev,
    output wire [`BCP_ROI_COL_W-1:0]        m_roi_cur,
    output wire [`BCP_ROI_COL_W-1:0]        m_roi_next,
    output wire [`BCP_WIN_PER_COL-1:0]      m_sat,
    output wire [`BCP_WIN_PER_COL-1:0]      m_link_err,
    output wire [`BCP_BUNCH_W-1:0]          m_bunch,
    output wire [`BCP_SEQ_W-1:0]            m_seq,
    output wire                             m_token,
    output wire [`BCP_NUM_LINKS-1:0]        m_zeroed
);

endmodule
