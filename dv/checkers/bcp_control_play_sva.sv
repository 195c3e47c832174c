`include "bcp_defines.vh"

module bcp_control_play_lane_sva (
    input logic clk,
    input logic rst_n,

    input logic       slot_due,
    input logic       slot_enable,
    input logic       record_enable,
    input logic       kept,
    input logic       frame_start,
    input logic       read_busy_reg,
    input logic       reg_en,
    input logic       play_read,
    input logic [6:0] pending_reg,
    input logic       active,
    input logic       m_select,
    input logic       m_valid,
    input logic       m_sof,
    input logic       m_resync
);

  int since_start;
  int word_run;

  always @(posedge clk) begin
    if (!rst_n) since_start <= 10;
    else if (frame_start) since_start <= 1;
    else if (since_start < 10) since_start <= since_start + 1;

    if (!rst_n || !m_valid) word_run <= 0;
    else word_run <= m_sof ? 1 : word_run + 1;
  end

  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too

  // the buffer is either played or open to the register bus
  a_one_port :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(play_read && reg_en));

  // kept slots ten cycles apart, so frames never overlap
  a_frame_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) frame_start |-> since_start >= 10 && !read_busy_reg);

  a_kept_is_due :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) kept |-> slot_due);

  // a played frame is ten back-to-back words that start with sof
  a_sof_first :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_valid && word_run == 0 |-> m_sof);

  // checked on the word count, because a reset may cut a frame and the count restarts with it
  a_ten_words :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) word_run != 0 && word_run < 10 |-> m_valid);

  a_no_eleventh :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_valid && !m_sof |-> word_run < 10);

  a_sof_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_sof |-> m_valid);

  // words only reach the receiver while the link is switched to playback
  a_valid_selected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_valid |-> m_select);

  a_selected_active :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_select |-> active);

  // pending samples never wrap; at delay 0 the record is played in its own cycle
  a_pending_under :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) slot_due && slot_enable |-> pending_reg != 0 || record_enable);

  a_pending_over :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) pending_reg != 7'h7F);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_select && !m_valid && !m_resync && !active);

  c_switch :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) kept && slot_enable && !m_select);

endmodule

module bcp_control_play_sva #(
    parameter RECORDS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                         s_reg_sel,
    input logic                         s_reg_write,
    input logic                         s_reg_read,
    input logic                         m_reg_ack,
    input logic                         m_reg_err,
    input logic [  `BCP_REG_DATA_W-1:0] m_reg_rdata,
    input logic [  $clog2(RECORDS)-1:0] record_wr_reg,
    input logic                         s_xing_valid,
    input logic [`BCP_NUM_RX_LINKS-1:0] slot_due,
    input logic [  $clog2(RECORDS)-1:0] record_rd_reg[0:`BCP_NUM_ALL_LINKS-1],
    input logic [                  9:0] record_time  [           0:RECORDS-1],
    input logic [                  9:0] now_reg,
    input logic [`BCP_PLAY_DELAY_W-1:0] delay_reg    [ 0:`BCP_NUM_RX_LINKS-1],
    input logic [`BCP_NUM_RX_LINKS-1:0] enable_reg,
    input logic [`BCP_NUM_RX_LINKS-1:0] raw_reg,
    input logic [`BCP_NUM_RX_LINKS-1:0] lane_reg_en,
    input logic [`BCP_NUM_RX_LINKS-1:0] length_write,
    input logic [`BCP_NUM_RX_LINKS-1:0] delay_write,
    input logic [                  1:0] region,
    input logic                         request
);

  // the unit answers every request in the next cycle, and only then
  a_answer :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_reg_sel && (s_reg_write || s_reg_read) |=> m_reg_ack);

  a_no_stray_answer :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_reg_ack |-> $past(
      s_reg_sel && (s_reg_write || s_reg_read)
  ));

  a_quiet_rdata :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !m_reg_ack |-> m_reg_rdata == 0 && !m_reg_err);

  // the strip region reaches lanes 12 to 21 only, the side region lanes 22 and 23, and
  // neither has common registers
  localparam logic [`BCP_NUM_RX_LINKS-1:0] STRIP_LANES = {
    2'b00, {`BCP_NUM_STRIP_LINKS{1'b1}}, {`BCP_NUM_LINKS{1'b0}}
  };
  localparam logic [`BCP_NUM_RX_LINKS-1:0] SIDE_LANES = {2'b11, {`BCP_NUM_ALL_LINKS{1'b0}}};
  localparam logic [`BCP_NUM_RX_LINKS-1:0] TOWER_LANES = ~(STRIP_LANES | SIDE_LANES);

  logic strip_region;
  logic side_region;

  assign strip_region = (region == 2'b10);
  assign side_region  = (region == 2'b11);

  a_strip_lanes :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) request && strip_region |-> ((lane_reg_en | length_write | delay_write) & ~STRIP_LANES) == 0);

  a_side_lanes :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) request && side_region |-> ((lane_reg_en | length_write | delay_write) & ~SIDE_LANES) == 0);

  a_tower_lanes :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) request && !strip_region &&
      !side_region |-> ((lane_reg_en | length_write | delay_write) & ~TOWER_LANES) == 0);

  a_one_lane :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $onehot0(
      lane_reg_en
  ) && $onehot0(
      length_write | delay_write
  ));

  a_strip_no_common :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) request && (strip_region || side_region) |=> $stable(
      enable_reg
  ) && $stable(
      raw_reg
  ));

  c_strip_lane :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) request && strip_region && lane_reg_en != 0);

  c_side_lane :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) request && side_region && lane_reg_en != 0);

  // no link falls a whole queue behind, and no record is passed over
  genvar link;
  generate
    for (link = 0; link < `BCP_NUM_ALL_LINKS; link = link + 1) begin : g_link
      logic [$clog2(RECORDS)-1:0] backlog;
      logic [9:0] age;

      assign backlog = record_wr_reg - record_rd_reg[link];
      assign age = now_reg - record_time[record_rd_reg[link]];

      a_queue_room :
      assert property (@(posedge clk) disable iff (!$sampled(rst_n)) backlog < RECORDS - 2);

      a_never_late :
      assert property (@(posedge clk) disable iff (!$sampled(
          rst_n
      )) backlog != 0 |-> age <= delay_reg[link]);
    end
  endgenerate

