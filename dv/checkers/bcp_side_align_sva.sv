`include "bcp_defines.vh"

module bcp_side_align_sva #(
    parameter RECORDS  = 64,
    parameter RECORD_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               release_go,
    input logic               release_active_reg,
    input logic [        3:0] release_word_reg,
    input logic               read_valid_reg,
    input logic [        3:0] read_index_reg,
    input logic               m_valid,
    input logic [        3:0] m_index,
    input logic [      127:0] m_data,
    input logic               list_write,
    input logic               ring_write,
    input logic               slot_taken,
    input logic [RECORDS-1:0] valid_vec,
    input logic               flush,
    input logic               bypass_go,
    input logic               head_due,
    input logic               head_record_valid,
    input logic [       10:0] head_record_time,
    input logic [       10:0] now,
    input logic [       10:0] limit_distance,
    input logic               flush_offered,
    input logic [        8:0] flush_delay,
    input logic               token_cut
);

  // cycles since the last side release, and the releases of the last twelve cycles
  logic [ 4:0] since_release;
  logic [11:0] release_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_release   <= 5'd31;
      release_history <= '0;
    end else begin
      release_history <= {release_history[10:0], release_go};
      if (release_go) since_release <= 5'd1;
      else if (since_release != 5'd31) since_release <= since_release + 5'd1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // side releases at least ten cycles apart
  a_spacing :
  assert property (release_go |-> since_release >= 5'd10);
  a_one_source :
  assert property (!(bypass_go && head_due));

  // lanes read in order, word 0 to word 9
  a_word_next :
  assert property (release_active_reg && release_word_reg != 4'd9 && !release_go
                                |=> release_active_reg && release_word_reg == $past(
      release_word_reg
  ) + 4'd1);
  a_word_first :
  assert property (release_go |=> release_active_reg && release_word_reg == 4'd1);
  a_read_order :
  assert property (read_valid_reg && read_index_reg != 4'd9 |=> read_valid_reg &&
                                 read_index_reg == $past(
      read_index_reg
  ) + 4'd1);
  a_out_order :
  assert property (m_valid && m_index != 4'd9 |=> m_valid && m_index == $past(m_index) + 4'd1);
  a_out_first :
  assert property (release_go |-> ##2 m_valid && m_index == 4'd0);

  // no record left behind at the read pointer
  a_no_missed_release :
  assert property (!(head_record_valid && head_record_time + 11'd1 == now));

  // distance to the drop limit, at most 26 + 511
  a_limit_range :
  assert property (limit_distance <= 11'd537);

  // never more than 64 crossings in the local list buffer
  a_no_overwrite :
  assert property (ring_write |-> !slot_taken);
  a_not_full :
  assert property (!(&valid_vec));

  // outputs only in a release window
  a_valid_window :
  assert property (m_valid |-> m_index <= 4'd9 && release_history[m_index+1]);
  a_data_window :
  assert property (!m_valid |-> m_data == '0);

  c_flush_release :
  cover property (flush && release_go);
  c_bypass :
  cover property (bypass_go);

  // pending flush times by cycle modulo 2048, kept by the token rule
  logic [  10:0] flush_clock;
  logic [2047:0] flush_pending;

  always_ff @(posedge clk) begin
    logic [2047:0] pending;
    logic          moved;
    if (!rst_n) begin
      flush_clock   <= '0;
      flush_pending <= '0;
    end else begin
      pending = flush_pending;
      pending[flush_clock] = 1'b0;
      if (token_cut) begin
        moved = 1'b0;
        for (int ahead = 1; ahead < 1024; ahead++) begin
          if (ahead > limit_distance + 10 && pending[11'(flush_clock+ahead)]) begin
            pending[11'(flush_clock+ahead)] = 1'b0;
            moved = 1'b1;
          end
        end
        if (moved) pending[11'(flush_clock+limit_distance+10)] = 1'b1;
      end
      if (flush_offered) pending[11'(flush_clock+11'd39+flush_delay)] = 1'b1;
      flush_pending <= pending;
      flush_clock   <= flush_clock + 11'd1;
    end
  end

  // every offered flush empties the lanes in its own Fs, or in S(T) of a token that lowers
  // SIDE_DELAY before it, and no other flush is made
  a_flush_at_fs :
  assert property (flush == flush_pending[flush_clock]);
  c_flushes_pending :
  cover property ($countones(flush_pending) > 4);

endmodule

bind bcp_side_align bcp_side_align_sva #(
    .RECORDS (RECORDS),
    .RECORD_W(RECORD_W)
) u_side_align_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .release_go        (release_go),
    .release_active_reg(release_active_reg),
    .release_word_reg  (release_word_reg),
    .read_valid_reg    (read_valid_reg),
    .read_index_reg    (read_index_reg),
    .m_valid           (m_valid),
    .m_index           (m_index),
    .m_data            (m_data),
    .list_write        (list_write),
    .ring_write        (u_sched.ring_write),
    .slot_taken        (u_sched.rec_valid[u_sched.wr_ptr_reg]),
    .valid_vec         (u_sched.rec_valid),
    .flush             (flush),
    .bypass_go         (u_sched.bypass_go),
    .head_due          (u_sched.head_due),
    .head_record_valid (u_sched.rec_valid[u_sched.rd_ptr_reg]),
    .head_record_time  (u_sched.rec_time[u_sched.rd_ptr_reg]),
    .now               (u_sched.now_reg),
    .limit_distance    (u_sched.limit_rel_reg),
    .flush_offered     (s_flush),
    .flush_delay       (delay_active_reg),
    .token_cut         (u_sched.drop_check_reg)
);
