`include "bcp_defines.vh"

module bcp_decision (
    input wire clk,
    input wire rst_n,

    input wire                                   s_valid,
    input wire [                 `BCP_COL_W-1:0] s_col,
    input wire [            `BCP_EM_PAIRS_W-1:0] s_em_pairs,
    input wire [           `BCP_HAD_CORES_W-1:0] s_had_core,
    input wire [               `BCP_RINGS_W-1:0] s_em_ring,
    input wire [               `BCP_RINGS_W-1:0] s_had_ring,
    input wire [             `BCP_ROI_COL_W-1:0] s_roi_prev,
    input wire [             `BCP_ROI_COL_W-1:0] s_roi_cur,
    input wire [             `BCP_ROI_COL_W-1:0] s_roi_next,
    input wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] s_roi_core,
    input wire [           `BCP_WIN_PER_COL-1:0] s_sat,
    input wire [           `BCP_WIN_PER_COL-1:0] s_link_err,
    input wire [               `BCP_BUNCH_W-1:0] s_bunch,
    input wire [                 `BCP_SEQ_W-1:0] s_seq,
    input wire                                   s_token,
    input wire [             `BCP_NUM_LINKS-1:0] s_zeroed,
    input wire                                   commit_pending,

    input wire [  `BCP_SHAPE_CODES_W-1:0] s_concentration,
    input wire [  `BCP_SHAPE_CODES_W-1:0] s_width,
    input wire [  `BCP_SHAPE_CODES_W-1:0] s_had_fraction,
    input wire [    `BCP_WIN_PER_COL-1:0] s_strip_sat,
    input wire [    `BCP_WIN_PER_COL-1:0] s_strip_link_err,
    input wire [`BCP_NUM_STRIP_LINKS-1:0] s_strip_zeroed,

    output wire                                   m_valid,
    output wire [                 `BCP_COL_W-1:0] m_col,
    output wire [                `BCP_HITS_W-1:0] m_hits,
    output wire [           `BCP_WIN_PER_COL-1:0] m_tau,
    output wire [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] m_em_et,
    output wire [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] m_tau_et,
    output wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] m_roi,
    output wire [           `BCP_WIN_PER_COL-1:0] m_local_max,
    output wire [           `BCP_WIN_PER_COL-1:0] m_sat,
    output wire [           `BCP_WIN_PER_COL-1:0] m_link_err,
    output wire [               `BCP_BUNCH_W-1:0] m_bunch,
    output wire [                 `BCP_SEQ_W-1:0] m_seq,
    output wire                                   m_token,
    output wire [          `BCP_ZEROED_ALL_W-1:0] m_zeroed,
    output wire [            `BCP_COL_BINS_W-1:0] m_col_bin_shadow,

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
  localparam SETS = `BCP_NUM_SETS;
  localparam COLS = `BCP_NUM_COLS;
  localparam PW = `BCP_PAIR_W;
  localparam HCW = `BCP_CORE2_W;
  localparam RW = `BCP_RING_W;
  localparam ROIW = `BCP_ROI_W;
  localparam ETW = `BCP_ET_W;
  localparam CW = `BCP_CLUSTER_THR_W;
  localparam IW = `BCP_ISO_THR_W;
  localparam META_W = `BCP_BUNCH_W + `BCP_SEQ_W + 1 + `BCP_NUM_LINKS;
  localparam SUMS_W = `BCP_EM_PAIRS_W + `BCP_HAD_CORES_W + 2 * `BCP_RINGS_W;
  localparam IN_W = `BCP_COL_W + SUMS_W + 3 * `BCP_ROI_COL_W + WINS * ROIW + 2 * WINS + META_W;

  localparam CODE_W = `BCP_SHAPE_CODE_W;
  localparam TESTS = `BCP_NUM_SHAPE_TESTS;
  localparam ENABLES_W = `BCP_SHAPE_ENABLES_W;

  // threshold set fields
  localparam SET_W = `BCP_THR_SET_W;
  localparam ROW_W = `BCP_THR_ROW_W;
  localparam EM_ISO_LSB = CW;
  localparam HAD_ISO_LSB = CW + IW;
  localparam HAD_CORE_LSB = CW + 2 * IW;
  localparam MIN_CONC_LSB = CW + 3 * IW;
  localparam MAX_WIDTH_LSB = MIN_CONC_LSB + CODE_W;
  localparam MAX_HAD_FRACTION_LSB = MAX_WIDTH_LSB + CODE_W;
  localparam TAU_SETS = SETS - `BCP_NUM_EM_ONLY_SETS;
  localparam [SET_W-1:0] RESET_SET = {`BCP_SHAPE_THR_RESET, {MIN_CONC_LSB{1'b1}}};
  localparam [ROW_W-1:0] RESET_ROW = {SETS{RESET_SET}};

  genvar p;
  genvar k;

  // shadow registers, shadow table and pending copy

  wire [COLS*ROW_W-1:0] pending_rows;
  wire                  load_done;
  wire [  TAU_SETS-1:0] mode_shadow;
  wire [ ENABLES_W-1:0] shape_enable_shadow;

  bcp_decision_tables u_tables (
      .clk                  (clk),
      .rst_n                (rst_n),
      .commit_pending       (commit_pending),
      .s_reg_addr           (s_reg_addr),
      .s_reg_wdata          (s_reg_wdata),
      .s_reg_write          (s_reg_write),
      .s_reg_read           (s_reg_read),
      .s_reg_sel            (s_reg_sel),
      .m_reg_rdata          (m_reg_rdata),
      .m_reg_ack            (m_reg_ack),
      .m_reg_err            (m_reg_err),
      .m_pending_rows       (pending_rows),
      .m_load_done          (load_done),
      .m_mode_shadow        (mode_shadow),
      .m_shape_enable_shadow(shape_enable_shadow),
      .m_col_bin_shadow     (m_col_bin_shadow)
  );

  // delay register, two cycles so that stage 3 meets the shape codes

  reg  [                 1:0] delay_valid_reg;
  reg  [            IN_W-1:0] delay_first_reg;
  reg  [            IN_W-1:0] delay_second_reg;

  wire                        d_valid;
  wire [      `BCP_COL_W-1:0] d_col;
  wire [ `BCP_EM_PAIRS_W-1:0] d_em_pairs;
  wire [`BCP_HAD_CORES_W-1:0] d_had_core;
  wire [    `BCP_RINGS_W-1:0] d_em_ring;
  wire [    `BCP_RINGS_W-1:0] d_had_ring;
  wire [  `BCP_ROI_COL_W-1:0] d_roi_prev;
  wire [  `BCP_ROI_COL_W-1:0] d_roi_cur;
  wire [  `BCP_ROI_COL_W-1:0] d_roi_next;
  wire [       WINS*ROIW-1:0] d_roi_core;
  wire [            WINS-1:0] d_sat;
  wire [            WINS-1:0] d_link_err;
  wire [          META_W-1:0] d_meta;
  wire                        d_token;

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_valid_reg <= 2'b00;
    end else begin
      delay_valid_reg <= {delay_valid_reg[0], s_valid};
    end
  end

  always @(posedge clk) begin
    delay_first_reg <= {
      s_col,
      s_em_pairs,
      s_had_core,
      s_em_ring,
      s_had_ring,
      s_roi_prev,
      s_roi_cur,
      s_roi_next,
      s_roi_core,
      s_sat,
      s_link_err,
      s_bunch,
      s_seq,
      s_token,
      s_zeroed
    };
    delay_second_reg <= delay_first_reg;
  end

  assign d_valid = delay_valid_reg[1];
  assign {d_col, d_em_pairs, d_had_core, d_em_ring, d_had_ring, d_roi_prev, d_roi_cur, d_roi_next,
          d_roi_core, d_sat, d_link_err, d_meta} = delay_second_reg;
  assign d_token = d_meta[`BCP_NUM_LINKS];

  // active thresholds
  // row 0 always holds the column in the compare stage. the rows rotate by
  // one per column, so eight columns bring them back for the next crossing.

  reg  [COLS*ROW_W-1:0] active_rows_reg;
  reg  [  TAU_SETS-1:0] active_mode_reg;
  reg  [ ENABLES_W-1:0] active_shape_enable_reg;
  wire                  token_start;
  reg                   s2_valid_reg;

  // the swap takes column 0 of the token crossing as it leaves the delay
  assign token_start = d_valid && (d_col == 3'd0) && d_token && load_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_rows_reg         <= {COLS{RESET_ROW}};
      active_mode_reg         <= {TAU_SETS{1'b0}};
      active_shape_enable_reg <= {ENABLES_W{1'b0}};
    end else if (token_start) begin
      active_rows_reg         <= pending_rows;
      active_mode_reg         <= mode_shadow;
      active_shape_enable_reg <= shape_enable_shadow;
    end else if (s2_valid_reg) begin
      active_rows_reg <= {active_rows_reg[ROW_W-1:0], active_rows_reg[COLS*ROW_W-1:ROW_W]};
    end
  end

  // stage 1, pair maxima and declustering
  // the local-maximum test compares the raw cores, the object reports the corrected one

  wire [  WINS*PW-1:0] max01_next;
  wire [  WINS*PW-1:0] max23_next;
  wire [  WINS*IW-1:0] em_iso_next;
  wire [  WINS*IW-1:0] had_iso_next;
  wire [  WINS*IW-1:0] core_iso_next;
  wire [     WINS-1:0] local_max_next;
  wire [WINS*ROIW-1:0] roi_next;

  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_s1
      wire [  PW-1:0] pair0 = d_em_pairs[(4*p)*PW+:PW];
      wire [  PW-1:0] pair1 = d_em_pairs[(4*p+1)*PW+:PW];
      wire [  PW-1:0] pair2 = d_em_pairs[(4*p+2)*PW+:PW];
      wire [  PW-1:0] pair3 = d_em_pairs[(4*p+3)*PW+:PW];
      wire [  RW-1:0] em_ring = d_em_ring[p*RW+:RW];
      wire [  RW-1:0] had_ring = d_had_ring[p*RW+:RW];
      wire [ HCW-1:0] had_core = d_had_core[p*HCW+:HCW];
      wire [ROIW-1:0] centre = d_roi_cur[(p+1)*ROIW+:ROIW];

      assign max01_next[p*PW+:PW] = (pair0 >= pair1) ? pair0 : pair1;
      assign max23_next[p*PW+:PW] = (pair2 >= pair3) ? pair2 : pair3;
      assign em_iso_next[p*IW+:IW] = (|em_ring[RW-1:IW]) ? {IW{1'b1}} : em_ring[IW-1:0];
      assign had_iso_next[p*IW+:IW] = (|had_ring[RW-1:IW]) ? {IW{1'b1}} : had_ring[IW-1:0];
      assign core_iso_next[p*IW+:IW] = (|had_core[HCW-1:IW]) ? {IW{1'b1}} : had_core[IW-1:0];

      // strict towards +phi and +eta, at least equal towards -phi and -eta
      assign local_max_next[p] =
          (centre >  d_roi_prev[(p+2)*ROIW+:ROIW]) &&
          (centre >  d_roi_cur[(p+2)*ROIW+:ROIW]) &&
          (centre >  d_roi_next[(p+2)*ROIW+:ROIW]) &&
          (centre >  d_roi_next[(p+1)*ROIW+:ROIW]) &&
          (centre >= d_roi_prev[p*ROIW+:ROIW]) &&
          (centre >= d_roi_cur[p*ROIW+:ROIW]) &&
          (centre >= d_roi_next[p*ROIW+:ROIW]) &&
          (centre >= d_roi_prev[(p+1)*ROIW+:ROIW]);
      assign roi_next[p*ROIW+:ROIW] = d_roi_core[p*ROIW+:ROIW];
    end
  endgenerate

  reg [   WINS*PW-1:0] max01_s1_reg;
  reg [   WINS*PW-1:0] max23_s1_reg;
  reg [  WINS*HCW-1:0] had_core_s1_reg;
  reg [   WINS*IW-1:0] em_iso_s1_reg;
  reg [   WINS*IW-1:0] had_iso_s1_reg;
  reg [   WINS*IW-1:0] core_iso_s1_reg;
  reg [      WINS-1:0] local_max_s1_reg;
  reg [ WINS*ROIW-1:0] roi_s1_reg;
  reg [      WINS-1:0] sat_s1_reg;
  reg [      WINS-1:0] err_s1_reg;
  reg [    META_W-1:0] meta_s1_reg;
  reg [`BCP_COL_W-1:0] col_s1_reg;
  reg                  s1_valid_reg;

  always @(posedge clk) begin
    max01_s1_reg     <= max01_next;
    max23_s1_reg     <= max23_next;
    had_core_s1_reg  <= d_had_core;
    em_iso_s1_reg    <= em_iso_next;
    had_iso_s1_reg   <= had_iso_next;
    core_iso_s1_reg  <= core_iso_next;
    local_max_s1_reg <= local_max_next;
    roi_s1_reg       <= roi_next;
    sat_s1_reg       <= d_sat;
    err_s1_reg       <= d_link_err;
    meta_s1_reg      <= d_meta;
    col_s1_reg       <= d_col;
  end

  // stage 2, cluster sums

  wire [WINS*ETW-1:0] em_et_next;
  wire [WINS*ETW-1:0] tau_et_next;

  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_s2
      wire [ PW-1:0] max01 = max01_s1_reg[p*PW+:PW];
      wire [ PW-1:0] max23 = max23_s1_reg[p*PW+:PW];
      wire [HCW-1:0] had_core = had_core_s1_reg[p*HCW+:HCW];
      wire           first = (max01 >= max23);
      wire [  HCW:0] tau01 = {2'b0, max01} + {1'b0, had_core};
      wire [  HCW:0] tau23 = {2'b0, max23} + {1'b0, had_core};
      wire [  HCW:0] tau_sum = first ? tau01 : tau23;

      assign em_et_next[p*ETW+:ETW]  = {1'b0, first ? max01 : max23};
      assign tau_et_next[p*ETW+:ETW] = tau_sum[HCW] ? `BCP_CLUSTER_SAT : tau_sum[ETW-1:0];
    end
  endgenerate

  reg [  WINS*ETW-1:0] em_et_s2_reg;
  reg [  WINS*ETW-1:0] tau_et_s2_reg;
  reg [   WINS*IW-1:0] em_iso_s2_reg;
  reg [   WINS*IW-1:0] had_iso_s2_reg;
  reg [   WINS*IW-1:0] core_iso_s2_reg;
  reg [      WINS-1:0] local_max_s2_reg;
  reg [ WINS*ROIW-1:0] roi_s2_reg;
  reg [      WINS-1:0] sat_s2_reg;
  reg [      WINS-1:0] err_s2_reg;
  reg [    META_W-1:0] meta_s2_reg;
  reg [`BCP_COL_W-1:0] col_s2_reg;

  always @(posedge clk) begin
    em_et_s2_reg     <= em_et_next;
    tau_et_s2_reg    <= tau_et_next;
    em_iso_s2_reg    <= em_iso_s1_reg;
    had_iso_s2_reg   <= had_iso_s1_reg;
    core_iso_s2_reg  <= core_iso_s1_reg;
    local_max_s2_reg <= local_max_s1_reg;
    roi_s2_reg       <= roi_s1_reg;
    sat_s2_reg       <= sat_s1_reg;
    err_s2_reg       <= err_s1_reg;
    meta_s2_reg      <= meta_s1_reg;
    col_s2_reg       <= col_s1_reg;
  end

  // stage 3, threshold tests

  wire [    ROW_W-1:0] head_row;
  wire [     SETS-1:0] tau_mode;
  wire [WINS*SETS-1:0] hits_next;
  wire [     WINS-1:0] tau_next;

  assign head_row = active_rows_reg[ROW_W-1:0];
  assign tau_mode = {active_mode_reg, {`BCP_NUM_EM_ONLY_SETS{1'b0}}};

  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_win
      wire [ETW-1:0] em_et = em_et_s2_reg[p*ETW+:ETW];
      wire [ETW-1:0] tau_et = tau_et_s2_reg[p*ETW+:ETW];
      wire [IW-1:0] em_iso = em_iso_s2_reg[p*IW+:IW];
      wire [IW-1:0] had_iso = had_iso_s2_reg[p*IW+:IW];
      wire [IW-1:0] core_iso = core_iso_s2_reg[p*IW+:IW];
      wire [CODE_W-1:0] concentration = s_concentration[p*CODE_W+:CODE_W];
      wire [CODE_W-1:0] width = s_width[p*CODE_W+:CODE_W];
      wire [CODE_W-1:0] had_fraction = s_had_fraction[p*CODE_W+:CODE_W];

      for (k = 0; k < SETS; k = k + 1) begin : g_set
        wire [SET_W-1:0] thr = head_row[k*SET_W+:SET_W];
        wire [TESTS-1:0] enable = active_shape_enable_reg[k*TESTS+:TESTS];
        wire iso_ok = (em_iso < thr[EM_ISO_LSB+:IW]) && (had_iso < thr[HAD_ISO_LSB+:IW]);

        // shape tests, all passed by a saturated strip
        wire concentration_ok = !enable[`BCP_SHAPE_EN_CONCENTRATION]
            || (concentration >= thr[MIN_CONC_LSB+:CODE_W]);
        wire width_ok = !enable[`BCP_SHAPE_EN_WIDTH] || (width <= thr[MAX_WIDTH_LSB+:CODE_W]);
        wire had_fraction_ok = !enable[`BCP_SHAPE_EN_HAD_FRACTION]
            || (had_fraction <= thr[MAX_HAD_FRACTION_LSB+:CODE_W]);
        wire shape_ok = s_strip_sat[p] || (concentration_ok && width_ok && had_fraction_ok);

        wire em_pass = (em_et > thr[CW-1:0]) && iso_ok && (core_iso < thr[HAD_CORE_LSB+:IW])
            && shape_ok;
        wire tau_pass = (tau_et > thr[CW-1:0]) && iso_ok;
        wire pass = tau_mode[k] ? tau_pass : em_pass;

        assign hits_next[p*SETS+k] = local_max_s2_reg[p] && (pass || sat_s2_reg[p]);
      end

      assign tau_next[p] = |(hits_next[p*SETS+:SETS] & tau_mode);
    end
  endgenerate

  reg [           WINS*SETS-1:0] hits_reg;
  reg [                WINS-1:0] tau_reg;
  reg [            WINS*ETW-1:0] em_et_reg;
  reg [            WINS*ETW-1:0] tau_et_reg;
  reg [           WINS*ROIW-1:0] roi_reg;
  reg [                WINS-1:0] local_max_reg;
  reg [                WINS-1:0] sat_reg;
  reg [                WINS-1:0] err_reg_out;
  reg [              META_W-1:0] meta_reg;
  reg [`BCP_NUM_STRIP_LINKS-1:0] strip_zeroed_reg;
  reg [          `BCP_COL_W-1:0] col_reg;
  reg                            out_valid_reg;

  always @(posedge clk) begin
    hits_reg         <= hits_next;
    tau_reg          <= tau_next;
    em_et_reg        <= em_et_s2_reg;
    tau_et_reg       <= tau_et_s2_reg;
    roi_reg          <= roi_s2_reg;
    local_max_reg    <= local_max_s2_reg;
    sat_reg          <= sat_s2_reg;
    err_reg_out      <= err_s2_reg | s_strip_link_err;
    meta_reg         <= meta_s2_reg;
    strip_zeroed_reg <= s_strip_zeroed;
    col_reg          <= col_s2_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg  <= 1'b0;
      s2_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg  <= d_valid;
      s2_valid_reg  <= s1_valid_reg;
      out_valid_reg <= s2_valid_reg;
    end
  end

  assign m_valid                                                 = out_valid_reg;
  assign m_col                                                   = col_reg;
  assign m_hits                                                  = hits_reg;
  assign m_tau                                                   = tau_reg;
  assign m_em_et                                                 = em_et_reg;
  assign m_tau_et                                                = tau_et_reg;
  assign m_roi                                                   = roi_reg;
  assign m_local_max                                             = local_max_reg;
  assign m_sat                                                   = sat_reg;
  assign m_link_err                                              = err_reg_out;
  assign {m_bunch, m_seq, m_token, m_zeroed[`BCP_NUM_LINKS-1:0]} = meta_reg;
  assign m_zeroed[`BCP_ZEROED_ALL_W-1:`BCP_NUM_LINKS]            = strip_zeroed_reg;

endmodule
