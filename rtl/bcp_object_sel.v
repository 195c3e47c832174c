`include "bcp_defines.vh"

module bcp_object_sel (
    input  wire                                    clk,
    input  wire                                    rst_n,

    input  wire                                    s_valid,
    input  wire [`BCP_COL_W-1:0]                   s_col,
    input  wire [`BCP_HITS_W-1:0]                  s_hits,
    input  wire [`BCP_WIN_PER_COL-1:0]             s_tau,
    input  wire [`BCP_WIN_PER_COL*`BCP_ET_W-1:0]   s_em_et,
    input  wire [`BCP_WIN_PER_COL*`BCP_ET_W-1:0]   s_tau_et,
    input  wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0]  s_roi,
    input  wire [`BCP_WIN_PER_COL-1:0]             s_local_max,
    input  wire [`BCP_WIN_PER_COL-1:0]             s_sat,
    input  wire [`BCP_WIN_PER_COL-1:0]             s_link_err,
    input  wire [`BCP_BUNCH_W-1:0]                 s_bunch,
    input  wire [`BCP_SEQ_W-1:0]                   s_seq,
    input  wire                                    s_token,
    input  wire [`BCP_NUM_LINKS-1:0]               s_zeroed,

    output wire                                    m_valid,
    output wire [`BCP_OBJECTS_W-1:0]               m_objects,
    output wire [`BCP_MULTS_W-1:0]                 m_mults,
    output wire                                    m_overflow,
    output wire [`BCP_BUNCH_W-1:0]                 m_bunch,
    output wire [`BCP_SEQ_W-1:0]                   m_seq,
    output wire                                    m_token,
    output wire [`BCP_NUM_LINKS-1:0]               m_zeroed
);

endmodule
