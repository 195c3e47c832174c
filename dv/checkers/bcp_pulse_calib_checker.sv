`include "bcp_pulse_defines.vh"

module bcp_pulse_calib_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_calib_valid,
    input logic [  2:0] s_calib_index,
    input logic [ 11:0] s_calib_kind,
    input logic [113:0] s_calib_excess,
    input logic [ 71:0] calib_gain,
    input logic [ 59:0] calib_noise_cut,
    input logic [  5:0] calib_enable,
    input logic         m_tower_valid,
    input logic [  2:0] m_tower_index,
    input logic [ 59:0] m_tower_data
);

  localparam int LANES = `BCP_PULSE_LANES;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  int unsigned age;
  always @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < 16) age <= age + 1;
  end

  // the calibration of the specification, with each table taken in its own cycle
  function automatic bit towers_ok(logic [59:0] towers, logic [11:0] kinds, logic [113:0] excess,
                                   logic [71:0] gains, logic [59:0] cuts, logic [5:0] enables);
    for (int lane = 0; lane < LANES; lane++) begin
      longint product = longint'(excess[lane*19+:19]) * longint'(gains[lane*12+:12]);
      int et = (product / 4096 > 1023) ? 1023 : int'(product / 4096);
      int expected;
      if (et < int'(cuts[lane*10+:10])) et = 0;
      case (kinds[lane*2+:2])
        `BCP_PULSE_KIND_SAT_PEAK: expected = 1023;
        `BCP_PULSE_KIND_PEAK: expected = et;
        default: expected = 0;
      endcase
      if (!enables[lane]) expected = 0;
      if (int'(towers[lane*10+:10]) != expected) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_tower_latency :
  assert property (age >= 5 |-> m_tower_valid == $past(s_calib_valid, 5))
  else $error("tower valid does not follow the calibration input");

  a_tower_index :
  assert property (age >= 5 && m_tower_valid |-> m_tower_index == $past(s_calib_index, 5))
  else $error("tower group index changed");

  a_towers :
  assert property (age >= 5 && m_tower_valid |-> towers_ok(
      m_tower_data,
      $past(
          s_calib_kind, 5
      ),
      $past(
          s_calib_excess, 5
      ),
      $past(
          calib_gain, 5
      ),
      $past(
          calib_noise_cut, 2
      ),
      $past(
          calib_enable)
  ))
  else $error("tower ET does not follow the calibration");

endmodule

bind bcp_pulse_calib bcp_pulse_calib_checker u_calib_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_calib_valid  (s_calib_valid),
    .s_calib_index  (s_calib_index),
    .s_calib_kind   (s_calib_kind),
    .s_calib_excess (s_calib_excess),
    .calib_gain     (calib_gain),
    .calib_noise_cut(calib_noise_cut),
    .calib_enable   (calib_enable),
    .m_tower_valid  (m_tower_valid),
    .m_tower_index  (m_tower_index),
    .m_tower_data   (m_tower_data)
);
