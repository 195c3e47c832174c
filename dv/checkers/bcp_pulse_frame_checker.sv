`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

module bcp_pulse_frame_checker (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               s_tower_valid,
    input logic [`BCP_PULSE_WORD_INDEX_W-1:0] s_tower_index,
    input logic                               frame_start,
    input logic                               frame_marked,
    input logic [            `BCP_WORD_W-1:0] m_link_data,
    input logic                               m_link_valid,
    input logic                               m_link_sof
);

  localparam int WORDS = `BCP_WORDS_PER_XING;

  // cycles since frame_start and words of the frame on the port
  int unsigned since_start;
  int unsigned sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start <= 1000;
      sent        <= 0;
    end else begin
      since_start <= frame_start ? 1 : (since_start < 1000 ? since_start + 1 : since_start);
      sent        <= m_link_sof ? 1 : (m_link_valid ? sent + 1 : 0);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // inputs from control and the calibration unit
  a_start_spacing :
  assert property (frame_start |-> since_start >= WORDS);
  a_marked_held :
  assert property (since_start >= 2 && since_start <= WORDS && !frame_start |-> $stable(
      frame_marked
  ));
  a_towers_of_clean_frame :
  assert property (since_start >= 1 && since_start <= 8 && !frame_marked |->
      s_tower_valid && s_tower_index == 3'(since_start - 1));

  // framing on the port
  a_sof_valid :
  assert property (m_link_sof |-> m_link_valid);
  a_sof_after_start :
  assert property (m_link_sof == (since_start == 2));
  a_frame_length :
  assert property (sent >= 1 && sent < WORDS |-> m_link_valid && !m_link_sof);
  a_frame_end :
  assert property (sent == WORDS |-> !m_link_valid || m_link_sof);
  a_idle_zero :
  assert property (!m_link_valid |-> m_link_data == '0);

  // fields that the link format keeps at zero
  a_header_zero :
  assert property (m_link_sof |-> m_link_data[`BCP_WORD_W-1:`BCP_BUNCH_W] == '0);
  a_tower_word_zero :
  assert property (m_link_valid && sent >= 1 && sent <= 8 |->
      m_link_data[`BCP_WORD_W-1:`BCP_PULSE_GROUP_W] == '0);
  a_crc_word_zero :
  assert property (m_link_valid && sent == WORDS - 1 |->
      m_link_data[`BCP_WORD_W-1:`BCP_CRC_W] == '0);
  a_marked_towers_zero :
  assert property (m_link_valid && sent >= 1 && sent <= 8 && $past(
      frame_marked
  ) |-> m_link_data == '0);

endmodule

bind bcp_pulse_frame bcp_pulse_frame_checker u_pulse_frame_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_tower_valid(s_tower_valid),
    .s_tower_index(s_tower_index),
    .frame_start  (frame_start),
    .frame_marked (frame_marked),
    .m_link_data  (m_link_data),
    .m_link_valid (m_link_valid),
    .m_link_sof   (m_link_sof)
);
