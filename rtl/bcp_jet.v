`include "bcp_defines.vh"

module bcp_jet (
    input wire clk,
    input wire rst_n,

    input wire                                   s_sums_valid,
    input wire [                 `BCP_COL_W-1:0] s_sums_col,
    input wire [               `BCP_RINGS_W-1:0] s_em_ring,
    input wire [               `BCP_RINGS_W-1:0] s_had_ring,
    input wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] s_roi_core,
    input wire [           `BCP_WIN_PER_COL-1:0] s_sat,
    input wire [           `BCP_WIN_PER_COL-1:0] s_link_err,
    input wire                                   s_sums_token,

    input wire                        s_dec_valid,
    input wire [      `BCP_COL_W-1:0] s_dec_col,
    input wire [`BCP_WIN_PER_COL-1:0] s_local_max,

    input wire [`BCP_COL_BINS_W-1:0] s_col_bin_shadow,
    input wire                       commit_pending,

    output wire                        m_valid,
    output wire [     `BCP_JETS_W-1:0] m_jets,
    output wire [`BCP_JET_MULTS_W-1:0] m_mults,
    output wire                        m_overflow,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam WINS = `BCP_WIN_PER_COL;
  localparam COLS = `BCP_NUM_COLS;
  localparam SETS = `BCP_NUM_JET_SETS;
  localparam BINS = `BCP_NUM_ETA_BINS;
  localparam BW = `BCP_ETA_BIN_W;
  localparam RW = `BCP_RING_W;
  localparam ROIW = `BCP_ROI_W;
  localparam ETW = `BCP_JET_ET_W;
  localparam TW = `BCP_JET_THR_W;
  localparam JW = `BCP_JET_W;
  localparam DW = `BCP_REG_DATA_W;
  localparam MW = `BCP_MULT_W;
  localparam [`BCP_COL_W-1:0] LAST_COL = {`BCP_COL_W{1'b1}};
  localparam PHI_FIELD_W = `BCP_JET_ETA_LSB - `BCP_JET_PHI_LSB;
  localparam ETA_FIELD_W = `BCP_JET_ET_LSB - `BCP_JET_ETA_LSB;
  localparam COLUMN_HITS_W = 5;
  localparam [MW-1:0] MULT_MAX = {MW{1'b1}};

  // one row holds the eight set thresholds of one eta bin
  localparam ROW_W = SETS * TW;
  localparam [TW-1:0] THR_RESET = {TW{1'b1}};

  // register map, word addresses
  localparam [5:0] REGION = `BCP_REGION_JET;
  localparam [`BCP_REG_ADDR_W-1:0] SIZE_ADDR = 16'h3100;

  function [COLUMN_HITS_W-1:0] count16;
    input [WINS-1:0] bits;
    integer b;
    begin
      count16 = {COLUMN_HITS_W{1'b0}};
      for (b = 0; b < WINS; b = b + 1) count16 = count16 + bits[b];
    end
  endfunction

  genvar p, j, b, c;
  integer n;

  // register decode
  wire reg_request = s_reg_sel && (s_reg_write || s_reg_read);
  wire [2:0] thr_set = s_reg_addr[7:5];
  wire [BW-1:0] thr_bin = s_reg_addr[BW-1:0];
  wire thr_addr = (s_reg_addr[15:10] == REGION) && (s_reg_addr[9:8] == 2'b00) && (thr_bin < BINS);
  wire size_addr = (s_reg_addr == SIZE_ADDR);
  wire write_ok = reg_request && s_reg_write && !commit_pending;
  wire thr_write = write_ok && thr_addr;
  wire size_write = write_ok && size_addr;
  wire thr_read = reg_request && !s_reg_write && thr_addr;

  // shadow table in flops, bin b in row b
  reg [BINS*ROW_W-1:0] thr_shadow_reg;
  reg [SETS-1:0] size_shadow_reg;

  generate
    for (b = 0; b < BINS; b = b + 1) begin : g_shadow_bin
      for (j = 0; j < SETS; j = j + 1) begin : g_shadow_set
        always @(posedge clk) begin
          if (!rst_n) begin
            thr_shadow_reg[b*ROW_W+j*TW+:TW] <= THR_RESET;
          end else if (thr_write && thr_bin == b && thr_set == j) begin
            thr_shadow_reg[b*ROW_W+j*TW+:TW] <= s_reg_wdata[TW-1:0];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      size_shadow_reg <= {SETS{1'b0}};
    end else if (size_write) begin
      size_shadow_reg <= s_reg_wdata[SETS-1:0];
    end
  end

  // bin select, shared by register reads and the pending copy
  // a register read takes it first. the copy needs eight free cycles and has
  // far more before the token crossing arrives.
  reg  [      3:0] load_row_reg;
  wire             load_done = load_row_reg[3];
  wire             load_issue = commit_pending && !load_done && !thr_read;
  wire [   BW-1:0] load_bin = s_col_bin_shadow[load_row_reg[2:0]*BW+:BW];
  wire [   BW-1:0] select_bin = thr_read ? thr_bin : load_bin;
  reg  [ROW_W-1:0] selected_row;

  always @(*) begin
    selected_row = {ROW_W{1'b0}};
    for (n = 0; n < BINS; n = n + 1) begin
      if ({{(32 - BW) {1'b0}}, select_bin} == n)
        selected_row = selected_row | thr_shadow_reg[n*ROW_W+:ROW_W];
    end
  end

  // register answer, one cycle after the request
  reg          ack_reg;
  reg          err_reg;
  reg [DW-1:0] rdata_reg;
  reg          err_next;
  reg [DW-1:0] rdata_next;

  always @(*) begin
    err_next   = 1'b0;
    rdata_next = {DW{1'b0}};
    if (reg_request) begin
      if (s_reg_write && commit_pending) begin
        err_next = 1'b1;
      end else if (thr_addr) begin
        if (!s_reg_write) rdata_next[TW-1:0] = selected_row[thr_set*TW+:TW];
      end else if (size_addr) begin
        if (!s_reg_write) rdata_next[SETS-1:0] = size_shadow_reg;
      end else begin
        err_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg   <= 1'b0;
      err_reg   <= 1'b0;
      rdata_reg <= {DW{1'b0}};
    end else begin
      ack_reg   <= reg_request;
      err_reg   <= err_next;
      rdata_reg <= rdata_next;
    end
  end

  assign m_reg_ack   = ack_reg;
  assign m_reg_err   = err_reg;
  assign m_reg_rdata = rdata_reg;

  // pending copy, one column a cycle while the commit is pending
  reg [COLS*ROW_W-1:0] pending_rows_reg;

  always @(posedge clk) begin
    if (!rst_n || !commit_pending) begin
      load_row_reg <= 4'd0;
    end else if (load_issue) begin
      load_row_reg <= load_row_reg + 4'd1;
    end
  end

  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_pending
      always @(posedge clk) begin
        if (load_issue && load_row_reg[2:0] == c) begin
          pending_rows_reg[c*ROW_W+:ROW_W] <= selected_row;
        end
      end
    end
  endgenerate

  // column delay
  // the sums wait here so that their local maxima, which the decision engine
  // holds back for the shape codes, meet them in the hit stage
  localparam DELAY = `BCP_SHAPE_SCHEDULE_SHIFT;
  localparam DELAY_W = 2 * `BCP_RINGS_W + WINS * ROIW + 2 * WINS + `BCP_COL_W + 1;

  reg [DELAY*DELAY_W-1:0] delay_reg;
  reg [DELAY-1:0] delay_valid_reg;
  wire [DELAY:0] delay_valid_chain = {delay_valid_reg, s_sums_valid};
  wire [(DELAY+1)*DELAY_W-1:0] delay_chain = {
    delay_reg, s_em_ring, s_had_ring, s_roi_core, s_sat, s_link_err, s_sums_col, s_sums_token
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_valid_reg <= {DELAY{1'b0}};
    end else begin
      delay_valid_reg <= delay_valid_chain[DELAY-1:0];
    end
  end

  always @(posedge clk) begin
    delay_reg <= delay_chain[DELAY*DELAY_W-1:0];
  end

  wire [`BCP_RINGS_W-1:0] em_ring;
  wire [`BCP_RINGS_W-1:0] had_ring;
  wire [   WINS*ROIW-1:0] roi_core;
  wire [        WINS-1:0] sat;
  wire [        WINS-1:0] link_err;
  wire [  `BCP_COL_W-1:0] sums_col;
  wire                    sums_token;
  wire                    sums_valid = delay_valid_chain[DELAY];

  assign {em_ring, had_ring, roi_core, sat, link_err, sums_col, sums_token} =
      delay_chain[DELAY*DELAY_W+:DELAY_W];

  // stage a, ring sum

  wire [WINS*ETW-1:0] ring_sum_next;

  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_a
      assign ring_sum_next[p*ETW+:ETW] = {1'b0, em_ring[p*RW+:RW]} + {1'b0, had_ring[p*RW+:RW]};
    end
  endgenerate

  reg [  WINS*ETW-1:0] ring_sum_a_reg;
  reg [ WINS*ROIW-1:0] roi_a_reg;
  reg [      WINS-1:0] sat_a_reg;
  reg [      WINS-1:0] err_a_reg;
  reg [`BCP_COL_W-1:0] col_a_reg;
  reg                  token_a_reg;
  reg                  valid_a_reg;

  always @(posedge clk) begin
    ring_sum_a_reg <= ring_sum_next;
    roi_a_reg      <= roi_core;
    sat_a_reg      <= sat;
    err_a_reg      <= link_err;
    col_a_reg      <= sums_col;
    token_a_reg    <= sums_token;
  end

  // stage b, jet et

  wire [WINS*ETW-1:0] jet_et_next;

  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_b
      assign jet_et_next[p*ETW+:ETW] = ring_sum_a_reg[p*ETW+:ETW]
          + {{(ETW - ROIW) {1'b0}}, roi_a_reg[p*ROIW+:ROIW]};
    end
  endgenerate

  reg [ WINS*ETW-1:0] jet_et_b_reg;
  reg [WINS*ROIW-1:0] roi_b_reg;
  reg [     WINS-1:0] sat_b_reg;
  reg [     WINS-1:0] err_b_reg;
  reg                 valid_b_reg;

  always @(posedge clk) begin
    jet_et_b_reg <= jet_et_next;
    roi_b_reg    <= roi_a_reg;
    sat_b_reg    <= sat_a_reg;
    err_b_reg    <= err_a_reg;
  end

  // active thresholds
  // row 0 always holds the column in the compare stage. the rows rotate by
  // one per column, so eight columns bring them back for the next crossing.
  // column 0 of the token crossing takes the pending rows as it enters the
  // compare stage, after the last column of the crossing before has left it.
  reg  [COLS*ROW_W-1:0] active_rows_reg;
  reg  [      SETS-1:0] active_size_reg;
  wire                  token_start = valid_a_reg && col_a_reg == 0 && token_a_reg && load_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_rows_reg <= {COLS * SETS{THR_RESET}};
      active_size_reg <= {SETS{1'b0}};
    end else if (token_start) begin
      active_rows_reg <= pending_rows_reg;
      active_size_reg <= size_shadow_reg;
    end else if (valid_b_reg) begin
      active_rows_reg <= {active_rows_reg[ROW_W-1:0], active_rows_reg[COLS*ROW_W-1:ROW_W]};
    end
  end

  // stage c, threshold compare and sort key

  wire [ROW_W-1:0] head_row = active_rows_reg[ROW_W-1:0];
  wire [WINS*SETS-1:0] pass_next;
  wire [WINS*ETW-1:0] key_next;

  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_c
      wire [ETW-1:0] jet_et = jet_et_b_reg[p*ETW+:ETW];
      wire [ETW-1:0] roi = {{(ETW - ROIW) {1'b0}}, roi_b_reg[p*ROIW+:ROIW]};

      for (j = 0; j < SETS; j = j + 1) begin : g_set
        wire [ETW-1:0] compared = active_size_reg[j] ? roi : jet_et;
        assign pass_next[p*SETS+j] = (compared > head_row[j*TW+:TW]) || sat_b_reg[p];
      end

      assign key_next[p*ETW+:ETW] = sat_b_reg[p] ? `BCP_JET_ET_SAT : jet_et;
    end
  endgenerate

  reg [WINS*SETS-1:0] pass_c_reg;
  reg [ WINS*ETW-1:0] key_c_reg;
  reg [     WINS-1:0] sat_c_reg;
  reg [     WINS-1:0] err_c_reg;

  always @(posedge clk) begin
    pass_c_reg <= pass_next;
    key_c_reg  <= key_next;
    sat_c_reg  <= sat_b_reg;
    err_c_reg  <= err_b_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_a_reg <= 1'b0;
      valid_b_reg <= 1'b0;
    end else begin
      valid_a_reg <= sums_valid;
      valid_b_reg <= valid_a_reg;
    end
  end

  // column order of the decisions
  reg in_order_reg;
  reg [`BCP_COL_W-1:0] next_col_reg;
  wire col_ok = s_dec_valid && (s_dec_col == 0 || (in_order_reg && s_dec_col == next_col_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      in_order_reg <= 1'b0;
      next_col_reg <= {`BCP_COL_W{1'b0}};
    end else if (s_dec_valid) begin
      in_order_reg <= col_ok && s_dec_col != LAST_COL;
      next_col_reg <= s_dec_col + 1'b1;
    end
  end

  // hits on local maxima and jet words
  wire [WINS*SETS-1:0] hits;
  wire [     WINS-1:0] jet_present;
  wire [  WINS*JW-1:0] jet_word;

  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_jet
      localparam [PHI_FIELD_W-1:0] PHI = p;
      wire [SETS-1:0] window_hits = {SETS{s_local_max[p]}} & pass_c_reg[p*SETS+:SETS];

      assign hits[p*SETS+:SETS] = window_hits;
      assign jet_present[p] = |window_hits;
      assign jet_word[p*JW+:JW] = {
        err_c_reg[p],
        sat_c_reg[p],
        window_hits,
        key_c_reg[p*ETW+:ETW],
        s_dec_col[ETA_FIELD_W-1:0],
        PHI
      };
    end
  endgenerate

  // one jet per group, ranked by jet et
  wire                   select_valid;
  wire [`BCP_JETS_W-1:0] sorted_jets;
  wire                   overflow;

  bcp_rank_sort #(
      .KEY_W (ETW),
      .WORD_W(JW)
  ) u_rank_sort (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (col_ok),
      .s_col     (s_dec_col),
      .s_present (jet_present),
      .s_key     (key_c_reg),
      .s_word    (jet_word),
      .m_valid   (select_valid),
      .m_words   (sorted_jets),
      .m_overflow(overflow)
  );

  // multiplicities, one column at a time
  reg [SETS*COLUMN_HITS_W-1:0] column_hits_reg;
  reg                          column_first_reg;
  reg                          column_valid_reg;
  reg [           SETS*MW-1:0] mult_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      column_valid_reg <= 1'b0;
    end else begin
      column_valid_reg <= col_ok;
    end
  end

  always @(posedge clk) begin
    if (col_ok) begin
      column_first_reg <= s_dec_col == 0;
    end
  end

  generate
    for (j = 0; j < SETS; j = j + 1) begin : g_mult
      wire [WINS-1:0] set_hits;
      wire [MW-1:0] base = column_first_reg ? {MW{1'b0}} : mult_reg[j*MW+:MW];
      wire [COLUMN_HITS_W:0] sum = {{(COLUMN_HITS_W + 1 - MW) {1'b0}}, base}
          + {1'b0, column_hits_reg[j*COLUMN_HITS_W+:COLUMN_HITS_W]};

      for (p = 0; p < WINS; p = p + 1) begin : g_window
        assign set_hits[p] = hits[p*SETS+j];
      end

      always @(posedge clk) begin
        if (col_ok) begin
          column_hits_reg[j*COLUMN_HITS_W+:COLUMN_HITS_W] <= count16(set_hits);
        end
        if (column_valid_reg) begin
          mult_reg[j*MW+:MW] <= (sum > {{(COLUMN_HITS_W + 1 - MW) {1'b0}}, MULT_MAX}) ? MULT_MAX :
              sum[MW-1:0];
        end
      end
    end
  endgenerate

  // outputs
  reg                        valid_reg;
  reg [     `BCP_JETS_W-1:0] jets_reg;
  reg [`BCP_JET_MULTS_W-1:0] mults_reg;
  reg                        overflow_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= select_valid;
    end
  end

  always @(posedge clk) begin
    if (select_valid) begin
      jets_reg     <= sorted_jets;
      mults_reg    <= mult_reg;
      overflow_reg <= overflow;
    end
  end

  assign m_valid    = valid_reg;
  assign m_jets     = jets_reg;
  assign m_mults    = mults_reg;
  assign m_overflow = overflow_reg;

  // register data above the threshold field
  wire unused_inputs;

  assign unused_inputs = &{1'b0, s_reg_wdata[DW-1:TW]};

endmodule
