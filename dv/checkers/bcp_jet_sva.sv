`include "bcp_defines.vh"

module bcp_jet_sva (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      s_sums_valid,
    input logic [                    `BCP_COL_W-1:0] s_sums_col,
    input logic                                      s_sums_token,
    input logic [                  `BCP_RINGS_W-1:0] s_em_ring,
    input logic [                  `BCP_RINGS_W-1:0] s_had_ring,
    input logic [   `BCP_WIN_PER_COL*`BCP_ROI_W-1:0] s_roi_core,
    input logic                                      jet_et_valid,
    input logic [`BCP_WIN_PER_COL*`BCP_JET_ET_W-1:0] jet_et,
    input logic                                      s_dec_valid,
    input logic [                    `BCP_COL_W-1:0] s_dec_col,
    input logic [              `BCP_WIN_PER_COL-1:0] s_local_max,
    input logic                                      commit_pending,
    input logic                                      load_done,
    input logic [     `BCP_SHAPE_SCHEDULE_SHIFT-1:0] delay_valid,
    input logic                                      m_valid,
    input logic [                   `BCP_JETS_W-1:0] m_jets,
    input logic                                      m_overflow,
    input logic                                      s_reg_sel,
    input logic                                      s_reg_read,
    input logic                                      s_reg_write,
    input logic [               `BCP_REG_DATA_W-1:0] m_reg_rdata,
    input logic                                      m_reg_ack,
    input logic                                      m_reg_err
);

  localparam int WINDOWS = `BCP_WIN_PER_COL;
  localparam int COLS = `BCP_NUM_COLS;
  localparam int JETS = `BCP_JETS_W / `BCP_JET_W;
  localparam int JET_W = `BCP_JET_W;
  localparam int SETS = `BCP_NUM_JET_SETS;
  // the sums wait in the column delay, then three stages to the hit stage
  localparam int SUMS_DELAY = `BCP_SHAPE_SCHEDULE_SHIFT;
  localparam int DEC_DELAY = SUMS_DELAY + 3;
  localparam int LATENCY = 4;

  default clocking cb @(posedge clk);
  endclocking
  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too
  default disable iff (!$sampled(
      rst_n
  ));

  // column order of both inputs, decisions five cycles behind the sums
  a_sums_columns_in_order :
  assert property (s_sums_valid && s_sums_col != COLS - 1 |=> s_sums_valid && s_sums_col == $past(
      s_sums_col
  ) + 1'b1);

  a_sums_column_zero_first :
  assert property (s_sums_valid && !$past(s_sums_valid) |-> s_sums_col == 0);

  a_sums_crossing_end :
  assert property (s_sums_valid && s_sums_col == COLS - 1 |=> !s_sums_valid);

  a_decisions_follow_sums :
  assert property (s_sums_valid |-> ##DEC_DELAY s_dec_valid && s_dec_col == $past(
      s_sums_col, DEC_DELAY
  ));

  a_no_stray_decision :
  assert property (!s_sums_valid |-> ##DEC_DELAY !s_dec_valid);

  // reset clears the column delay, so no column follows it
  a_reset_clears_delay :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> delay_valid == '0);

  // jet ET of every window from the corrected core and the two rings of its column, two
  // stages after the column delay
  localparam int RING_W = `BCP_RING_W;
  localparam int ROI_W = `BCP_ROI_W;
  localparam int ET_W = `BCP_JET_ET_W;
  localparam int ET_DELAY = SUMS_DELAY + 2;

  logic [WINDOWS*ET_W-1:0] column_et;

  always_comb begin
    for (int p = 0; p < WINDOWS; p++)
    column_et[p*ET_W+:ET_W] = ET_W'(s_em_ring[p*RING_W+:RING_W])
        + ET_W'(s_had_ring[p*RING_W+:RING_W]) + ET_W'(s_roi_core[p*ROI_W+:ROI_W]);
  end

  a_jet_et :
  assert property (s_sums_valid |-> ##ET_DELAY jet_et_valid && jet_et == $past(
      column_et, ET_DELAY
  ));

  // at most one local maximum in each group
  logic [WINDOWS-1:0] even_local_max;

  always_ff @(posedge clk) begin
    if (s_dec_valid && !s_dec_col[0]) even_local_max <= s_local_max;
  end

  for (genvar i = 0; i < WINDOWS / 2; i++) begin : g_group
    a_one_local_max :
    assert property (s_dec_valid && s_dec_col[0] |-> $onehot0(
        {even_local_max[2*i+:2], s_local_max[2*i+:2]}
    ));
  end

  // the pending rows must be complete when the token crossing reaches the compare stage
  a_commit_loaded :
  assert property (s_sums_valid && s_sums_col == 0 && s_sums_token && commit_pending |->
      ##(SUMS_DELAY + 1) load_done);

  // local maxima of the crossing, kept for the output check
  logic [COLS*WINDOWS-1:0] local_max_columns;
  logic [COLS*WINDOWS-1:0] local_max_snapshot;

  always_ff @(posedge clk) begin
    if (s_dec_valid) begin
      local_max_columns[s_dec_col*WINDOWS+:WINDOWS] <= s_local_max;
      if (s_dec_col == COLS - 1) begin
        local_max_snapshot <= {s_local_max, local_max_columns[(COLS-1)*WINDOWS-1:0]};
      end
    end
  end

  function automatic logic [JET_W-1:0] jet(int k);
    return m_jets[k*JET_W+:JET_W];
  endfunction

  function automatic logic used(int k);
    return m_jets[k*JET_W+`BCP_JET_HITS_LSB+:SETS] != 0;
  endfunction

  function automatic int et_of(logic [JET_W-1:0] word);
    return word[`BCP_JET_ET_LSB+:`BCP_JET_ET_W];
  endfunction

  function automatic int window_of(logic [JET_W-1:0] word);
    int p = word[`BCP_JET_PHI_LSB+:4];
    int e = word[`BCP_JET_ETA_LSB+:3];
    return e * WINDOWS + p;
  endfunction

  function automatic int group_of(logic [JET_W-1:0] word);
    int p = word[`BCP_JET_PHI_LSB+:4];
    int e = word[`BCP_JET_ETA_LSB+:3];
    return p / 2 + 8 * (e / 2);
  endfunction

  // outputs
  a_valid_after_last_column :
  assert property (m_valid |-> $past(s_dec_valid && s_dec_col == COLS - 1, LATENCY));

  a_valid_pulse :
  assert property (m_valid |=> !m_valid);

  a_overflow_full :
  assert property (m_valid && m_overflow |-> used(JETS - 1));

  for (genvar k = 0; k < JETS; k++) begin : g_jet
    a_unused_zero :
    assert property (m_valid && !used(k) |-> jet(k) == '0);

    a_jet_is_local_max :
    assert property (m_valid && used(k) |-> local_max_snapshot[window_of(jet(k))]);

    a_saturated_et :
    assert property (m_valid && jet(k) [`BCP_JET_SAT] |-> et_of(jet(k)) == `BCP_JET_ET_SAT);

    if (k + 1 < JETS) begin : g_next
      a_used_first :
      assert property (m_valid && used(k + 1) |-> used(k));

      a_sorted :
      assert property (m_valid && used(
          k + 1
      ) |-> et_of(
          jet(k)
      ) > et_of(
          jet(k + 1)
      ) || (et_of(
          jet(k)
      ) == et_of(
          jet(k + 1)
      ) && group_of(
          jet(k)
      ) < group_of(
          jet(k + 1)
      )));
    end

    for (genvar i = k + 1; i < JETS; i++) begin : g_distinct
      a_distinct_groups :
      assert property (m_valid && used(i) |-> group_of(jet(k)) != group_of(jet(i)));
    end
  end

  // register bus
  a_ack_in_time :
  assert property (s_reg_sel && (s_reg_read || s_reg_write) |-> ##[1:8] m_reg_ack);

  a_ack_pulse :
  assert property (m_reg_ack |=> !m_reg_ack);

  a_rdata_idle_zero :
  assert property (!m_reg_ack |-> m_reg_rdata == '0);

  a_err_with_ack :
  assert property (m_reg_err |-> m_reg_ack);

  a_write_refused_while_pending :
  assert property (s_reg_sel && s_reg_write && commit_pending |=> m_reg_ack && m_reg_err);

endmodule

bind bcp_jet bcp_jet_sva u_jet_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_sums_valid  (s_sums_valid),
    .s_sums_col    (s_sums_col),
    .s_sums_token  (s_sums_token),
    .s_em_ring     (s_em_ring),
    .s_had_ring    (s_had_ring),
    .s_roi_core    (s_roi_core),
    .jet_et_valid  (valid_b_reg),
    .jet_et        (jet_et_b_reg),
    .s_dec_valid   (s_dec_valid),
    .s_dec_col     (s_dec_col),
    .s_local_max   (s_local_max),
    .commit_pending(commit_pending),
    .load_done     (load_done),
    .delay_valid   (delay_valid_reg),
    .m_valid       (m_valid),
    .m_jets        (m_jets),
    .m_overflow    (m_overflow),
    .s_reg_sel     (s_reg_sel),
    .s_reg_read    (s_reg_read),
    .s_reg_write   (s_reg_write),
    .m_reg_rdata   (m_reg_rdata),
    .m_reg_ack     (m_reg_ack),
    .m_reg_err     (m_reg_err)
);