endmodule

module bcp_control_spy_sva (
    input logic clk,
    input logic rst_n,

    input logic       armed_reg,
    input logic       running_reg,
    input logic       start_now,
    input logic       claim_now,
    input logic [4:0] claimed_reg,
    input logic [4:0] stored_reg,
    input logic [4:0] crossings_reg,
    input logic       word_valid_reg,
    input logic [3:0] word_index_reg,
    input logic       s_row_valid,
    input logic       s_strip_row_valid,
    input logic       request,
    input logic       buffer_access,
    input logic [4:0] window_lane,
    input logic [1:0] region,
    input logic       side_running,
    input logic       side_valid_reg,
    input logic       s_reg_write,
    input logic       done_reg,

    input logic [63:0] waiting_valid,
    input logic [ 5:0] waiting_wr_reg,
    input logic [63:0] side_match
);

  logic strip_region;
  logic side_region;

  assign strip_region = (region == 2'b10);
  assign side_region  = (region == 2'b11);


  // spy words are written only while running, and reads are refused then
  a_write_running :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) word_valid_reg |-> running_reg);

  a_one_port :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !(word_valid_reg && request && buffer_access));

  // a strip window reads lanes 12 to 21, a side window lanes 22 and 23, a tower window
  // lanes 0 to 11
  a_read_lane :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) request && buffer_access |-> window_lane <
  `BCP_NUM_RX_LINKS
  && (window_lane >= `BCP_FIRST_SIDE_LINK) == side_region &&
      (window_lane >= `BCP_FIRST_STRIP_LINK && window_lane < `BCP_FIRST_SIDE_LINK) == strip_region);

  // side words are written only while the side buffers are busy, and never read then
  a_side_write_busy :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) side_valid_reg |-> side_running);

  a_side_one_port :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !(side_valid_reg && request && buffer_access && side_region));

  a_no_buffer_write :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) request && buffer_access |-> !s_reg_write);

  // word 9 meets both mappers' rows of the same crossing
  a_row_with_word9 :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) word_valid_reg && word_index_reg == 9 |-> s_row_valid);

  a_strip_row_with_word9 :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) word_valid_reg && word_index_reg == 9 |-> s_strip_row_valid);

  a_counts :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) stored_reg <= claimed_reg);

  // SPY_CROSSINGS may change only while no capture is armed or running
  a_claims_bounded :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) running_reg |-> claimed_reg <= crossings_reg);

  a_armed_or_running :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(armed_reg && running_reg));

  a_start_armed :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) start_now |-> armed_reg && claim_now);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) done_reg |-> !armed_reg && !running_reg);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !armed_reg && !running_reg && !done_reg && claimed_reg == 0);

  c_full_capture :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) running_reg && stored_reg == 25);

  // side spy table: a claim takes a free entry, at most 56 crossings wait at SIDE_DELAY 511,
  // and a side frame meets at most one of them
  a_waiting_free :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) claim_now |-> !waiting_valid[waiting_wr_reg]);

  a_waiting_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $countones(waiting_valid) <= 56);

  a_side_match_one :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(side_match));

  c_side_match :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) side_match != 0);

endmodule

