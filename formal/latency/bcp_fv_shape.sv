`include "bcp_defines.vh"

module bcp_fv_shape (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            s_image_valid,
    input wire [  `BCP_STRIP_IMAGE_W-1:0] s_strips,
    input wire [  `BCP_NUM_STRIP_POS-1:0] s_strip_link_error,
    input wire [`BCP_NUM_STRIP_LINKS-1:0] s_zeroed,
    input wire [        `BCP_IMAGE_W-1:0] s_towers
);

  localparam WORDS = `BCP_WORDS_PER_XING;
  localparam COLS = `BCP_NUM_COLS;
  localparam ZW = `BCP_NUM_STRIP_LINKS;
  localparam LATENCY = 9;
  localparam DEPTH = LATENCY + COLS - 1;
  localparam HISTORY = LATENCY + WORDS;

  wire                          valid;
  wire [        `BCP_COL_W-1:0] col;
  wire [`BCP_SHAPE_CODES_W-1:0] concentration;
  wire [`BCP_SHAPE_CODES_W-1:0] width;
  wire [`BCP_SHAPE_CODES_W-1:0] had_fraction;
  wire [  `BCP_WIN_PER_COL-1:0] strip_sat;
  wire [  `BCP_WIN_PER_COL-1:0] link_error;
  wire [                ZW-1:0] zeroed;

  bcp_shape dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_image_valid     (s_image_valid),
      .s_strips          (s_strips),
      .s_strip_link_error(s_strip_link_error),
      .s_zeroed          (s_zeroed),
      .s_towers          (s_towers),
      .m_valid           (valid),
      .m_col             (col),
      .m_concentration   (concentration),
      .m_width           (width),
      .m_had_fraction    (had_fraction),
      .m_strip_sat       (strip_sat),
      .m_link_error      (link_error),
      .m_zeroed          (zeroed)
  );

  // reset in the first cycle
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // images at least one crossing apart, as the strip mapper sends them
  reg [3:0] since_reg;

  always @(posedge clk) begin
    if (!rst_n) since_reg <= WORDS;
    else if (s_image_valid) since_reg <= 4'd1;
    else if (since_reg < WORDS) since_reg <= since_reg + 4'd1;
  end

  always @(*) begin
    if (rst_n && s_image_valid) assume (since_reg >= WORDS);
  end

  // image history with its zeroed links, cleared by reset
  reg [   HISTORY:1] history_reg;
  reg [DEPTH*ZW-1:0] zeroed_history_reg;
  integer c;

  always @(posedge clk) begin
    history_reg <= {history_reg[HISTORY-1:1], rst_n && s_image_valid} & {HISTORY{rst_n}};
    zeroed_history_reg <= {zeroed_history_reg[(DEPTH-1)*ZW-1:0], s_zeroed};
  end

  // column c of every image in cycle I + 9 + c, with the zeroed links of its image
  always @(*) begin
    if (started_reg) begin
      assert (valid == |history_reg[DEPTH:LATENCY]);
      for (c = 0; c < COLS; c = c + 1) begin
        if (history_reg[LATENCY+c]) begin
          assert (col == c);
          assert (zeroed == zeroed_history_reg[(LATENCY+c-1)*ZW+:ZW]);
        end
      end
      cover (valid && col == 0 && history_reg[HISTORY]);
    end
  end

endmodule
