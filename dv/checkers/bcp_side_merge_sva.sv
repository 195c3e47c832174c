`include "bcp_defines.vh"

module bcp_side_merge_sva (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                s_valid,
    input logic [                       `BCP_WORD_INDEX_W-1:0] s_index,
    input logic [                     `BCP_NUM_SIDE_LINKS-1:0] s_used,
    input logic [                     `BCP_NUM_SIDE_LINKS-1:0] s_list_enable,
    input logic [                             `BCP_WORD_W-1:0] m_side_data,
    input logic                                                m_side_valid,
    input logic                                                m_side_sof,
    input logic [                              `BCP_SEQ_W-1:0] m_side_seq,
    input logic                                                side_commit_done,
    input logic                                                rank_valid,
    input logic [                     `BCP_NUM_SIDE_LINKS-1:0] used,
    input logic [`BCP_SIDE_MERGE_OBJECTS*`BCP_SIDE_RANK_W-1:0] rank
);

  localparam int WORDS = `BCP_WORDS_PER_XING;
  localparam int LAST = WORDS - 1;
  localparam int OBJECTS = `BCP_NUM_OBJECTS;
  localparam int CANDIDATES = `BCP_SIDE_MERGE_OBJECTS;
  localparam int RANK_W = `BCP_SIDE_RANK_W;
  // lane word 9 to side word 0
  localparam int WORD0_DELAY = 5;

  // key, then chip id and group index, lower first
  function automatic logic [24:0] order(logic [63:0] word);
    return {word[56] ? word[47:36] : word[35:24], ~word[55:48], ~word[7:6], ~word[4:2]};
  endfunction

  // ranks of the candidates of used lists are distinct and below their number
  function automatic logic ranks_ok(logic [CANDIDATES*RANK_W-1:0] ranks, logic [1:0] lists);
    int in_use = OBJECTS * (1 + lists[0] + lists[1]);
    for (int y = 0; y < CANDIDATES; y++) begin
      if (y >= OBJECTS && !lists[y/OBJECTS-1]) continue;
      if (ranks[y*RANK_W+:RANK_W] >= in_use) return 1'b0;
      for (int z = y + 1; z < CANDIDATES; z++) begin
        if (!lists[z/OBJECTS-1]) continue;
        if (ranks[y*RANK_W+:RANK_W] == ranks[z*RANK_W+:RANK_W]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // words of the current frame already sent
  int unsigned sent;
  int unsigned since_reset;
  logic [63:0] previous;

  always_ff @(posedge clk) begin
    if (!rst_n) sent <= 0;
    else if (m_side_sof) sent <= 1;
    else if (m_side_valid) sent <= sent + 1;
    else sent <= 0;
    previous <= m_side_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < WORDS) since_reset <= since_reset + 1;
  end

  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too

  // lane words come in order, usage only for enabled inputs
  a_index_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_valid && s_index != 0 && since_reset > 0 |-> $past(
      s_valid
  ) && $past(
      s_index
  ) + 1 == s_index);

  a_index_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_valid |-> s_index <= LAST);

  a_used_enabled :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_valid && s_index == LAST |-> (s_used & ~s_list_enable) == 0);

  // framing
  a_sof_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_side_sof |-> m_side_valid);

  a_sof_between_frames :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_side_sof |-> sent == 0 || sent == WORDS);

  a_word_in_frame :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_side_valid && !m_side_sof |-> sent >= 1 && sent < WORDS);

  a_frame_complete :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) sent >= 1 && sent < WORDS |-> m_side_valid && !m_side_sof);

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !m_side_valid |-> m_side_data == 0);

  a_word0_cycle :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) since_reset > WORD0_DELAY |-> m_side_sof == $past(
      s_valid && s_index == LAST, WORD0_DELAY
  ));

  a_seq_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_side_valid && !m_side_sof |-> m_side_seq == $past(
      m_side_seq
  ));

  a_done_last_word :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) side_commit_done |-> m_side_valid && sent == LAST);

  a_word9_high_zero :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_side_valid && sent == LAST |-> m_side_data[63:32] == 0);

  // slots in the side order, objects first and zero words after
  a_slot_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_side_valid && sent >= 2 && sent <= OBJECTS && m_side_data[0] |-> previous[0] && order(
      previous
  ) >= order(
      m_side_data
  ));

  a_slot_zero_after :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_side_valid && sent >= 2 && sent <= OBJECTS && !previous[0] |-> m_side_data == 0);

  a_ranks_distinct :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rank_valid |-> ranks_ok(
      rank, used
  ));

endmodule

bind bcp_side_merge bcp_side_merge_sva u_side_merge_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_valid         (s_valid),
    .s_index         (s_index),
    .s_used          (s_used),
    .s_list_enable   (s_list_enable),
    .m_side_data     (m_side_data),
    .m_side_valid    (m_side_valid),
    .m_side_sof      (m_side_sof),
    .m_side_seq      (m_side_seq),
    .side_commit_done(side_commit_done),
    .rank_valid      (rank_valid_reg),
    .used            (used_reg),
    .rank            (rank)
);
