`include "bcp_defines.vh"

module bcp_link_align_sva #(
    parameter LINKS       = `BCP_NUM_LINKS,
    parameter STRIP_LINKS = `BCP_NUM_STRIP_LINKS
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               release_go,
    input logic [                        3:0] since_reg,
    input logic                               m_valid,
    input logic [                        3:0] m_index,
    input logic [                       11:0] m_bunch,
    input logic [                        9:0] m_seq,
    input logic                               m_token,
    input logic [  (LINKS+STRIP_LINKS)*8-1:0] m_status,
    input logic [            STRIP_LINKS-1:0] m_strip_enable,
    input logic [            STRIP_LINKS-1:0] strip_active_reg,
    input logic [            STRIP_LINKS-1:0] strip_shadow_reg,
    input logic                               strip_load,
    input logic [STRIP_LINKS*`BCP_WORD_W-1:0] m_strip_data,
    input logic [        `BCP_REG_DATA_W-1:0] m_reg_rdata,
    input logic                               m_reg_ack,
    input logic                               m_reg_err
);

  // cycles since the last aligned word 0
  logic [4:0] since_word0;

  always_ff @(posedge clk) begin
    if (!rst_n) since_word0 <= 5'd31;
    else if (m_valid && m_index == 4'd0) since_word0 <= 5'd1;
    else if (since_word0 != 5'd31) since_word0 <= since_word0 + 5'd1;
  end

  default clocking cb @(posedge clk);
  endclocking
  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too
  default disable iff (!$sampled(
      rst_n
  ));

  // release spacing
  a_release_spacing :
  assert property (release_go |-> since_reg >= 4'd10);
  a_word0_spacing :
  assert property (m_valid && m_index == 4'd0 |-> since_word0 >= 5'd10);

  // output framing
  a_index_range :
  assert property (m_valid |-> m_index <= 4'd9);
  a_index_next :
  assert property (m_valid && m_index != 4'd9 |=> m_valid && m_index == $past(m_index) + 4'd1);
  a_next_crossing :
  assert property (m_valid && m_index == 4'd9 |=> !m_valid || m_index == 4'd0);
  a_starts_at_zero :
  assert property (m_valid && !$past(m_valid) |-> m_index == 4'd0);
  a_crossing_held :
  assert property (m_valid && m_index != 4'd0 |-> $stable(
      m_bunch
  ) && $stable(
      m_seq
  ) && $stable(
      m_token
  ) && $stable(
      m_strip_enable
  ));

  // STRIP_ENABLE changes only at a token release, to the shadow
  a_strip_active_held :
  assert property (!strip_load |=> $stable(strip_active_reg));
  a_strip_active_load :
  assert property (strip_load |=> strip_active_reg == $past(strip_shadow_reg));
  a_strip_enable_word0 :
  assert property (m_valid && m_index == 4'd0 |-> m_strip_enable == strip_active_reg);

  // status byte of every link with word 9
  genvar link;
  generate
    for (link = 0; link < LINKS + STRIP_LINKS; link++) begin : g_status
      logic [7:0] status;
      logic       link_on;
      assign status = m_status[8*link+:8];
      if (link < LINKS) begin : g_tower
        assign link_on = 1'b1;
      end else begin : g_strip
        assign link_on = m_strip_enable[link-LINKS];
      end
      a_one_outcome :
      assert property (m_valid && m_index == 4'd9 && link_on |-> $onehot(
          {status[`BCP_LST_PRESENT], status[`BCP_LST_MISSING], status[`BCP_LST_DROPPED]}
      ));
      a_off_status_zero :
      assert property (m_valid && m_index == 4'd9 && !link_on |-> status == 8'd0);
      a_dropped_restart :
      assert property (m_valid && m_index == 4'd9 && status[`BCP_LST_DROPPED] |->
          status[`BCP_LST_RESTART]);
      a_underflow_present :
      assert property (m_valid && m_index == 4'd9 && status[`BCP_LST_UNDERFLOW] |->
          status[`BCP_LST_PRESENT] && status[`BCP_LST_RESTART] && !status[`BCP_LST_CRC_OK]);
      a_flags_need_frame :
      assert property (m_valid && m_index == 4'd9 && !status[`BCP_LST_PRESENT] |->
          !status[`BCP_LST_CRC_OK] && !status[`BCP_LST_BCN_OK] && !status[`BCP_LST_UNDERFLOW]);
      a_not_zeroed :
      assert property (m_valid && m_index == 4'd9 |-> !status[`BCP_LST_ZEROED]);
    end

    // a disabled strip link releases zero words
    for (link = 0; link < STRIP_LINKS; link++) begin : g_strip_data
      a_off_data_zero :
      assert property (m_valid && !m_strip_enable[link] |->
          m_strip_data[`BCP_WORD_W*link+:`BCP_WORD_W] == '0);
    end
  endgenerate

  // register bus
  a_rdata_idle :
  assert property (!m_reg_ack |-> m_reg_rdata == '0);
  a_err_with_ack :
  assert property (m_reg_err |-> m_reg_ack);

endmodule

module bcp_link_align_lane_sva #(
    parameter ADDR_W     = 7,
    parameter DESC_DEPTH = 16,
    parameter DESC_W     = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ADDR_W-1:0] wr_ptr_reg,
    input logic [ADDR_W-1:0] rd_ptr_reg,
    input logic [ADDR_W-1:0] occupancy_limit,
    input logic [  DESC_W:0] desc_count_reg,
    input logic [DESC_W-1:0] desc_head_reg,
    input logic [DESC_W-1:0] desc_tail_reg,
    input logic [ADDR_W-1:0] occupancy_reg,
    input logic              s_first,
    input logic [      11:0] head_tag_reg,
    input logic [      11:0] head_entry_tag,
    input logic              match,
    input logic              active_reg,
    input logic              write,
    input logic              push,
    input logic              pop,
    input logic              empty_now,
    input logic              word_ok,
    input logic              enable,
    input logic              input_open,
    input logic              error
);

  logic [ADDR_W-1:0] occupancy;
  assign occupancy = wr_ptr_reg - rd_ptr_reg;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!$sampled(
      rst_n
  ));

  // buffer pointers against the frame descriptors
  a_occupancy_tracks :
  assert property (occupancy_reg == occupancy);
  a_head_tag_tracks :
  assert property (desc_count_reg != '0 |-> head_tag_reg == head_entry_tag);
  a_no_words_without_frame :
  assert property (desc_count_reg == '0 |-> occupancy == '0);
  a_frame_has_words :
  assert property (!active_reg |-> occupancy >= desc_count_reg);
  a_frames_hold_ten :
  assert property (occupancy <= 10 * desc_count_reg);
  a_descriptors_fit :
  assert property (desc_count_reg <= (1 << DESC_W));
  a_active_has_frame :
  assert property (active_reg |-> desc_count_reg != '0);
  a_pop_has_frame :
  assert property (pop |-> desc_count_reg != '0 && word_ok);
  a_write_within_limit :
  assert property (write |=> occupancy <= $past(occupancy_limit));
  a_empty_clears :
  assert property (empty_now && !write |=> occupancy == '0 && desc_count_reg == '0);
  a_push_after_empty :
  assert property (empty_now && push |=> occupancy == 1 && desc_count_reg == 1);

  // a closed strip lane keeps nothing and reports nothing
  a_closed_no_write :
  assert property (!input_open |-> !write);
  a_closed_empty :
  assert property (!input_open |=> occupancy == '0 && desc_count_reg == '0);
  a_disabled_no_match :
  assert property (!enable |-> !match && !active_reg);
  a_closed_no_error :
  assert property (!input_open |=> !error);

  // frames leave in the order they were written
  logic [31:0] frame_number  [DESC_DEPTH];
  logic [31:0] frames_pushed;
  logic [31:0] last_released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_pushed <= 0;
      last_released <= 0;
    end else begin
      if (push) begin
        frame_number[desc_tail_reg] <= frames_pushed + 1;
        frames_pushed <= frames_pushed + 1;
      end
      if (match) last_released <= frame_number[desc_head_reg];
    end
  end

  a_release_order :
  assert property (match |-> frame_number[desc_head_reg] > last_released);

  // a release reads word 0 of a frame first and no word 0 after it
  logic first_word[1 << ADDR_W];

  always_ff @(posedge clk) begin
    if (write) first_word[wr_ptr_reg] <= s_first;
  end

  a_release_starts_frame :
  assert property (match && word_ok |-> first_word[rd_ptr_reg]);
  a_release_within_frame :
  assert property (active_reg && word_ok |-> !first_word[rd_ptr_reg]);

endmodule

bind bcp_link_align bcp_link_align_sva #(
    .LINKS      (LINKS),
    .STRIP_LINKS(STRIP_LINKS)
) u_link_align_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .release_go      (release_go),
    .since_reg       (since_reg),
    .m_valid         (m_valid),
    .m_index         (m_index),
    .m_bunch         (m_bunch),
    .m_seq           (m_seq),
    .m_token         (m_token),
    .m_status        (m_status),
    .m_strip_enable  (m_strip_enable),
    .strip_active_reg(strip_active_reg),
    .strip_shadow_reg(strip_shadow_reg),
    .strip_load      (strip_load),
    .m_strip_data    (m_strip_data),
    .m_reg_rdata     (m_reg_rdata),
    .m_reg_ack       (m_reg_ack),
    .m_reg_err       (m_reg_err)
);

bind bcp_link_align_lane bcp_link_align_lane_sva #(
    .ADDR_W(ADDR_W),
    .DESC_W(DESC_W)
) u_link_align_lane_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .wr_ptr_reg     (wr_ptr_reg),
    .rd_ptr_reg     (rd_ptr_reg),
    .occupancy_limit(occupancy_limit),
    .desc_count_reg (desc_count_reg),
    .desc_head_reg  (desc_head_reg),
    .desc_tail_reg  (desc_tail_reg),
    .occupancy_reg  (occupancy_reg),
    .s_first        (s_first),
    .head_tag_reg   (head_tag_reg),
    .head_entry_tag (desc_tag[desc_head_reg]),
    .match          (match),
    .active_reg     (active_reg),
    .write          (write),
    .push           (push),
    .pop            (pop),
    .empty_now      (empty_now),
    .word_ok        (word_ok),
    .enable         (enable),
    .input_open     (input_open),
    .error          (error)
);
