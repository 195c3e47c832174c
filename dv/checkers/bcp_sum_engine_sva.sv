`include "bcp_defines.vh"

module bcp_sum_engine_sva (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   s_image_valid,
    input logic [               `BCP_IMAGE_W-1:0] s_image_towers,
    input logic [               `BCP_IMAGE_W-1:0] s_image_raw,
    input logic                                   m_valid,
    input logic [                 `BCP_COL_W-1:0] m_col,
    input logic [             `BCP_ROI_COL_W-1:0] m_roi_prev,
    input logic [             `BCP_ROI_COL_W-1:0] m_roi_cur,
    input logic [             `BCP_ROI_COL_W-1:0] m_roi_next,
    input logic [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] m_roi_core,
    input logic [               `BCP_BUNCH_W-1:0] m_bunch,
    input logic [                 `BCP_SEQ_W-1:0] m_seq,
    input logic                                   m_token,
    input logic [             `BCP_NUM_LINKS-1:0] m_zeroed
);

  default clocking cb @(posedge clk);
  endclocking
  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too
  default disable iff (!$sampled(
      rst_n
  ));

  // images come at most once a crossing
  a_image_spacing :
  assert property (s_image_valid |=> !s_image_valid [* 9]);

  // column c five plus c cycles after the image
  a_first_column :
  assert property (s_image_valid |-> ##5 (m_valid && m_col == 3'd0));

  a_column_run :
  assert property (m_valid && m_col != 3'd7 |=> m_valid && m_col == $past(m_col) + 3'd1);

  a_column_start :
  assert property (m_valid && !$past(m_valid) |-> m_col == 3'd0);

  a_crossing_end :
  assert property (m_valid && m_col == 3'd7 |=> !m_valid);

  // the roi window slides by one column per output
  a_roi_slide :
  assert property (m_valid && m_col != 3'd0 |-> m_roi_prev == $past(
      m_roi_cur
  ) && m_roi_cur == $past(
      m_roi_next
  ));

  // corrected cores of the window rows against the raw cores of the same column. the
  // subtraction only lowers towers, so a corrected core never exceeds the raw one, and equal
  // images give equal cores
  localparam int ROIW = `BCP_ROI_W;
  localparam int WINS = `BCP_WIN_PER_COL;

  logic [WINS*ROIW-1:0] raw_core;
  logic                 core_above_raw;

  always_comb begin
    raw_core = m_roi_cur[ROIW+:WINS*ROIW];
    core_above_raw = 1'b0;
    for (int p = 0; p < WINS; p++)
    if (m_roi_core[p*ROIW+:ROIW] > raw_core[p*ROIW+:ROIW]) core_above_raw = 1'b1;
  end

  a_core_below_raw :
  assert property (m_valid |-> !core_above_raw);

  a_core_equal_images :
  assert property (s_image_valid && s_image_towers == s_image_raw |-> ##5
      (m_roi_core == raw_core) [* 8]);

  a_tags_stable :
  assert property (m_valid && m_col != 3'd0 |-> $stable(
      m_bunch
  ) && $stable(
      m_seq
  ) && $stable(
      m_token
  ) && $stable(
      m_zeroed
  ));

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_valid);

endmodule

bind bcp_sum_engine bcp_sum_engine_sva u_sum_engine_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_image_valid (s_image_valid),
    .s_image_towers(s_image_towers),
    .s_image_raw   (s_image_raw),
    .m_valid       (m_valid),
    .m_col         (m_col),
    .m_roi_prev    (m_roi_prev),
    .m_roi_cur     (m_roi_cur),
    .m_roi_next    (m_roi_next),
    .m_roi_core    (m_roi_core),
    .m_bunch       (m_bunch),
    .m_seq         (m_seq),
    .m_token       (m_token),
    .m_zeroed      (m_zeroed)
);
