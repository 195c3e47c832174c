`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

module bcp_pulse_sample_checker (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 phase_zero,
    input logic                                 run_restart,
    input logic                                 xing_record,
    input logic [`BCP_PULSE_SAMPLE_PHASE_W-1:0] sample_phase,
    input logic                                 phase_change,
    input logic                                 play_enable,
    input logic [   `BCP_PULSE_CROSSINGS_W-1:0] play_length,
    input logic                                 play_active,
    input logic                                 play_en,
    input logic                                 play_read,
    input logic                                 m_word_valid,
    input logic [  `BCP_PULSE_WORD_INDEX_W-1:0] m_word_index,
    input logic [       `BCP_PULSE_GROUP_W-1:0] m_word_data,
    input logic                                 m_word_run_start,
    input logic                                 m_word_prev_bad,
    input logic [              `BCP_WORD_W-1:0] m_spy_word,
    input logic                                 m_bad_valid,
    input logic                                 m_bad_run_start
);

  // cycles since the last phase_zero, and whether the crossing was recorded
  logic       started;
  logic [4:0] phase;
  logic       recorded;
  logic [4:0] since_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started   <= 1'b0;
      phase     <= 5'd0;
      recorded  <= 1'b0;
      since_bad <= 5'd31;
    end else begin
      started   <= started || phase_zero;
      phase     <= phase_zero ? 5'd1 : (phase == 5'd31 ? phase : phase + 5'd1);
      recorded  <= (recorded && !phase_zero) || (xing_record && !phase_zero);
      since_bad <= m_bad_valid ? 5'd1 : (since_bad == 5'd31 ? since_bad : since_bad + 5'd1);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // inputs from control
  a_first_strobe_restarts :
  assert property (phase_zero && !started |-> run_restart);
  a_phase_zero_in_phase :
  assert property (phase_zero && !run_restart |-> phase == 5'd10);
  a_crossing_ends :
  assert property (started && !phase_zero |-> phase < 5'd10);
  a_record_in_phase_six :
  assert property (xing_record |-> started && phase == 5'd6);
  // a restarting strobe in phase 6 takes the record's cycle, and the crossing has no record
  a_record_each_crossing :
  assert property (started && phase == 5'd6 && !recorded && !phase_zero |-> xing_record);
  a_record_not_at_restart :
  assert property (xing_record |-> !phase_zero);
  a_change_with_record :
  assert property (phase_change |-> xing_record);
  a_sample_phase_range :
  assert property (sample_phase <= `BCP_PULSE_SAMPLE_PHASE_MAX);
  a_play_length_range :
  assert property (play_enable || play_active |->
      play_length >= 1 && play_length <= `BCP_PULSE_MAX_CROSSINGS);
  a_play_length_stable :
  assert property (play_active |-> $stable(play_length));

  // register access never meets a played word
  a_buffer_access_idle :
  assert property (play_en |-> !play_read && !play_enable && !play_active);

  // words of a crossing leave in order, back to back
  a_word_order :
  assert property (m_word_valid && m_word_index != 0 |-> $past(
      m_word_valid
  ) && $past(
      m_word_index
  ) == m_word_index - 1'b1);
  // after a reset of one cycle, $past still holds the words from before it
  a_word_run :
  assert property ($past(
      rst_n
  ) && $past(
      m_word_valid
  ) && $past(
      m_word_index
  ) != 3'd7 |-> m_word_valid);
  a_word_flags_stable :
  assert property (m_word_valid && m_word_index != 0 |-> $stable(
      m_word_run_start
  ) && $stable(
      m_word_prev_bad
  ));
  a_word_idle :
  assert property (!m_word_valid |-> m_word_data == '0 && m_spy_word == '0 &&
      !m_word_run_start && !m_word_prev_bad);

  // spy word layout
  a_spy_data :
  assert property (m_word_valid |-> m_spy_word[`BCP_PULSE_GROUP_W-1:0] == m_word_data &&
      !m_spy_word[`BCP_WORD_W-1]);
  a_spy_invalid_zero :
  assert property (m_word_valid && !m_spy_word[`BCP_PULSE_SPY_VALID_BIT] |->
      m_word_data == '0 && !m_spy_word[`BCP_PULSE_SPY_SOF_BIT]);
  a_played_sof_first :
  assert property (m_word_valid && m_spy_word[`BCP_PULSE_SPY_PLAYED_BIT] &&
      m_spy_word[`BCP_PULSE_SPY_VALID_BIT] |-> m_spy_word[`BCP_PULSE_SPY_SOF_BIT] == (m_word_index == 0));

  // one bad flag per recorded crossing, nine cycles after its first word
  a_bad_after_words :
  assert property (m_bad_valid |-> $past(
      m_word_valid && m_word_index == 0, 9
  ) && $past(
      m_word_run_start, 9
  ) == m_bad_run_start);
  a_bad_spacing :
  assert property (m_bad_valid |-> since_bad >= 5'd7);

endmodule

bind bcp_pulse_sample bcp_pulse_sample_checker u_pulse_sample_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .phase_zero      (phase_zero),
    .run_restart     (run_restart),
    .xing_record     (xing_record),
    .sample_phase    (sample_phase),
    .phase_change    (phase_change),
    .play_enable     (play_enable),
    .play_length     (play_length),
    .play_active     (play_active),
    .play_en         (play_en),
    .play_read       (play_read),
    .m_word_valid    (m_word_valid),
    .m_word_index    (m_word_index),
    .m_word_data     (m_word_data),
    .m_word_run_start(m_word_run_start),
    .m_word_prev_bad (m_word_prev_bad),
    .m_spy_word      (m_spy_word),
    .m_bad_valid     (m_bad_valid),
    .m_bad_run_start (m_bad_run_start)
);
