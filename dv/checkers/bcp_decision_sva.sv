`include "bcp_defines.vh"

module bcp_decision_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_valid,
    input logic [      `BCP_COL_W-1:0] s_col,
    input logic                        s_token,
    input logic                        commit_pending,
    input logic                        load_done,
    input logic                        m_valid,
    input logic [      `BCP_COL_W-1:0] m_col,
    input logic [     `BCP_HITS_W-1:0] m_hits,
    input logic [`BCP_WIN_PER_COL-1:0] m_local_max,
    input logic                        s_reg_sel,
    input logic                        s_reg_read,
    input logic                        s_reg_write,
    input logic [ `BCP_REG_DATA_W-1:0] m_reg_rdata,
    input logic                        m_reg_ack,
    input logic                        m_reg_err
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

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

  // valid framing, three cycles through
  a_latency :
  assert property (s_valid |-> ##3 (m_valid && m_col == $past(s_col, 3)));

  a_no_stray_valid :
  assert property (!s_valid |-> ##3 !m_valid);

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
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_col         (s_col),
    .s_token       (s_token),
    .commit_pending(commit_pending),
    .load_done     (load_done_reg),
    .m_valid       (m_valid),
    .m_col         (m_col),
    .m_hits        (m_hits),
    .m_local_max   (m_local_max),
    .s_reg_sel     (s_reg_sel),
    .s_reg_read    (s_reg_read),
    .s_reg_write   (s_reg_write),
    .m_reg_rdata   (m_reg_rdata),
    .m_reg_ack     (m_reg_ack),
    .m_reg_err     (m_reg_err)
);
