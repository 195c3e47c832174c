`include "bcp_defines.vh"

module bcp_decision_sva (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           s_valid,
    input logic [                         `BCP_COL_W-1:0] s_col,
    input logic                                           s_token,
    input logic [        `BCP_WIN_PER_COL*`BCP_ROI_W-1:0] s_roi_core,
    input logic                                           commit_pending,
    input logic                                           load_done,
    input logic                                           m_valid,
    input logic [                         `BCP_COL_W-1:0] m_col,
    input logic [                        `BCP_HITS_W-1:0] m_hits,
    input logic [        `BCP_WIN_PER_COL*`BCP_ROI_W-1:0] m_roi,
    input logic [                   `BCP_WIN_PER_COL-1:0] m_local_max,
    input logic [                   `BCP_WIN_PER_COL-1:0] m_sat,
    input logic [                   `BCP_WIN_PER_COL-1:0] m_link_err,
    input logic [                  `BCP_ZEROED_ALL_W-1:0] m_zeroed,
    input logic [                 `BCP_SHAPE_CODES_W-1:0] s_concentration,
    input logic [                 `BCP_SHAPE_CODES_W-1:0] s_width,
    input logic [                 `BCP_SHAPE_CODES_W-1:0] s_had_fraction,
    input logic [                   `BCP_WIN_PER_COL-1:0] s_strip_sat,
    input logic [                   `BCP_WIN_PER_COL-1:0] s_strip_link_err,
    input logic [               `BCP_NUM_STRIP_LINKS-1:0] s_strip_zeroed,
    input logic [                     `BCP_THR_ROW_W-1:0] head_row,
    input logic [               `BCP_SHAPE_ENABLES_W-1:0] shape_enable,
    input logic [`BCP_NUM_SETS-`BCP_NUM_EM_ONLY_SETS-1:0] tau_mode,
    input logic                                           s_reg_sel,
    input logic                                           s_reg_read,
    input logic                                           s_reg_write,
    input logic [                    `BCP_REG_DATA_W-1:0] m_reg_rdata,
    input logic                                           m_reg_ack,
    input logic                                           m_reg_err
);

  default clocking cb @(posedge clk);
  endclocking
  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too
  default disable iff (!$sampled(
      rst_n
  ));

  logic [`BCP_WIN_PER_COL-1:0] hit_any;

  always_comb begin
    for (int p = 0; p < `BCP_WIN_PER_COL; p++) hit_any[p] = |m_hits[16*p+:16];
  end

  // column sequencing of the input
  a_in_column_run :
  assert property (s_valid && s_col != 3'd7 |=> s_valid && s_col == $past(s_col) + 3'd1);

  a_in_column_start :
  assert property (s_valid && !$past(s_valid) |-> s_col == 3'd0);

  a_in_crossing_end :
  assert property (s_valid && s_col == 3'd7 |=> !s_valid);

  // valid framing, two cycles of delay and three stages
  a_latency :
  assert property (s_valid |-> ##5 (m_valid && m_col == $past(s_col, 5)));

  a_no_stray_valid :
  assert property (!s_valid |-> ##5 !m_valid);

  // the object's RoI field is the corrected core of its column, not the raw one
  a_roi_from_core :
  assert property (s_valid |-> ##5 m_roi == $past(s_roi_core, 5));

  // no two maxima in each other's 3x3 neighborhood, and so one per 2x2 group
  a_max_apart_in_column :
  assert property (m_valid |-> (m_local_max & (m_local_max >> 1)) == '0);

  a_max_apart_across_columns :
  assert property (m_valid && m_col != 3'd0 && $past(
      m_valid
  ) |-> (m_local_max & ($past(
      m_local_max
  ) | ($past(
      m_local_max
  ) << 1) | ($past(
      m_local_max
  ) >> 1))) == '0);

  a_hits_need_max :
  assert property (m_valid |-> (hit_any & ~m_local_max) == '0);

  // shape tests of the column in stage 3, failures of enabled tests on em-mode sets
  localparam int SET_W = `BCP_THR_SET_W;
  localparam int MIN_CONC_LSB = `BCP_CLUSTER_THR_W + 3 * `BCP_ISO_THR_W;

  logic [`BCP_HITS_W-1:0] shape_fail;
  logic [`BCP_HITS_W-1:0] shape_fail_q;
  logic [`BCP_WIN_PER_COL-1:0] strip_err_q;
  logic [`BCP_NUM_STRIP_LINKS-1:0] strip_zeroed_q;

  always_comb begin
    for (int p = 0; p < `BCP_WIN_PER_COL; p++)
    for (int k = 0; k < `BCP_NUM_SETS; k++) begin
      logic [7:0] min_conc, max_width, max_had_fraction;
      logic [2:0] enable;
      logic em_mode;
      min_conc = head_row[SET_W*k+MIN_CONC_LSB+:8];
      max_width = head_row[SET_W*k+MIN_CONC_LSB+8+:8];
      max_had_fraction = head_row[SET_W*k+MIN_CONC_LSB+16+:8];
      enable = shape_enable[3*k+:3];
      em_mode = k < `BCP_NUM_EM_ONLY_SETS || !tau_mode[k-`BCP_NUM_EM_ONLY_SETS];
      shape_fail[16*p+k] = em_mode && !s_strip_sat[p]
          && ((enable[0] && s_concentration[8*p+:8] < min_conc)
           || (enable[1] && s_width[8*p+:8] > max_width)
           || (enable[2] && s_had_fraction[8*p+:8] > max_had_fraction));
    end
  end

  always_ff @(posedge clk) begin
    shape_fail_q   <= shape_fail;
    strip_err_q    <= s_strip_link_err;
    strip_zeroed_q <= s_strip_zeroed;
  end

  logic [`BCP_HITS_W-1:0] tower_sat_hits;

  always_comb begin
    for (int p = 0; p < `BCP_WIN_PER_COL; p++) tower_sat_hits[16*p+:16] = {16{m_sat[p]}};
  end

  // a hit on an em-mode set passed every enabled shape test, or a strip or tower saturated
  a_shape_gate :
  assert property (m_valid |-> (m_hits & shape_fail_q & ~tower_sat_hits) == '0);

  // strip link errors are ORed into the window flag, the strip mask rides above the tower mask
  a_strip_link_err :
  assert property (m_valid |-> (strip_err_q & ~m_link_err) == '0);

  a_strip_zeroed :
  assert property (m_valid |-> m_zeroed[`BCP_ZEROED_ALL_W-1:`BCP_NUM_LINKS] == strip_zeroed_q);

  // the pending rows must be complete when the token arrives
  a_commit_loaded :
  assert property (s_valid && s_col == 3'd0 && s_token && commit_pending |-> load_done);

  // register bus
  a_ack_in_time :
  assert property (s_reg_sel && (s_reg_read || s_reg_write) |-> ##[1:8] m_reg_ack);

  a_ack_pulse :
  assert property (m_reg_ack |=> !m_reg_ack);

  a_rdata_idle_zero :
  assert property (!m_reg_ack |-> m_reg_rdata == '0);

  a_err_with_ack :
  assert property (m_reg_err |-> m_reg_ack);

endmodule

bind bcp_decision bcp_decision_sva u_decision_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_valid         (s_valid),
    .s_col           (s_col),
    .s_token         (s_token),
    .s_roi_core      (s_roi_core),
    .commit_pending  (commit_pending),
    .load_done       (load_done),
    .m_valid         (m_valid),
    .m_col           (m_col),
    .m_hits          (m_hits),
    .m_roi           (m_roi),
    .m_local_max     (m_local_max),
    .m_sat           (m_sat),
    .m_link_err      (m_link_err),
    .m_zeroed        (m_zeroed),
    .s_concentration (s_concentration),
    .s_width         (s_width),
    .s_had_fraction  (s_had_fraction),
    .s_strip_sat     (s_strip_sat),
    .s_strip_link_err(s_strip_link_err),
    .s_strip_zeroed  (s_strip_zeroed),
    .head_row        (head_row),
    .shape_enable    (active_shape_enable_reg),
    .tau_mode        (active_mode_reg),
    .s_reg_sel       (s_reg_sel),
    .s_reg_read      (s_reg_read),
    .s_reg_write     (s_reg_write),
    .m_reg_rdata     (m_reg_rdata),
    .m_reg_ack       (m_reg_ack),
    .m_reg_err       (m_reg_err)
);
