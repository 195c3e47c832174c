module bcp_readout_pipe_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       m_acc_valid,
    input logic       s_acc_resp_valid,
    input logic       s_row_valid,
    input logic       s_strip_row_valid,
    input logic       result_last,
    input logic       side_last,
    input logic       s_side_valid,
    input logic       s_side_sof,
    input logic [9:0] s_side_seq,
    input logic       s_xing_valid,
    input logic       s_xing_commit,
    input logic       s_result_valid,
    input logic       s_result_sof,
    input logic       s_jet_valid,
    input logic       s_jet_sof,
    input logic [2:0] m_acc_ntower,
    input logic [2:0] m_acc_nresult,
    input logic [2:0] m_acc_njet,
    input logic [2:0] m_acc_nstrip,
    input logic [2:0] m_acc_nside,
    input logic [2:0] m_cfg_ntower_active,
    input logic [2:0] m_cfg_nresult_active,
    input logic [2:0] m_cfg_njet_active,
    input logic [2:0] m_cfg_njet_shadow,
    input logic [2:0] m_cfg_nstrip_active,
    input logic [2:0] m_cfg_nstrip_shadow,
    input logic [2:0] m_cfg_nside_active,
    input logic [2:0] m_cfg_nside_shadow,
    input logic       acc_kept,
    input logic [5:0] s_acc_resp_slot,
    input logic       m_tcopy_valid,
    input logic [5:0] m_tcopy_slot,
    input logic [2:0] m_tcopy_index,
    input logic       m_tcopy_empty,
    input logic       m_scopy_valid,
    input logic [5:0] m_scopy_slot,
    input logic [2:0] m_scopy_index,
    input logic       m_scopy_empty,
    input logic       m_rcopy_valid,
    input logic [5:0] m_rcopy_slot,
    input logic [2:0] m_rcopy_index,
    input logic       m_rcopy_empty,
    input logic       m_jcopy_valid,
    input logic [5:0] m_jcopy_slot,
    input logic [2:0] m_jcopy_index,
    input logic       m_jcopy_empty,
    input logic       m_xcopy_valid,
    input logic [5:0] m_xcopy_slot,
    input logic [2:0] m_xcopy_index
);

  localparam int SLOTS = 64;
  localparam int LANES = 5;
  localparam int STRIP = 3;

  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too

  // the commit flag only ever rides a crossing record
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_xing_commit |-> s_xing_valid);

  // the derandomizer answers every accept in the next cycle
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_acc_valid |=> s_acc_resp_valid);
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_acc_resp_valid |-> $past(
      m_acc_valid
  ));

  // the strip rows are written with the tower rows
  a_strip_row_with_tower_row :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_strip_row_valid == s_row_valid);

  // rows of one crossing are at least ten cycles apart
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_row_valid |=> !s_row_valid [* 9]);
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) result_last |=> !result_last [* 9]);
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) side_last |=> !side_last [* 9]);

  // side rows come in increasing crossing order, which the gap rule needs
  logic       side_written;
  logic [9:0] side_last_seq;
  logic [9:0] side_step;
  assign side_step = s_side_seq - side_last_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) side_written <= 1'b0;
    else if (side_last) side_written <= 1'b1;
    if (side_last) side_last_seq <= s_side_seq;
  end

  a_side_rows_in_order :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) side_last && side_written |-> side_step != 0 && !side_step[9]);

  // A side row is written with word 9 of a side frame and never from words
  // outside one. The word count stops at 10 after word 9 until the next sof.
  logic [3:0] side_word;

  always_ff @(posedge clk) begin
    if (!rst_n) side_word <= 4'd10;
    else if (s_side_valid && s_side_sof) side_word <= 4'd1;
    else if (s_side_valid && side_word < 4'd10) side_word <= side_word + 4'd1;
  end

  a_side_row_in_frame :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) side_last == (s_side_valid && !s_side_sof && side_word == 4'd9));

  // the jet frame comes in the cycles of the result frame
  a_jet_port_with_result :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_jet_valid == s_result_valid && (!s_jet_valid || s_jet_sof == s_result_sof));

  // accepts carry the active counts, and the jet count stays within 0 to 5
  a_accept_counts :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_acc_valid |-> m_acc_ntower == m_cfg_ntower_active && m_acc_nresult == m_cfg_nresult_active &&
      m_acc_njet == m_cfg_njet_active && m_acc_nstrip == m_cfg_nstrip_active &&
      m_acc_nside == m_cfg_nside_active);

  a_jet_count_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_cfg_njet_active <= 5 && m_cfg_njet_shadow <= 5);

  a_strip_count_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_cfg_nstrip_active <= 5 && m_cfg_nstrip_shadow <= 5);

  a_side_count_range :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_cfg_nside_active <= 5 && m_cfg_nside_shadow <= 5);

  // every kept accept gets each slice of each kind exactly once; a slot is
  // reused only after its event has left, so by then every copy is in
  logic [2:0] wanted     [SLOTS] [LANES];
  logic [4:0] copied     [SLOTS] [LANES];
  logic       slot_in_use[SLOTS];
  logic [2:0] kept_count [LANES];

  assign kept_count[0] = m_acc_ntower;
  assign kept_count[1] = m_acc_nresult;
  assign kept_count[2] = m_acc_njet;
  assign kept_count[3] = m_acc_nstrip;
  assign kept_count[4] = m_acc_nside;

  function automatic bit complete(int slot);
    for (int lane = 0; lane < LANES; lane++) begin
      if (copied[slot][lane] != (5'(1) << wanted[slot][lane]) - 5'(1)) return 0;
    end
    return 1;
  endfunction

  // the copies of a kind below a walk position
  function automatic logic [4:0] walked(logic [3:0] position, logic [2:0] count);
    logic [3:0] limit = position < count ? position : count;
    return (5'(1) << limit) - 5'(1);
  endfunction

  task automatic take_copy(int lane, logic [5:0] slot, logic [2:0] index);
    a_copy_of_kept_accept :
    assert (slot_in_use[slot])
    else $error("copy of kind %0d for slot %0d, which has no kept accept", lane, slot);
    a_copy_index_in_range :
    assert (index < wanted[slot][lane])
    else
      $error("copy of kind %0d, slot %0d, index %0d of %0d", lane, slot, index, wanted[slot][lane]);
    a_copy_once :
    assert (!copied[slot][lane][index])
    else $error("copy of kind %0d, slot %0d, index %0d sent twice", lane, slot, index);
    copied[slot][lane][index] = 1'b1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) slot_in_use[slot] = 1'b0;
    end else begin
      if (m_tcopy_valid) take_copy(0, m_tcopy_slot, m_tcopy_index);
      if (m_rcopy_valid) take_copy(1, m_rcopy_slot, m_rcopy_index);
      if (m_jcopy_valid) take_copy(2, m_jcopy_slot, m_jcopy_index);
      if (m_xcopy_valid) take_copy(4, m_xcopy_slot, m_xcopy_index);
      // the tower engine walks crossings in order, tower slice k before strip slice k
      if (m_tcopy_valid) begin
        a_tower_after_strip :
        assert (copied[m_tcopy_slot][STRIP] == walked(m_tcopy_index, wanted[m_tcopy_slot][STRIP]))
        else $error("tower copy %0d of slot %0d out of order", m_tcopy_index, m_tcopy_slot);
      end
      if (m_scopy_valid) begin
        a_strip_after_tower :
        assert (copied[m_scopy_slot][0] == walked(m_scopy_index + 4'd1, wanted[m_scopy_slot][0]))
        else $error("strip copy %0d of slot %0d out of order", m_scopy_index, m_scopy_slot);
        take_copy(STRIP, m_scopy_slot, m_scopy_index);
      end
      if (acc_kept) begin
        a_slot_copies_complete :
        assert (!slot_in_use[s_acc_resp_slot] || complete(s_acc_resp_slot))
        else $error("slot %0d reused before every slice of its event was copied", s_acc_resp_slot);
        slot_in_use[s_acc_resp_slot] = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          wanted[s_acc_resp_slot][lane] = kept_count[lane];
          copied[s_acc_resp_slot][lane] = 5'd0;
        end
      end
    end
  end

  // result slice k and jet slice k leave together, from one row
  a_jet_with_result :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_rcopy_valid && m_jcopy_valid |-> m_jcopy_slot == m_rcopy_slot &&
      m_jcopy_index == m_rcopy_index && m_jcopy_empty == m_rcopy_empty);

  // tower and strip copies share the derandomizer's tower store write
  a_tower_or_strip :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(m_tcopy_valid && m_scopy_valid));

  a_result_walk :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_rcopy_valid || m_jcopy_valid |-> m_rcopy_valid == (m_rcopy_index < wanted[m_rcopy_slot][1])
      && m_jcopy_valid == (m_jcopy_index < wanted[m_jcopy_slot][2]));

endmodule

module bcp_readout_pipe_copy_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       imm_push,
    input logic       imm_full,
    input logic       def_push,
    input logic       def_full,
    input logic       take_imm,
    input logic       take_def,
    input logic       wr_valid,
    input logic [9:0] wr_seq,
    input logic       any_written_reg,
    input logic [9:0] last_seq_reg,
    input logic [9:0] copy_seq,
    input logic       copy_valid_reg,
    input logic       copy_any_lane,
    input logic       copy_void,
    input logic       ram_read,
    input logic [7:0] ready_valid,
    input logic [9:0] ready_seq      [8],
    input logic [7:0] pick
);

  logic [9:0] lag;
  assign lag = last_seq_reg - copy_seq;

  // crossing of the last row written, counted from the write itself
  logic       written;
  logic [9:0] newest_seq;
  logic [9:0] age;
  assign age = newest_seq - copy_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) written <= 1'b0;
    else if (wr_valid) written <= 1'b1;
    if (wr_valid) newest_seq <= wr_seq;
  end

  // records a pick could see: the queue less a record pushed in the last cycle
  logic       pushed;
  logic [7:0] seen;

  always_ff @(posedge clk) begin
    if (!rst_n) pushed <= 1'b0;
    else pushed <= imm_push;
  end

  always_comb begin
    seen = ready_valid;
    if (pushed) begin
      for (int entry = 7; entry >= 0; entry--) begin
        if (ready_valid[entry]) begin
          seen[entry] = 1'b0;
          break;
        end
      end
    end
  end

  function automatic bit oldest_first(logic [7:0] seen, logic [7:0] pick, logic [9:0] seq[8],
                                      logic [9:0] copy_seq);
    bit below = 1'b1;
    for (int entry = 0; entry < 8; entry++) begin
      logic [9:0] difference = seq[entry] - copy_seq;
      if (pick[entry]) below = 1'b0;
      else if (seen[entry] && (difference[9] || (below && difference == 0))) return 0;
    end
    return 1;
  endfunction

  // slice queues never overrun
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(imm_push && imm_full));
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(def_push && def_full));

  // a slice is read once its crossing is settled and before its row is reused;
  // slices before the first local crossing go out empty without a read
  a_read_settled :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (take_imm || take_def) && !copy_void |-> any_written_reg && lag < 256);
  a_ram_read_settled :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) ram_read |-> (take_imm || take_def) && !copy_void && any_written_reg && lag < 256);
  a_read_before_rewrite :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) ram_read && written |-> age < 256);
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(take_imm && take_def));

  // a ready copy takes the oldest crossing among the ready records, the older
  // record on a tie, and ready records go before deferred ones
  logic picked_oldest;
  assign picked_oldest = oldest_first(seen, pick, ready_seq, copy_seq);

  a_pick_one :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(pick));
  a_pick_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (pick & ~ready_valid) == 0);
  a_pick_oldest :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) take_imm |-> picked_oldest);
  a_ready_first :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) take_def |-> ready_valid == 0);
  a_no_idle_while_ready :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) seen != 0 && !wr_valid |-> take_imm);
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) wr_valid |-> !take_imm && !take_def);

  // every slice walked is wanted by at least one lane
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) copy_valid_reg |-> copy_any_lane);

