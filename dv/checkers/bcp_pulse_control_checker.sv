`include "bcp_pulse_defines.vh"

module bcp_pulse_control_checker (
    input logic clk,
    input logic rst_n,

    input logic s_axil_bvalid,
    input logic s_axil_rvalid,
    input logic access_valid,
    input logic reply_valid,

    input logic       s_bad_valid,
    input logic [7:0] pass_valid,
    input logic       armed_reg,
    input logic       pending_reg,
    input logic       commit_copy,
    input logic       frame_start,
    input logic       frame_marked,
    input logic       play_en,
    input logic       play_enable,
    input logic       play_active,
    input logic       phase_zero,
    input logic       xing_record,
    input logic       phase_change
);

  // pass_valid: the pass line at 10, 14, 15, 18, 19, 20, 21 and 31 cycles after phase 0
  wire at20 = pass_valid[5];

  // one response at a time, and a reply only to an access in flight
  property single_response;
    @(posedge clk) disable iff (!rst_n) !(s_axil_bvalid && s_axil_rvalid);
  endproperty
  assert property (single_response);

  property reply_in_flight;
    @(posedge clk) disable iff (!rst_n) reply_valid |-> !(s_axil_bvalid || s_axil_rvalid);
  endproperty
  assert property (reply_in_flight);

  // the sample unit's bad flags arrive with the pass line
  property bad_flags_on_schedule;
    @(posedge clk) disable iff (!rst_n) s_bad_valid == at20;
  endproperty
  assert property (bad_flags_on_schedule);

  // a record is made six cycles after a phase 0
  property record_after_phase_zero;
    @(posedge clk) disable iff (!rst_n) xing_record |-> $past(
        phase_zero, 6
    );
  endproperty
  assert property (record_after_phase_zero);

  // a restarting strobe drops the record of its cycle, so records are seven cycles apart
  property record_not_at_phase_zero;
    @(posedge clk) disable iff (!rst_n) xing_record |-> !phase_zero;
  endproperty
  assert property (record_not_at_phase_zero);

  property records_apart;
    @(posedge clk) disable iff (!rst_n) xing_record |=> !xing_record [* 6];
  endproperty
  assert property (records_apart);

  property phase_change_with_record;
    @(posedge clk) disable iff (!rst_n) phase_change |-> xing_record;
  endproperty
  assert property (phase_change_with_record);

  // commit state
  property armed_is_pending;
    @(posedge clk) disable iff (!rst_n) armed_reg |-> pending_reg;
  endproperty
  assert property (armed_is_pending);

  property copy_only_after_target;
    @(posedge clk) disable iff (!rst_n) commit_copy |-> pending_reg && !armed_reg;
  endproperty
  assert property (copy_only_after_target);

  // frame slots at least ten cycles apart, and the marked flag held between them
  property slots_apart;
    @(posedge clk) disable iff (!rst_n) frame_start |=> !frame_start [* 9];
  endproperty
  assert property (slots_apart);

  // after a reset of one cycle, $changed and $past still see the flag from before it
  property marked_held;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $changed(
        frame_marked
    ) |-> $past(
        at20
    );
  endproperty
  assert property (marked_held);

  // the playback memory is reached by the register port only while it does not play
  property play_memory_free;
    @(posedge clk) disable iff (!rst_n) play_en |-> !play_enable && !play_active;
  endproperty
  assert property (play_memory_free);

  // an access is taken only in its handshake cycle
  property access_once;
    @(posedge clk) disable iff (!rst_n) access_valid |=> !access_valid;
  endproperty
  assert property (access_once);

endmodule

module bcp_pulse_control_spy_checker (
    input logic clk,
    input logic rst_n,

    input logic       take_now,
    input logic       sample_busy_reg,
    input logic [2:0] sample_left_reg,
    input logic       sample_write,
    input logic       frame_write,
    input logic       read_reg,
    input logic       running_reg,
    input logic       armed_reg,
    input logic       done_reg,
    input logic       frame_begin,
    input logic       frame_dropped,
    input logic       frame_busy_reg,
    input logic [3:0] frame_word_reg,
    input logic [4:0] count_reg,
    input logic [4:0] taken_reg
);

  // the capture and the register port never share a memory cycle
  property port_free;
    @(posedge clk) disable iff (!rst_n) read_reg |-> !sample_write && !frame_write;
  endproperty
  assert property (port_free);

  // a newer crossing cuts at most one word of the older one
  property cut_words;
    @(posedge clk) disable iff (!rst_n) take_now && sample_busy_reg |-> sample_left_reg <= 3'd1;
  endproperty
  assert property (cut_words);

  // two sent frames never overlap
  property frames_apart;
    @(posedge clk) disable iff (!rst_n)
    frame_begin && !frame_dropped |-> !frame_busy_reg || (frame_word_reg == 4'd9);
  endproperty
  assert property (frames_apart);

  // capture state
  property one_state;
    @(posedge clk) disable iff (!rst_n) !(armed_reg && running_reg) && !(running_reg && done_reg);
  endproperty
  assert property (one_state);

  property count_bound;
    @(posedge clk) disable iff (!rst_n) count_reg <= taken_reg;
  endproperty
  assert property (count_bound);

endmodule

bind bcp_pulse_control bcp_pulse_control_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_rvalid(s_axil_rvalid),
    .access_valid (access_valid),
    .reply_valid  (reply_valid),
    .s_bad_valid  (s_bad_valid),
    .pass_valid   ({at31[0], at21[0], at20[0], at19[0], at18[0], at15[0], at14[0], at10[0]}),
    .armed_reg    (armed_reg),
    .pending_reg  (pending_reg),
    .commit_copy  (commit_copy),
    .frame_start  (frame_start),
    .frame_marked (frame_marked),
    .play_en      (play_en),
    .play_enable  (play_enable),
    .play_active  (play_active),
    .phase_zero   (phase_zero),
    .xing_record  (xing_record),
    .phase_change (phase_change)
);

bind bcp_pulse_control_spy bcp_pulse_control_spy_checker u_spy_checker (.*);
