`include "bcp_pulse_defines.vh"

module bcp_pulse_filter_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_word_valid,
    input logic [  2:0] s_word_index,
    input logic [ 59:0] s_word_data,
    input logic         s_word_run_start,
    input logic         s_word_prev_bad,
    input logic [179:0] filter_coefs,
    input logic [  5:0] s_choice,
    input logic         m_peak_valid,
    input logic [  2:0] m_peak_index,
    input logic [359:0] m_peak_samples,
    input logic [341:0] m_peak_filter,
    input logic [  5:0] m_peak_choice
);

  localparam int LANES = `BCP_PULSE_LANES;
  localparam int SW = `BCP_PULSE_SAMPLE_W;
  localparam int FW = `BCP_PULSE_FILTER_W;
  localparam int XW = `BCP_PULSE_HISTORY_SAMPLES * SW;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // cycles since reset, so that no property looks back across it
  int unsigned age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < 64) age <= age + 1;
  end

  function automatic int sample_at(logic [359:0] samples, int lane, int position);
    return int'(samples[lane*XW+position*SW+:SW]);
  endfunction

  function automatic int filter_at(logic [341:0] filters, int lane, int position);
    return int'($signed(filters[lane*3*FW+position*FW+:FW]));
  endfunction

  // f(n + 1) from the coefficients and new samples taken four cycles earlier
  // and the history now at the output
  function automatic bit sums_match(logic [341:0] filters, logic [359:0] samples,
                                    logic [179:0] coefs, logic [59:0] data);
    for (int lane = 0; lane < LANES; lane++) begin
      int sum = 0;
      for (int tap = 0; tap < 4; tap++)
      sum += int'($signed(coefs[lane*30+tap*6+:6])) * sample_at(samples, lane, tap + 2);
      sum += int'($signed(coefs[lane*30+24+:6])) * int'(data[lane*SW+:SW]);
      if (filter_at(filters, lane, 2) != sum) return 1'b0;
    end
    return 1'b1;
  endfunction

  // a run start leaves nothing of the old history
  function automatic bit history_clear(logic [359:0] samples, logic [341:0] filters,
                                       logic [5:0] choices);
    for (int lane = 0; lane < LANES; lane++)
    if (filter_at(filters, lane, 0) != 0 || filter_at(filters, lane, 1) != 0) return 1'b0;
    return samples == '0 && choices == '0;
  endfunction

  function automatic bit newest_clear(logic [359:0] samples);
    for (int lane = 0; lane < LANES; lane++) if (sample_at(samples, lane, 5) != 0) return 1'b0;
    return 1'b1;
  endfunction

  // the same entry one turn later: one sample and one filter value shifted in
  function automatic bit shifted(logic [359:0] samples, logic [341:0] filters,
                                 logic [359:0] samples_before, logic [341:0] filters_before,
                                 logic [59:0] data_before);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int position = 0; position < 5; position++)
      if (sample_at(samples, lane, position) != sample_at(samples_before, lane, position + 1))
        return 1'b0;
      if (sample_at(samples, lane, 5) != int'(data_before[lane*SW+:SW])) return 1'b0;
      if (filter_at(filters, lane, 0) != filter_at(filters_before, lane, 1)) return 1'b0;
      if (filter_at(filters, lane, 1) != filter_at(filters_before, lane, 2)) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_group_latency :
  assert property (age >= 4 |-> m_peak_valid == $past(s_word_valid, 4))
  else
    $error(
        "filter output valid %b four cycles after word valid %b",
        m_peak_valid,
        $past(
            s_word_valid, 4
        )
    );

  a_group_index :
  assert property (age >= 4 && m_peak_valid |-> m_peak_index == $past(s_word_index, 4))
  else $error("filter output group %0d, word group %0d", m_peak_index, $past(s_word_index, 4));

  a_filter_sum :
  assert property (age >= 4 && m_peak_valid |-> sums_match(
      m_peak_filter, m_peak_samples, $past(filter_coefs, 4), $past(s_word_data, 4)
  ))
  else $error("f(n + 1) is not the sum of the coefficients times the samples");

  a_run_start_clears :
  assert property (age >= 4 && m_peak_valid && $past(
      s_word_run_start, 4
  ) |-> history_clear(
      m_peak_samples, m_peak_filter, m_peak_choice
  ))
  else $error("history left after a run start");

  a_prev_bad_clears :
  assert property (age >= 4 && m_peak_valid && $past(
      s_word_prev_bad, 4
  ) |-> newest_clear(
      m_peak_samples
  ))
  else $error("x(m - 1) of a bad crossing not zeroed");

  a_ring_turn :
  assert property (age >= 14 && m_peak_valid && $past(
      m_peak_valid, 10
  ) && !$past(
      s_word_run_start, 4
  ) && !$past(
      s_word_prev_bad, 4
  ) |-> shifted(
      m_peak_samples,
      m_peak_filter,
      $past(
          m_peak_samples, 10
      ),
      $past(
          m_peak_filter, 10
      ),
      $past(
          s_word_data, 14)
  ) && m_peak_choice == $past(
      s_choice, 9
  ))
  else $error("ring entry did not come back shifted after one turn");

  a_known :
  assert property (age >= 1 |-> !$isunknown(
      {m_peak_valid, m_peak_index, m_peak_samples, m_peak_filter, m_peak_choice}
  ))
  else $error("filter output unknown after reset");

endmodule

bind bcp_pulse_filter bcp_pulse_filter_checker u_filter_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_word_valid    (s_word_valid),
    .s_word_index    (s_word_index),
    .s_word_data     (s_word_data),
    .s_word_run_start(s_word_run_start),
    .s_word_prev_bad (s_word_prev_bad),
    .filter_coefs    (filter_coefs),
    .s_choice        (s_choice),
    .m_peak_valid    (m_peak_valid),
    .m_peak_index    (m_peak_index),
    .m_peak_samples  (m_peak_samples),
    .m_peak_filter   (m_peak_filter),
    .m_peak_choice   (m_peak_choice)
);