endmodule

bind bcp_readout_pipe bcp_readout_pipe_sva u_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_acc_valid         (m_acc_valid),
    .s_acc_resp_valid    (s_acc_resp_valid),
    .s_row_valid         (s_row_valid),
    .s_strip_row_valid   (s_strip_row_valid),
    .result_last         (result_last),
    .side_last           (side_last),
    .s_side_valid        (s_side_valid),
    .s_side_sof          (s_side_sof),
    .s_side_seq          (s_side_seq),
    .s_xing_valid        (s_xing_valid),
    .s_xing_commit       (s_xing_commit),
    .s_result_valid      (s_result_valid),
    .s_result_sof        (s_result_sof),
    .s_jet_valid         (s_jet_valid),
    .s_jet_sof           (s_jet_sof),
    .m_acc_ntower        (m_acc_ntower),
    .m_acc_nresult       (m_acc_nresult),
    .m_acc_njet          (m_acc_njet),
    .m_acc_nstrip        (m_acc_nstrip),
    .m_acc_nside         (m_acc_nside),
    .m_cfg_ntower_active (m_cfg_ntower_active),
    .m_cfg_nresult_active(m_cfg_nresult_active),
    .m_cfg_njet_active   (m_cfg_njet_active),
    .m_cfg_njet_shadow   (m_cfg_njet_shadow),
    .m_cfg_nstrip_active (m_cfg_nstrip_active),
    .m_cfg_nstrip_shadow (m_cfg_nstrip_shadow),
    .m_cfg_nside_active  (m_cfg_nside_active),
    .m_cfg_nside_shadow  (m_cfg_nside_shadow),
    .acc_kept            (acc_kept),
    .s_acc_resp_slot     (s_acc_resp_slot),
    .m_tcopy_valid       (m_tcopy_valid),
    .m_tcopy_slot        (m_tcopy_slot),
    .m_tcopy_index       (m_tcopy_index),
    .m_tcopy_empty       (m_tcopy_empty),
    .m_scopy_valid       (m_scopy_valid),
    .m_scopy_slot        (m_scopy_slot),
    .m_scopy_index       (m_scopy_index),
    .m_scopy_empty       (m_scopy_empty),
    .m_rcopy_valid       (m_rcopy_valid),
    .m_rcopy_slot        (m_rcopy_slot),
    .m_rcopy_index       (m_rcopy_index),
    .m_rcopy_empty       (m_rcopy_empty),
    .m_jcopy_valid       (m_jcopy_valid),
    .m_jcopy_slot        (m_jcopy_slot),
    .m_jcopy_index       (m_jcopy_index),
    .m_jcopy_empty       (m_jcopy_empty),
    .m_xcopy_valid       (m_xcopy_valid),
    .m_xcopy_slot        (m_xcopy_slot),
    .m_xcopy_index       (m_xcopy_index)
);

bind bcp_readout_pipe_copy bcp_readout_pipe_copy_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .imm_push       (imm_push),
    .imm_full       (imm_full),
    .def_push       (def_push),
    .def_full       (def_full),
    .take_imm       (take_imm),
    .take_def       (take_def),
    .wr_valid       (wr_valid),
    .wr_seq         (wr_seq),
    .any_written_reg(any_written_reg),
    .last_seq_reg   (last_seq_reg),
    .copy_seq       (copy_seq),
    .copy_valid_reg (copy_valid_reg),
    .copy_any_lane  (|m_copy_valid),
    .copy_void      (copy_void),
    .ram_read       (|ram_en && !wr_valid),
    .ready_valid    (ready_valid_reg),
    .ready_seq      (ready_seq_reg),
    .pick           (pick_reg)
);
