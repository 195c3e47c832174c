`include "bcp_defines.vh"

module bcp_fv_sum_engine (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_image_valid,
    input wire [  `BCP_IMAGE_W-1:0] s_image_towers,
    input wire [  `BCP_IMAGE_W-1:0] s_image_raw,
    input wire [  `BCP_NUM_POS-1:0] s_image_link_err,
    input wire [  `BCP_BUNCH_W-1:0] s_image_bunch,
    input wire [    `BCP_SEQ_W-1:0] s_image_seq,
    input wire                      s_image_token,
    input wire [`BCP_NUM_LINKS-1:0] s_image_zeroed
);

  localparam WORDS = `BCP_WORDS_PER_XING;
  localparam COLS = `BCP_NUM_COLS;
  localparam LATENCY = 5;
  localparam DEPTH = LATENCY + COLS - 1;
  localparam HISTORY = LATENCY + WORDS;

  wire                                   valid;
  wire [                 `BCP_COL_W-1:0] col;
  wire [            `BCP_EM_PAIRS_W-1:0] em_pairs;
  wire [           `BCP_HAD_CORES_W-1:0] had_core;
  wire [               `BCP_RINGS_W-1:0] em_ring;
  wire [               `BCP_RINGS_W-1:0] had_ring;
  wire [             `BCP_ROI_COL_W-1:0] roi_prev;
  wire [             `BCP_ROI_COL_W-1:0] roi_cur;
  wire [             `BCP_ROI_COL_W-1:0] roi_next;
  wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] roi_core;
  wire [           `BCP_WIN_PER_COL-1:0] sat;
  wire [           `BCP_WIN_PER_COL-1:0] link_err;
  wire [               `BCP_BUNCH_W-1:0] bunch;
  wire [                 `BCP_SEQ_W-1:0] seq;
  wire                                   token;
  wire [             `BCP_NUM_LINKS-1:0] zeroed;

  bcp_sum_engine dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_image_valid   (s_image_valid),
      .s_image_towers  (s_image_towers),
      .s_image_raw     (s_image_raw),
      .s_image_link_err(s_image_link_err),
      .s_image_bunch   (s_image_bunch),
      .s_image_seq     (s_image_seq),
      .s_image_token   (s_image_token),
      .s_image_zeroed  (s_image_zeroed),
      .m_valid         (valid),
      .m_col           (col),
      .m_em_pairs      (em_pairs),
      .m_had_core      (had_core),
      .m_em_ring       (em_ring),
      .m_had_ring      (had_ring),
      .m_roi_prev      (roi_prev),
      .m_roi_cur       (roi_cur),
      .m_roi_next      (roi_next),
      .m_roi_core      (roi_core),
      .m_sat           (sat),
      .m_link_err      (link_err),
      .m_bunch         (bunch),
      .m_seq           (seq),
      .m_token         (token),
      .m_zeroed        (zeroed)
  );

  // reset in the first cycle
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // images at least one crossing apart
  reg [3:0] since_reg;

  always @(posedge clk) begin
    if (!rst_n) since_reg <= WORDS;
    else if (s_image_valid) since_reg <= 4'd1;
    else if (since_reg < WORDS) since_reg <= since_reg + 4'd1;
  end

  always @(*) begin
    if (rst_n && s_image_valid) assume (since_reg >= WORDS);
  end

  // image history, cleared by reset
  reg [HISTORY:1] history_reg;
  integer c;

  always @(posedge clk) begin
    history_reg <= {history_reg[HISTORY-1:1], rst_n && s_image_valid} & {HISTORY{rst_n}};
  end

  always @(*) begin
    if (started_reg) begin
      assert (valid == |history_reg[DEPTH:LATENCY]);
      for (c = 0; c < COLS; c = c + 1) begin
        if (history_reg[LATENCY+c]) assert (col == c);
      end
      cover (valid && col == 0 && history_reg[HISTORY]);
    end
  end

endmodule