// one side playback lane, with the time and delays of its bcp_control_play
module bcp_control_side_queue_sva (
    input logic clk,
    input logic rst_n,

    input logic                         s_xing_valid,
    input logic                         s_xing_side_drop,
    input logic [`BCP_SIDE_DELAY_W-1:0] s_xing_side_delay,
    input logic [`BCP_SIDE_DELAY_W-1:0] s_side_delay_shadow,
    input logic                         delay_write,
    input logic                         slot_due,
    input logic [                  9:0] now_reg,
    input logic [                  9:0] wait_new,
    input logic [                  9:0] queue_due          [0:127],
    input logic [                  6:0] head_reg,
    input logic [                  6:0] tail_reg,
    input logic [                  6:0] head_next,
    input logic [                  6:0] tail_kept,
    input logic [                  6:0] drop_count,
    input logic [                127:0] drop
);

  logic [  6:0] pending;
  logic         push;
  logic [127:0] expected_drop;
  logic [127:0] newest;

  assign pending = tail_reg - head_reg;
  assign push    = s_xing_valid && !delay_write;

  // the rule itself, compared in the record's cycle: a pending slot less than ten cycles
  // before the new sample's slot is dropped
  always_comb begin
    for (int entry = 0; entry < 128; entry++) begin
      logic [6:0] offset;
      logic [9:0] wait_entry;
      offset = 7'(entry) - head_reg;
      wait_entry = queue_due[entry] - now_reg;
      expected_drop[entry] = push && s_xing_side_drop && offset < pending
          && {1'b0, wait_entry} + 11'd10 > {1'b0, wait_new};
      newest[entry] = 7'(entry) - tail_kept < drop_count;
    end
  end

  // the queue never wraps and never pops an empty entry
  a_side_queue_room :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) push |-> 7'(tail_kept - head_next) < 7'd127);

  a_side_queue_pop :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) slot_due |-> pending != 0);

  a_side_drop_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) drop_count <= pending);

  // the drops of a kept sample are exactly those of the rule, and they are the newest slots
  a_side_drop_rule :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) push |-> drop == expected_drop);

  a_side_drop_newest :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) push |-> drop == newest);

  // the drop flags are compared a cycle ahead, which needs records two cycles apart or more
  // and a drop record that carries the shadow SIDE_DELAY of the cycle before
  a_record_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_xing_valid |=> !s_xing_valid);

  a_drop_shadow :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_xing_valid && s_xing_side_drop |-> s_xing_side_delay == $past(
      s_side_delay_shadow
  ));

  c_side_drop :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) drop_count > 1);

endmodule

bind bcp_control_play_lane bcp_control_play_lane_sva u_play_lane_sva (.*);
bind bcp_control_play bcp_control_play_sva #(.RECORDS(RECORDS)) u_play_sva (.*);
bind bcp_control_spy bcp_control_spy_sva u_spy_sva (.*);

bind bcp_control_play bcp_control_side_queue_sva u_side_queue_a_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_xing_valid       (s_xing_valid),
    .s_xing_side_drop   (s_xing_side_drop),
    .s_xing_side_delay  (s_xing_side_delay),
    .s_side_delay_shadow(s_side_delay_shadow),
    .delay_write        (delay_write[22]),
    .slot_due           (slot_due[22]),
    .now_reg            (now_reg),
    .wait_new           (g_lane[22].g_side.wait_new),
    .queue_due          (g_lane[22].g_side.queue_due),
    .head_reg           (g_lane[22].g_side.head_reg),
    .tail_reg           (g_lane[22].g_side.tail_reg),
    .head_next          (g_lane[22].g_side.head_next),
    .tail_kept          (g_lane[22].g_side.tail_kept),
    .drop_count         (g_lane[22].g_side.drop_count),
    .drop               (g_lane[22].g_side.drop)
);

bind bcp_control_play bcp_control_side_queue_sva u_side_queue_b_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_xing_valid       (s_xing_valid),
    .s_xing_side_drop   (s_xing_side_drop),
    .s_xing_side_delay  (s_xing_side_delay),
    .s_side_delay_shadow(s_side_delay_shadow),
    .delay_write        (delay_write[23]),
    .slot_due           (slot_due[23]),
    .now_reg            (now_reg),
    .wait_new           (g_lane[23].g_side.wait_new),
    .queue_due          (g_lane[23].g_side.queue_due),
    .head_reg           (g_lane[23].g_side.head_reg),
    .tail_reg           (g_lane[23].g_side.tail_reg),
    .head_next          (g_lane[23].g_side.head_next),
    .tail_kept          (g_lane[23].g_side.tail_kept),
    .drop_count         (g_lane[23].g_side.drop_count),
    .drop               (g_lane[23].g_side.drop)
);
