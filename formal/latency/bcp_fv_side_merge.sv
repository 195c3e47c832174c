`include "bcp_defines.vh"

module bcp_fv_side_merge (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              s_valid,
    input wire [     `BCP_WORD_INDEX_W-1:0] s_index,
    input wire [`BCP_SIDE_LINKS_DATA_W-1:0] s_data,
    input wire [   `BCP_NUM_SIDE_LINKS-1:0] s_used,
    input wire [        `BCP_OBJECTS_W-1:0] s_list_objects,
    input wire [          `BCP_MULTS_W-1:0] s_list_mults,
    input wire                              s_list_overflow,
    input wire                              s_list_tree_error,
    input wire [   `BCP_NUM_SIDE_LINKS-1:0] s_list_enable,
    input wire [          `BCP_BUNCH_W-1:0] s_bunch,
    input wire [            `BCP_SEQ_W-1:0] s_seq,
    input wire                              s_token,
    input wire                              s_delay_change
);

  localparam WORDS = `BCP_WORDS_PER_XING;
  localparam [`BCP_WORD_INDEX_W-1:0] LAST_INDEX = WORDS - 1;
  localparam [`BCP_WORD_INDEX_W-1:0] IDLE = WORDS;
  // lane word 9 in S + 11, side word 0 in S + 16
  localparam LATENCY = `BCP_SIDE_WORD0_CYCLE - 11;
  localparam DEPTH = LATENCY + WORDS - 1;
  localparam HISTORY = LATENCY + WORDS;

  wire [`BCP_WORD_W-1:0] m_side_data;
  wire                   m_side_valid;
  wire                   m_side_sof;
  wire [ `BCP_SEQ_W-1:0] m_side_seq;
  wire                   side_commit_done;

  bcp_side_merge dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_valid          (s_valid),
      .s_index          (s_index),
      .s_data           (s_data),
      .s_used           (s_used),
      .s_list_objects   (s_list_objects),
      .s_list_mults     (s_list_mults),
      .s_list_overflow  (s_list_overflow),
      .s_list_tree_error(s_list_tree_error),
      .s_list_enable    (s_list_enable),
      .s_bunch          (s_bunch),
      .s_seq            (s_seq),
      .s_token          (s_token),
      .s_delay_change   (s_delay_change),
      .m_side_data      (m_side_data),
      .m_side_valid     (m_side_valid),
      .m_side_sof       (m_side_sof),
      .m_side_seq       (m_side_seq),
      .side_commit_done (side_commit_done)
  );

  // reset in the first cycle
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // lane words 0 to 9 in consecutive cycles, a reset abandons the release
  reg [`BCP_WORD_INDEX_W-1:0] expected_reg;

  always @(posedge clk) begin
    if (!rst_n || !s_valid || s_index == LAST_INDEX) expected_reg <= IDLE;
    else expected_reg <= s_index + 1'b1;
  end

  always @(*) begin
    if (rst_n && expected_reg == IDLE) assume (!s_valid || s_index == 0);
    if (rst_n && expected_reg != IDLE) assume (s_valid && s_index == expected_reg);
  end

  // release and commit flag history, cleared by reset
  wire last_word = rst_n && s_valid && s_index == LAST_INDEX;
  reg [HISTORY:1] history_reg;
  reg [HISTORY:1] commit_reg;

  always @(posedge clk) begin
    history_reg <= {history_reg[HISTORY-1:1], last_word} & {HISTORY{rst_n}};
    commit_reg  <= {commit_reg[HISTORY-1:1], last_word && s_token && s_delay_change} & {HISTORY{rst_n}};
  end

  always @(*) begin
    if (started_reg) begin
      assert (m_side_sof == history_reg[LATENCY]);
      assert (m_side_valid == |history_reg[DEPTH:LATENCY]);
      assert (m_side_valid || m_side_data == {`BCP_WORD_W{1'b0}});
      assert (side_commit_done == commit_reg[DEPTH]);
      cover (m_side_sof && history_reg[LATENCY+WORDS]);
      cover (side_commit_done && history_reg[LATENCY-1]);
    end
  end

endmodule
