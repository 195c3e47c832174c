`include "bcp_defines.vh"

module bcp_fv_pileup (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            s_image_valid,
    input wire [        `BCP_IMAGE_W-1:0] s_image_towers,
    input wire [        `BCP_NUM_POS-1:0] s_image_live,
    input wire [        `BCP_NUM_POS-1:0] s_image_link_err,
    input wire [        `BCP_BUNCH_W-1:0] s_image_bunch,
    input wire [          `BCP_SEQ_W-1:0] s_image_seq,
    input wire                            s_image_token,
    input wire [      `BCP_NUM_LINKS-1:0] s_image_zeroed,
    input wire [  `BCP_STRIP_IMAGE_W-1:0] s_strip_strips,
    input wire [  `BCP_NUM_STRIP_POS-1:0] s_strip_link_error,
    input wire [`BCP_NUM_STRIP_LINKS-1:0] s_strip_zeroed,
    input wire [     `BCP_COL_BINS_W-1:0] s_col_bin_shadow,
    input wire [     `BCP_REG_ADDR_W-1:0] s_reg_addr,
    input wire [     `BCP_REG_DATA_W-1:0] s_reg_wdata,
    input wire                            s_reg_write,
    input wire                            s_reg_read,
    input wire                            s_reg_sel
);

  localparam WORDS = `BCP_WORDS_PER_XING;
  localparam LATENCY = `BCP_PU_STAGES;
  localparam HISTORY = LATENCY + WORDS;

  wire                            valid;
  wire [        `BCP_IMAGE_W-1:0] towers;
  wire [        `BCP_IMAGE_W-1:0] raw;
  wire [        `BCP_NUM_POS-1:0] link_err;
  wire [        `BCP_BUNCH_W-1:0] bunch;
  wire [          `BCP_SEQ_W-1:0] seq;
  wire                            token;
  wire [      `BCP_NUM_LINKS-1:0] zeroed;
  wire [  `BCP_STRIP_IMAGE_W-1:0] strips;
  wire [  `BCP_NUM_STRIP_POS-1:0] strip_link_error;
  wire [`BCP_NUM_STRIP_LINKS-1:0] strip_zeroed;
  wire [     `BCP_REG_DATA_W-1:0] reg_rdata;
  wire                            reg_ack;
  wire                            reg_err;

  bcp_pileup dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_image_valid     (s_image_valid),
      .s_image_towers    (s_image_towers),
      .s_image_live      (s_image_live),
      .s_image_link_err  (s_image_link_err),
      .s_image_bunch     (s_image_bunch),
      .s_image_seq       (s_image_seq),
      .s_image_token     (s_image_token),
      .s_image_zeroed    (s_image_zeroed),
      .s_strip_strips    (s_strip_strips),
      .s_strip_link_error(s_strip_link_error),
      .s_strip_zeroed    (s_strip_zeroed),
      .s_col_bin_shadow  (s_col_bin_shadow),
      .m_image_valid     (valid),
      .m_image_towers    (towers),
      .m_image_raw       (raw),
      .m_image_link_err  (link_err),
      .m_image_bunch     (bunch),
      .m_image_seq       (seq),
      .m_image_token     (token),
      .m_image_zeroed    (zeroed),
      .m_strip_strips    (strips),
      .m_strip_link_error(strip_link_error),
      .m_strip_zeroed    (strip_zeroed),
      .s_reg_addr        (s_reg_addr),
      .s_reg_wdata       (s_reg_wdata),
      .s_reg_write       (s_reg_write),
      .s_reg_read        (s_reg_read),
      .s_reg_sel         (s_reg_sel),
      .m_reg_rdata       (reg_rdata),
      .m_reg_ack         (reg_ack),
      .m_reg_err         (reg_err)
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

  // one register request at a time, as control issues them
  wire request = s_reg_sel && (s_reg_write || s_reg_read);
  reg  request_reg;
  reg  pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg <= 1'b0;
      pending_reg <= 1'b0;
    end else begin
      request_reg <= request;
      pending_reg <= (pending_reg || request) && !reg_ack;
    end
  end

  always @(*) begin
    if (rst_n && pending_reg) assume (!request);
  end

  // image and token history, cleared by reset
  reg  [HISTORY:1] history_reg;
  reg  [HISTORY:1] token_history_reg;
  reg              last_token_reg;
  wire             expected_token;

  always @(posedge clk) begin
    history_reg <= {history_reg[HISTORY-1:1], rst_n && s_image_valid} & {HISTORY{rst_n}};
    token_history_reg <= {token_history_reg[HISTORY-1:1], rst_n && s_image_valid && s_image_token}
        & {HISTORY{rst_n}};
  end

  assign expected_token = history_reg[LATENCY] ? token_history_reg[LATENCY] : last_token_reg;

  always @(posedge clk) begin
    if (!rst_n) last_token_reg <= 1'b0;
    else last_token_reg <= expected_token;
  end

  always @(*) begin
    if (started_reg) begin
      assert (valid == history_reg[LATENCY]);
      assert (token == expected_token);
      assert (reg_ack == request_reg);
      if (!reg_ack) assert (reg_rdata == {`BCP_REG_DATA_W{1'b0}});
      if (reg_err) assert (reg_ack);
      cover (valid && token && history_reg[HISTORY]);
    end
  end

endmodule
