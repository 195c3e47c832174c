`include "bcp_defines.vh"

module bcp_shape_sva (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_image_valid,
    input logic [  `BCP_STRIP_IMAGE_W-1:0] s_strips,
    input logic [  `BCP_NUM_STRIP_POS-1:0] s_strip_link_error,
    input logic [`BCP_NUM_STRIP_LINKS-1:0] s_zeroed,
    input logic [        `BCP_IMAGE_W-1:0] s_towers,
    input logic                            m_valid,
    input logic [          `BCP_COL_W-1:0] m_col,
    input logic [  `BCP_SHAPE_CODES_W-1:0] m_concentration,
    input logic [  `BCP_SHAPE_CODES_W-1:0] m_width,
    input logic [  `BCP_SHAPE_CODES_W-1:0] m_had_fraction,
    input logic [    `BCP_WIN_PER_COL-1:0] m_strip_sat,
    input logic [    `BCP_WIN_PER_COL-1:0] m_link_error,
    input logic [`BCP_NUM_STRIP_LINKS-1:0] m_zeroed
);

  localparam int WINS = `BCP_WIN_PER_COL;
  localparam int COLS = `BCP_NUM_COLS;
  localparam int DEPTH = `BCP_SHAPE_DEPTH;
  localparam int PROFILE = `BCP_STRIP_PROFILE;
  localparam int GROUP = `BCP_STRIPS_PER_GROUP;
  localparam int STRIP_COLS = `BCP_STRIP_POS_ETA;
  localparam int ENV_ROWS = `BCP_ENV_PHI;
  localparam int ENV_COLS = `BCP_ENV_ETA;
  localparam int QW = `BCP_SHAPE_CODE_W;
  localparam logic [`BCP_COL_W-1:0] LAST_COL = `BCP_COL_W'(COLS - 1);
  localparam int STRIP_SAT = int'(`BCP_STRIP_SAT);
  localparam int E8W = `BCP_STRIP_E8_W;
  localparam int E3W = `BCP_STRIP_E3_W;
  localparam int WW = `BCP_STRIP_WIDTH_SUM_W;
  localparam int CW = `BCP_CORE_SUM_W;
  localparam logic [QW-1:0] CODE_MAX = `BCP_SHAPE_CODE_MAX;

  default clocking cb @(posedge clk);
  endclocking
  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too
  default disable iff (!$sampled(
      rst_n
  ));

  // the window sums of the interface specification, formed directly from
  // the held images in the cycle a column is read, with W per candidate
  typedef struct packed {
    logic [`BCP_STRIP_E8_W-1:0]        e8;
    logic [`BCP_STRIP_E3_W-1:0]        e3;
    logic [`BCP_STRIP_WIDTH_SUM_W-1:0] w;
    logic [`BCP_CORE_SUM_W-1:0]        em;
    logic [`BCP_CORE_SUM_W-1:0]        had;
    logic                              sat;
    logic                              link_error;
  } window_t;

  function automatic int strip(int row, int col, int k);
    return int'(s_strips[((row*STRIP_COLS+col)*GROUP+k)*`BCP_STRIP_W+:`BCP_STRIP_W]);
  endfunction

  function automatic int tower(int layer, int row, int col);
    return int'(s_towers[((layer*ENV_ROWS+row+1)*ENV_COLS+col+1)*`BCP_TOWER_W+:`BCP_TOWER_W]);
  endfunction

  function automatic window_t window_at(int p, int c);
    window_t info;
    int s[PROFILE+2];
    int widths[PROFILE];
    int e8;
    int best;
    int em;
    int had;
    s[0] = 0;
    s[PROFILE+1] = 0;
    e8 = 0;
    for (int k = 0; k < PROFILE; k++) begin
      s[k+1] = strip(p, c + k / GROUP, k % GROUP) + strip(p + 1, c + k / GROUP, k % GROUP);
      e8 += s[k+1];
    end
    for (int k = 0; k < PROFILE; k++) begin
      widths[k] = 0;
      for (int m = 0; m < PROFILE; m++) widths[k] += s[m+1] * (m - k) * (m - k);
    end
    best = 0;
    for (int k = 1; k < PROFILE; k++) begin
      if (s[k+1] > s[best+1]
          || s[k+1] == s[best+1] && s[k] + s[k+2] > s[best] + s[best+2]
          || s[k+1] == s[best+1] && s[k] + s[k+2] == s[best] + s[best+2]
             && widths[k] < widths[best]) begin
        best = k;
      end
    end
    info.e8 = E8W'(e8);
    info.e3 = E3W'(s[best] + s[best+1] + s[best+2]);
    info.w = WW'(widths[best]);
    em = 0;
    had = 0;
    info.sat = 1'b0;
    info.link_error = 1'b0;
    for (int row = p; row <= p + 1; row++) begin
      for (int col = c; col <= c + 1; col++) begin
        em += tower(0, row, col);
        had += tower(1, row, col);
        info.link_error |= s_strip_link_error[row*STRIP_COLS+col];
        for (int k = 0; k < GROUP; k++) info.sat |= (strip(row, col, k) == STRIP_SAT);
      end
    end
    info.em  = CW'(em);
    info.had = CW'(had);
    return info;
  endfunction

  // the sweep as the schedule gives it
  logic    [`BCP_COL_W-1:0] sweep_col;
  logic                     sweeping;
  logic                     reading;
  logic    [`BCP_COL_W-1:0] reading_col;
  window_t [      WINS-1:0] read_info;
  window_t [      WINS-1:0] info_pipe   [DEPTH];

  assign reading = s_image_valid || sweeping;
  assign reading_col = s_image_valid ? '0 : sweep_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping  <= 1'b0;
      sweep_col <= '0;
    end else if (s_image_valid) begin
      sweeping  <= 1'b1;
      sweep_col <= 1;
    end else if (sweeping) begin
      sweeping  <= (sweep_col != LAST_COL);
      sweep_col <= sweep_col + 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < WINS; p++) read_info[p] = window_at(p, int'(reading_col));
  end

  always_ff @(posedge clk) begin
    info_pipe[0] <= read_info;
    for (int i = 1; i < DEPTH; i++) info_pipe[i] <= info_pipe[i-1];
  end

  // images at most once a crossing
  a_image_spacing :
  assert property (s_image_valid |=> !s_image_valid [* 9]);

  // column c nine plus c cycles after the image
  a_first_column :
  assert property (s_image_valid |-> ##DEPTH(m_valid && m_col == '0));

  a_column_of_sweep :
  assert property (m_valid |-> $past(reading, DEPTH) && m_col == $past(reading_col, DEPTH));

  a_column_run :
  assert property (m_valid && m_col != LAST_COL |=> m_valid && m_col == $past(m_col) + 1'b1);

  a_column_start :
  assert property (m_valid && !$past(m_valid) |-> m_col == '0);

  a_crossing_end :
  assert property (m_valid && m_col == LAST_COL |=> !m_valid);

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_valid);

  // zeroed strip links of the image, held for its eight columns
  a_zeroed_of_image :
  assert property (s_image_valid |-> ##DEPTH m_zeroed == $past(s_zeroed, DEPTH));

  a_zeroed_stable :
  assert property (m_valid && m_col != '0 |-> $stable(m_zeroed));

  // per window: flags exactly, codes at their limit values in the limit
  // cases, and the reverse only where the quotient itself allows it
  for (genvar p = 0; p < WINS; p++) begin : g_window
    window_t          info;
    logic    [QW-1:0] concentration;
    logic    [QW-1:0] width;
    logic    [QW-1:0] had_fraction;
    int               e8;
    int               e3;
    int               w;
    int               em;
    int               had;

    assign info = info_pipe[DEPTH-1][p];
    assign concentration = m_concentration[p*QW+:QW];
    assign width = m_width[p*QW+:QW];
    assign had_fraction = m_had_fraction[p*QW+:QW];
    assign e8 = int'(info.e8);
    assign e3 = int'(info.e3);
    assign w = int'(info.w);
    assign em = int'(info.em);
    assign had = int'(info.had);

    a_strip_sat :
    assert property (m_valid |-> m_strip_sat[p] == info.sat);

    a_link_error :
    assert property (m_valid |-> m_link_error[p] == info.link_error);

    a_concentration_limit :
    assert property (m_valid && (e8 == 0 || e3 == e8) |-> concentration == CODE_MAX);

    a_width_empty :
    assert property (m_valid && e8 == 0 |-> width == '0);

    a_width_limit :
    assert property (m_valid && e8 > 0 && w >= 4 * e8 |-> width == CODE_MAX);

    a_had_fraction_empty :
    assert property (m_valid && em + had == 0 |-> had_fraction == '0);

    a_had_fraction_limit :
    assert property (m_valid && em == 0 && had > 0 |-> had_fraction == CODE_MAX);

    a_concentration_max_reached :
    assert property (m_valid && concentration == CODE_MAX |-> e8 == 0 || 256 * e3 >= 255 * e8);

    // the peak holds at least an eighth of E8
    a_concentration_floor :
    assert property (m_valid |-> concentration >= QW'(32));

    a_width_max_reached :
    assert property (m_valid && width == CODE_MAX |-> e8 > 0 && 64 * w >= 255 * e8);

    a_width_zero_reached :
    assert property (m_valid && width == '0 |-> e8 == 0 || 64 * w < e8);

    a_had_fraction_max_reached :
    assert property (m_valid && had_fraction == CODE_MAX |-> 256 * had >= 255 * (em + had)
        && em + had > 0);

    a_had_fraction_zero_reached :
    assert property (m_valid && had_fraction == '0 |-> em + had == 0 || 256 * had < em + had);
  end

endmodule

bind bcp_shape bcp_shape_sva u_shape_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_image_valid     (s_image_valid),
    .s_strips          (s_strips),
    .s_strip_link_error(s_strip_link_error),
    .s_zeroed          (s_zeroed),
    .s_towers          (s_towers),
    .m_valid           (m_valid),
    .m_col             (m_col),
    .m_concentration   (m_concentration),
    .m_width           (m_width),
    .m_had_fraction    (m_had_fraction),
    .m_strip_sat       (m_strip_sat),
    .m_link_error      (m_link_error),
    .m_zeroed          (m_zeroed)
);
