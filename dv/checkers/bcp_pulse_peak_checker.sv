`include "bcp_pulse_defines.vh"

module bcp_pulse_peak_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_peak_valid,
    input logic [  2:0] s_peak_index,
    input logic [359:0] s_peak_samples,
    input logic [341:0] s_peak_filter,
    input logic [  5:0] s_peak_choice,
    input logic [233:0] peak_tables,
    input logic [  5:0] m_choice,
    input logic         m_calib_valid,
    input logic [  2:0] m_calib_index,
    input logic [ 11:0] m_calib_kind,
    input logic [113:0] m_calib_excess
);

  localparam int LANES = `BCP_PULSE_LANES;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic started;
  always @(posedge clk) started <= rst_n;

  function automatic int excess_of(logic [341:0] filters, logic [233:0] tables, int lane);
    int difference = int'($signed(filters[lane*57+19+:19])) - int'($signed(tables[lane*39+:19]));
    return (difference > 0) ? difference : 0;
  endfunction

  function automatic bit excess_ok(logic [113:0] excess, logic [341:0] filters,
                                   logic [233:0] tables);
    for (int lane = 0; lane < LANES; lane++)
    if (int'(excess[lane*19+:19]) != excess_of(filters, tables, lane)) return 1'b0;
    return 1'b1;
  endfunction

  // a tower is claimed only by a carried choice or by a saturated x(n); a choice
  // is made only at a saturated x(n) whose tower is then not at n
  function automatic bit kinds_ok(logic [11:0] kinds, logic [5:0] choices, logic [359:0] samples,
                                  logic [5:0] carried);
    for (int lane = 0; lane < LANES; lane++) begin
      bit center = (samples[lane*60+30+:10] == 10'd1023);
      if (kinds[lane*2+:2] == `BCP_PULSE_KIND_SAT_PEAK && !center && !carried[lane]) return 1'b0;
      if (choices[lane] && (!center || kinds[lane*2+:2] == `BCP_PULSE_KIND_SAT_PEAK)) return 1'b0;
      if (carried[lane] && kinds[lane*2+:2] != `BCP_PULSE_KIND_SAT_PEAK) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_peak_latency :
  assert property (started |-> m_calib_valid == $past(s_peak_valid))
  else $error("peak finder valid does not follow its input");

  a_peak_index :
  assert property (started && m_calib_valid |-> m_calib_index == $past(s_peak_index))
  else $error("peak finder group index changed");

  a_excess :
  assert property (started && m_calib_valid |-> excess_ok(
      m_calib_excess, $past(s_peak_filter), $past(peak_tables)
  ))
  else $error("excess is not max(0, f(n) - PEDESTAL)");

  a_kinds :
  assert property (started && m_calib_valid |-> kinds_ok(
      m_calib_kind, m_choice, $past(s_peak_samples), $past(s_peak_choice)
  ))
  else $error("saturated tower or choice without a saturated x(n)");

  a_choice_idle :
  assert property (started && !m_calib_valid |-> m_choice == '0)
  else $error("choice bit without a group");

endmodule

bind bcp_pulse_peak bcp_pulse_peak_checker u_peak_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_peak_valid  (s_peak_valid),
    .s_peak_index  (s_peak_index),
    .s_peak_samples(s_peak_samples),
    .s_peak_filter (s_peak_filter),
    .s_peak_choice (s_peak_choice),
    .peak_tables   (peak_tables),
    .m_choice      (m_choice),
    .m_calib_valid (m_calib_valid),
    .m_calib_index (m_calib_index),
    .m_calib_kind  (m_calib_kind),
    .m_calib_excess(m_calib_excess)
);
