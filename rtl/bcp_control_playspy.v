`include "bcp_defines.vh"

module bcp_control_playspy (
    input wire clk,
    input wire rst_n,

    input wire                         s_xing_valid,
    input wire [     `BCP_BUNCH_W-1:0] s_xing_bunch,
    input wire [       `BCP_SEQ_W-1:0] s_xing_seq,
    input wire [`BCP_SIDE_DELAY_W-1:0] s_xing_side_delay,
    input wire                         s_xing_side_drop,
    input wire [`BCP_SIDE_DELAY_W-1:0] s_side_delay_shadow,

    input wire                  s_release,
    input wire [`BCP_SEQ_W-1:0] s_release_seq,

    input wire                               s_aligned_valid,
    input wire [      `BCP_WORD_INDEX_W-1:0] s_aligned_index,
    input wire [      `BCP_LINKS_DATA_W-1:0] s_aligned_data,
    input wire [           `BCP_BUNCH_W-1:0] s_aligned_bunch,
    input wire [        `BCP_ALL_LSTS_W-1:0] s_aligned_status,
    input wire [`BCP_STRIP_LINKS_DATA_W-1:0] s_aligned_strip_data,

    input wire                            s_row_valid,
    input wire [      `BCP_NUM_LINKS-1:0] s_row_zeroed,
    input wire [  `BCP_MAP_VERSION_W-1:0] s_row_map_version,
    input wire                            s_strip_row_valid,
    input wire [`BCP_NUM_STRIP_LINKS-1:0] s_strip_row_zeroed,
    input wire [  `BCP_MAP_VERSION_W-1:0] s_strip_row_map_version,

    input wire [     `BCP_SIDE_DELAY_W-1:0] s_side_delay,
    input wire                              s_side_aligned_valid,
    input wire [     `BCP_WORD_INDEX_W-1:0] s_side_aligned_index,
    input wire [`BCP_SIDE_LINKS_DATA_W-1:0] s_side_aligned_data,
    input wire [      `BCP_SIDE_LSTS_W-1:0] s_side_aligned_status,
    input wire [          `BCP_BUNCH_W-1:0] s_side_aligned_bunch,
    input wire [            `BCP_SEQ_W-1:0] s_side_aligned_seq,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err,

    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_select,
    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_valid,
    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_sof,
    output wire [`BCP_NUM_RX_LINKS*`BCP_WORD_W-1:0] m_play_data,
    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_resync
);

  // spy registers at 0x100 to 0x1FF and spy buffers from 0xA000, the rest is playback, in
  // every region
  wire                       spy_space;
  wire [`BCP_REG_DATA_W-1:0] play_rdata;
  wire                       play_ack;
  wire                       play_err;
  wire [`BCP_REG_DATA_W-1:0] spy_rdata;
  wire                       spy_ack;
  wire                       spy_err;

  assign spy_space = (s_reg_addr[13:6] == 8'd1) || (s_reg_addr[13:11] >= 3'd5);

  bcp_control_play u_play (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_xing_valid       (s_xing_valid),
      .s_xing_bunch       (s_xing_bunch),
      .s_xing_side_delay  (s_xing_side_delay),
      .s_xing_side_drop   (s_xing_side_drop),
      .s_side_delay_shadow(s_side_delay_shadow),
      .s_reg_addr         (s_reg_addr),
      .s_reg_wdata        (s_reg_wdata),
      .s_reg_write        (s_reg_write),
      .s_reg_read         (s_reg_read),
      .s_reg_sel          (s_reg_sel && !spy_space),
      .m_reg_rdata        (play_rdata),
      .m_reg_ack          (play_ack),
      .m_reg_err          (play_err),
      .m_play_select      (m_play_select),
      .m_play_valid       (m_play_valid),
      .m_play_sof         (m_play_sof),
      .m_play_data        (m_play_data),
      .m_play_resync      (m_play_resync)
  );

  bcp_control_spy u_spy (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_xing_valid           (s_xing_valid),
      .s_xing_bunch           (s_xing_bunch),
      .s_xing_seq             (s_xing_seq),
      .s_release              (s_release),
      .s_release_seq          (s_release_seq),
      .s_aligned_valid        (s_aligned_valid),
      .s_aligned_index        (s_aligned_index),
      .s_aligned_data         (s_aligned_data),
      .s_aligned_bunch        (s_aligned_bunch),
      .s_aligned_status       (s_aligned_status),
      .s_aligned_strip_data   (s_aligned_strip_data),
      .s_row_valid            (s_row_valid),
      .s_row_zeroed           (s_row_zeroed),
      .s_row_map_version      (s_row_map_version),
      .s_strip_row_valid      (s_strip_row_valid),
      .s_strip_row_zeroed     (s_strip_row_zeroed),
      .s_strip_row_map_version(s_strip_row_map_version),
      .s_side_delay           (s_side_delay),
      .s_side_aligned_valid   (s_side_aligned_valid),
      .s_side_aligned_index   (s_side_aligned_index),
      .s_side_aligned_data    (s_side_aligned_data),
      .s_side_aligned_status  (s_side_aligned_status),
      .s_side_aligned_bunch   (s_side_aligned_bunch),
      .s_side_aligned_seq     (s_side_aligned_seq),
      .s_reg_addr             (s_reg_addr),
      .s_reg_wdata            (s_reg_wdata),
      .s_reg_write            (s_reg_write),
      .s_reg_read             (s_reg_read),
      .s_reg_sel              (s_reg_sel && spy_space),
      .m_reg_rdata            (spy_rdata),
      .m_reg_ack              (spy_ack),
      .m_reg_err              (spy_err)
  );

  bcp_reg_merge #(
      .PORTS(2)
  ) u_merge (
      .s_rdata({spy_rdata, play_rdata}),
      .s_ack  ({spy_ack, play_ack}),
      .s_err  ({spy_err, play_err}),
      .m_rdata(m_reg_rdata),
      .m_ack  (m_reg_ack),
      .m_err  (m_reg_err)
  );

endmodule
