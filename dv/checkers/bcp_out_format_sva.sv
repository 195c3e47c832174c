`include "bcp_defines.vh"

module bcp_out_format_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_valid,
    input logic                  s_token,
    input logic                  m_result_valid,
    input logic                  m_result_sof,
    input logic [`BCP_SEQ_W-1:0] m_result_seq,
    input logic                  commit_done,
    input logic                  s_jet_valid,
    input logic                  s_energy_valid,
    input logic                  m_jet_valid,
    input logic                  m_jet_sof
);

  localparam int WORDS = `BCP_WORDS_PER_XING;

  // words of the current frame already sent
  int unsigned sent;
  int unsigned since_input;
  logic        input_seen;
  logic        token;

  always_ff @(posedge clk) begin
    if (!rst_n) sent <= 0;
    else if (m_result_sof) sent <= 1;
    else if (m_result_valid) sent <= sent + 1;
    else sent <= 0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_seen  <= 1'b0;
      since_input <= 0;
    end else if (s_valid) begin
      input_seen  <= 1'b1;
      since_input <= 1;
      token       <= s_token;
    end else if (since_input < WORDS) begin
      since_input <= since_input + 1;
    end
  end

  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too
  a_input_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_valid && input_seen |-> since_input >= WORDS);

  a_sof_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_result_sof |-> m_result_valid);

  a_sof_between_frames :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_result_sof |-> sent == 0 || sent == WORDS);

  a_word_in_frame :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_result_valid && !m_result_sof |-> sent >= 1 && sent < WORDS);

  a_frame_complete :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) sent >= 1 && sent < WORDS |-> m_result_valid && !m_result_sof);

  a_seq_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_result_valid && !m_result_sof |-> m_result_seq == $past(
      m_result_seq
  ));

  a_done_last_word :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) commit_done |-> m_result_valid && sent == WORDS - 1 && token);

  a_sof_follows_input :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_result_sof |-> $past(s_valid));

  // jets and energy sums arrive with the objects, and both frames leave together
  a_jet_input_with_objects :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_jet_valid == s_valid);

  a_energy_input_with_objects :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_energy_valid == s_valid);

  a_jet_frame_with_result :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_jet_valid == m_result_valid && m_jet_sof == m_result_sof);

endmodule

bind bcp_out_format bcp_out_format_sva u_out_format_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_token       (s_token),
    .m_result_valid(m_result_valid),
    .m_result_sof  (m_result_sof),
    .m_result_seq  (m_result_seq),
    .commit_done   (commit_done),
    .s_jet_valid   (s_jet_valid),
    .s_energy_valid(s_energy_valid),
    .m_jet_valid   (m_jet_valid),
    .m_jet_sof     (m_jet_sof)
);
