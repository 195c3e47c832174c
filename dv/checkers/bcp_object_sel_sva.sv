`include "bcp_defines.vh"

module bcp_object_sel_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_valid,
    input logic [      `BCP_COL_W-1:0] s_col,
    input logic [     `BCP_HITS_W-1:0] s_hits,
    input logic [`BCP_WIN_PER_COL-1:0] s_tau,
    input logic [`BCP_WIN_PER_COL-1:0] s_local_max,
    input logic                        m_valid,
    input logic [  `BCP_OBJECTS_W-1:0] m_objects,
    input logic                        m_overflow
);

  localparam int WINDOWS = `BCP_WIN_PER_COL;
  localparam int COLS = `BCP_NUM_COLS;
  localparam int SETS = `BCP_NUM_SETS;
  localparam int OBJECTS = `BCP_NUM_OBJECTS;
  localparam int WORD_W = `BCP_WORD_W;
  localparam int XING_CYCLES = `BCP_WORDS_PER_XING;
  localparam int LATENCY = 4;

  // input schedule
  int unsigned since_start;
  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      since_start <= 0;
    end else if (s_valid && s_col == 0) begin
      started <= 1'b1;
      since_start <= 1;
    end else if (since_start < XING_CYCLES) begin
      since_start <= since_start + 1;
    end
  end

  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too
  a_columns_in_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_valid && s_col != COLS - 1 |=> s_valid && s_col == $past(
      s_col
  ) + 1'b1);

  a_column_zero_first :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_valid && s_col != 0 |-> $past(
      s_valid
  ));

  a_crossing_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_valid && s_col == 0 && started |-> since_start >= XING_CYCLES);

  // hits only on local maxima, at most one local maximum per group
  logic [WINDOWS-1:0] even_local_max;

  always_ff @(posedge clk) begin
    if (s_valid && !s_col[0]) even_local_max <= s_local_max;
  end

  for (genvar p = 0; p < WINDOWS; p++) begin : g_window
    a_hit_is_local_max :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) s_valid && |s_hits[p*SETS+:SETS] |-> s_local_max[p]);
  end

  for (genvar i = 0; i < WINDOWS / 2; i++) begin : g_group
    a_one_local_max :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) s_valid && s_col[0] |-> $onehot0(
        {even_local_max[2*i+:2], s_local_max[2*i+:2]}
    ));
  end

  // tau flags and local maxima of the crossing, kept for the output check
  logic [COLS*WINDOWS-1:0] tau_columns;
  logic [COLS*WINDOWS-1:0] local_max_columns;
  logic [COLS*WINDOWS-1:0] tau_snapshot;
  logic [COLS*WINDOWS-1:0] local_max_snapshot;

  always_ff @(posedge clk) begin
    if (s_valid) begin
      tau_columns[s_col*WINDOWS+:WINDOWS] <= s_tau;
      local_max_columns[s_col*WINDOWS+:WINDOWS] <= s_local_max;
      if (s_col == COLS - 1) begin
        tau_snapshot <= {s_tau, tau_columns[(COLS-1)*WINDOWS-1:0]};
        local_max_snapshot <= {s_local_max, local_max_columns[(COLS-1)*WINDOWS-1:0]};
      end
    end
  end

  function automatic logic [WORD_W-1:0] object(int k);
    return m_objects[k*WORD_W+:WORD_W];
  endfunction

  function automatic logic valid_of(int k);
    return m_objects[k*WORD_W+`BCP_OBJ_VALID];
  endfunction

  function automatic logic [SETS-1:0] hits_of(int k);
    return m_objects[k*WORD_W+`BCP_OBJ_HITS_LSB+:SETS];
  endfunction

  function automatic int window_of(logic [WORD_W-1:0] word);
    int p = word[`BCP_OBJ_PHI_LSB+:4];
    int e = word[`BCP_OBJ_ETA_LSB+:3];
    return e * WINDOWS + p;
  endfunction

  function automatic int group_of(logic [WORD_W-1:0] word);
    int p = word[`BCP_OBJ_PHI_LSB+:4];
    int e = word[`BCP_OBJ_ETA_LSB+:3];
    return p / 2 + 8 * (e / 2);
  endfunction

  function automatic int key_of(logic [WORD_W-1:0] word);
    if (tau_snapshot[window_of(word)]) return word[`BCP_OBJ_TAU_ET_LSB+:`BCP_ET_W];
    return word[`BCP_OBJ_EM_ET_LSB+:`BCP_ET_W];
  endfunction

  // outputs
  a_valid_after_last_column :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_valid |-> $past(
      s_valid && s_col == COLS - 1, LATENCY
  ));

  a_valid_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_valid |=> !m_valid);

  a_overflow_full :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_valid && m_overflow |-> valid_of(
      OBJECTS - 1
  ));

  for (genvar k = 0; k < OBJECTS; k++) begin : g_object
    a_unused_zero :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) m_valid && !valid_of(
        k
    ) |-> object(
        k
    ) == '0);

    a_object_is_local_max :
    assert property (@(posedge clk) disable iff (!$sampled(
        rst_n
    )) m_valid && valid_of(
        k
    ) |-> local_max_snapshot[window_of(
        object(k)
    )] && hits_of(
        k
    ) != 0);

    if (k + 1 < OBJECTS) begin : g_next
      a_valid_first :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) m_valid && valid_of(
          k + 1
      ) |-> valid_of(
          k
      ));

      a_sorted :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) m_valid && valid_of(
          k + 1
      ) |-> key_of(
          object(k)
      ) > key_of(
          object(k + 1)
      ) || (key_of(
          object(k)
      ) == key_of(
          object(k + 1)
      ) && group_of(
          object(k)
      ) < group_of(
          object(k + 1)
      )));
    end

    for (genvar j = k + 1; j < OBJECTS; j++) begin : g_distinct
      a_distinct_groups :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) m_valid && valid_of(
          j
      ) |-> group_of(
          object(k)
      ) != group_of(
          object(j)
      ));
    end
  end

endmodule

bind bcp_object_sel bcp_object_sel_sva u_object_sel_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_col      (s_col),
    .s_hits     (s_hits),
    .s_tau      (s_tau),
    .s_local_max(s_local_max),
    .m_valid    (m_valid),
    .m_objects  (m_objects),
    .m_overflow (m_overflow)
);
