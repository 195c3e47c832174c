`include "bcp_defines.vh"

module bcp_fv_object_sel (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   s_valid,
    input wire [                 `BCP_COL_W-1:0] s_col,
    input wire [                `BCP_HITS_W-1:0] s_hits,
    input wire [           `BCP_WIN_PER_COL-1:0] s_tau,
    input wire [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] s_em_et,
    input wire [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] s_tau_et,
    input wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] s_roi,
    input wire [           `BCP_WIN_PER_COL-1:0] s_local_max,
    input wire [           `BCP_WIN_PER_COL-1:0] s_sat,
    input wire [           `BCP_WIN_PER_COL-1:0] s_link_err,
    input wire [               `BCP_BUNCH_W-1:0] s_bunch,
    input wire [                 `BCP_SEQ_W-1:0] s_seq,
    input wire                                   s_token,
    input wire [             `BCP_NUM_LINKS-1:0] s_zeroed
);

  localparam WORDS = `BCP_WORDS_PER_XING;
  localparam [`BCP_COL_W-1:0] LAST_COL = `BCP_NUM_COLS - 1;
  localparam LATENCY = 11;
  localparam HISTORY = LATENCY + WORDS;

  wire                      valid;
  wire [`BCP_OBJECTS_W-1:0] objects;
  wire [  `BCP_MULTS_W-1:0] mults;
  wire                      overflow;
  wire [  `BCP_BUNCH_W-1:0] bunch;
  wire [    `BCP_SEQ_W-1:0] seq;
  wire                      token;
  wire [`BCP_NUM_LINKS-1:0] zeroed;

  bcp_object_sel dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .s_col      (s_col),
      .s_hits     (s_hits),
      .s_tau      (s_tau),
      .s_em_et    (s_em_et),
      .s_tau_et   (s_tau_et),
      .s_roi      (s_roi),
      .s_local_max(s_local_max),
      .s_sat      (s_sat),
      .s_link_err (s_link_err),
      .s_bunch    (s_bunch),
      .s_seq      (s_seq),
      .s_token    (s_token),
      .s_zeroed   (s_zeroed),
      .m_valid    (valid),
      .m_objects  (objects),
      .m_mults    (mults),
      .m_overflow (overflow),
      .m_bunch    (bunch),
      .m_seq      (seq),
      .m_token    (token),
      .m_zeroed   (zeroed)
  );

  // reset in the first cycle
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // columns 0 to 7 back to back, column 0 at least one crossing after the previous one
  reg                   busy_reg;
  reg  [`BCP_COL_W-1:0] next_reg;
  reg  [           3:0] since_reg;
  wire                  first_col = rst_n && s_valid && s_col == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      next_reg  <= {`BCP_COL_W{1'b0}};
      since_reg <= WORDS;
    end else begin
      if (s_valid) begin
        busy_reg <= s_col != LAST_COL;
        next_reg <= s_col + 1'b1;
      end
      if (first_col) since_reg <= 4'd1;
      else if (since_reg < WORDS) since_reg <= since_reg + 4'd1;
    end
  end

  always @(*) begin
    if (rst_n && busy_reg) assume (s_valid && s_col == next_reg);
    if (rst_n && !busy_reg && s_valid) assume (s_col == 0 && since_reg >= WORDS);
  end

  // column 0 history, cleared by reset
  reg [HISTORY:1] history_reg;

  always @(posedge clk) begin
    history_reg <= {history_reg[HISTORY-1:1], first_col} & {HISTORY{rst_n}};
  end

  always @(*) begin
    if (started_reg) begin
      assert (valid == history_reg[LATENCY]);
      cover (valid && history_reg[HISTORY]);
    end
  end

endmodule
