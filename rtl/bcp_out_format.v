`include "bcp_defines.vh"

module bcp_out_format (
    input  wire                             clk,
    input  wire                             rst_n,

    input  wire                             s_valid,
    input  wire [`BCP_OBJECTS_W-1:0]        s_objects,
    input  wire [`BCP_MULTS_W-1:0]          s_mults,
    input  wire                             s_overflow,
    input  wire [`BCP_BUNCH_W-1:0]          s_bunch,
    input  wire [`BCP_SEQ_W-1:0]            s_seq,
    input  wire                             s_token,
    input  wire [`BCP_NUM_LINKS-1:0]        s_zeroed,

    output wire [`BCP_WORD_W-1:0]           m_result_data,
    output wire                             m_result_valid,
    output wire                             m_result_sof,
    output wire [`BCP_SEQ_W-1:0]            m_result_seq,
    output wire                             commit_done
);

endmodule
