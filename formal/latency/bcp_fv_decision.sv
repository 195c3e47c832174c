`include "bcp_defines.vh"

module bcp_fv_decision (
    input wire                                   clk,
    input wire                                   rst_n,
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
    input wire [         `BCP_SHAPE_CODES_W-1:0] s_concentration,
    input wire [         `BCP_SHAPE_CODES_W-1:0] s_width,
    input wire [         `BCP_SHAPE_CODES_W-1:0] s_had_fraction,
    input wire [           `BCP_WIN_PER_COL-1:0] s_strip_sat,
    input wire [           `BCP_WIN_PER_COL-1:0] s_strip_link_err,
    input wire [       `BCP_NUM_STRIP_LINKS-1:0] s_strip_zeroed,
    input wire [            `BCP_REG_ADDR_W-1:0] s_reg_addr,
    input wire [            `BCP_REG_DATA_W-1:0] s_reg_wdata,
    input wire                                   s_reg_write,
    input wire                                   s_reg_read,
    input wire                                   s_reg_sel
);

  localparam LATENCY = 5;
  localparam HISTORY = LATENCY + 1;

  wire                                   valid;
  wire [                 `BCP_COL_W-1:0] col;
  wire [                `BCP_HITS_W-1:0] hits;
  wire [           `BCP_WIN_PER_COL-1:0] tau;
  wire [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] em_et;
  wire [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] tau_et;
  wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] roi;
  wire [           `BCP_WIN_PER_COL-1:0] local_max;
  wire [           `BCP_WIN_PER_COL-1:0] sat;
  wire [           `BCP_WIN_PER_COL-1:0] link_err;
  wire [               `BCP_BUNCH_W-1:0] bunch;
  wire [                 `BCP_SEQ_W-1:0] seq;
  wire                                   token;
  wire [          `BCP_ZEROED_ALL_W-1:0] zeroed;
  wire [            `BCP_COL_BINS_W-1:0] col_bin_shadow;
  wire [            `BCP_REG_DATA_W-1:0] reg_rdata;
  wire                                   reg_ack;
  wire                                   reg_err;

  bcp_decision dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_valid         (s_valid),
      .s_col           (s_col),
      .s_em_pairs      (s_em_pairs),
      .s_had_core      (s_had_core),
      .s_em_ring       (s_em_ring),
      .s_had_ring      (s_had_ring),
      .s_roi_prev      (s_roi_prev),
      .s_roi_cur       (s_roi_cur),
      .s_roi_next      (s_roi_next),
      .s_roi_core      (s_roi_core),
      .s_sat           (s_sat),
      .s_link_err      (s_link_err),
      .s_bunch         (s_bunch),
      .s_seq           (s_seq),
      .s_token         (s_token),
      .s_zeroed        (s_zeroed),
      .commit_pending  (commit_pending),
      .s_concentration (s_concentration),
      .s_width         (s_width),
      .s_had_fraction  (s_had_fraction),
      .s_strip_sat     (s_strip_sat),
      .s_strip_link_err(s_strip_link_err),
      .s_strip_zeroed  (s_strip_zeroed),
      .m_valid         (valid),
      .m_col           (col),
      .m_hits          (hits),
      .m_tau           (tau),
      .m_em_et         (em_et),
      .m_tau_et        (tau_et),
      .m_roi           (roi),
      .m_local_max     (local_max),
      .m_sat           (sat),
      .m_link_err      (link_err),
      .m_bunch         (bunch),
      .m_seq           (seq),
      .m_token         (token),
      .m_zeroed        (zeroed),
      .m_col_bin_shadow(col_bin_shadow),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_write     (s_reg_write),
      .s_reg_read      (s_reg_read),
      .s_reg_sel       (s_reg_sel),
      .m_reg_rdata     (reg_rdata),
      .m_reg_ack       (reg_ack),
      .m_reg_err       (reg_err)
  );

  // reset in the first cycle
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // column history; the input is left free, so no spacing is assumed
  reg [             HISTORY:1] history_reg;
  reg [LATENCY*`BCP_COL_W-1:0] col_history_reg;

  always @(posedge clk) begin
    history_reg <= {history_reg[HISTORY-1:1], rst_n && s_valid} & {HISTORY{rst_n}};
    col_history_reg <= {col_history_reg[(LATENCY-1)*`BCP_COL_W-1:0], s_col};
  end

  always @(*) begin
    if (started_reg) begin
      assert (valid == history_reg[LATENCY]);
      if (valid) assert (col == col_history_reg[(LATENCY-1)*`BCP_COL_W+:`BCP_COL_W]);
      cover (valid && history_reg[HISTORY]);
    end
  end

endmodule
