`include "bcp_defines.vh"

module bcp_strip_map_sva (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        s_valid,
    input logic [                               `BCP_WORD_INDEX_W-1:0] s_index,
    input logic                                                        s_token,
    input logic [                            `BCP_NUM_STRIP_LINKS-1:0] s_enable,
    input logic [                              `BCP_NUM_STRIP_POS-1:0] s_em_mask,
    input logic                                                        m_row_valid,
    input logic [                            `BCP_NUM_STRIP_LINKS-1:0] m_row_zeroed,
    input logic [                           `BCP_NUM_STRIP_GROUPS-1:0] m_row_enable,
    input logic [                              `BCP_MAP_VERSION_W-1:0] m_row_map_version,
    input logic                                                        m_image_valid,
    input logic [                              `BCP_STRIP_IMAGE_W-1:0] m_image_strips,
    input logic [                              `BCP_NUM_STRIP_POS-1:0] m_image_link_error,
    input logic [                            `BCP_NUM_STRIP_LINKS-1:0] m_image_zeroed,
    input logic                                                        s_reg_write,
    input logic                                                        s_reg_read,
    input logic                                                        s_reg_sel,
    input logic [                                 `BCP_REG_DATA_W-1:0] m_reg_rdata,
    input logic                                                        m_reg_ack,
    input logic                                                        m_reg_err,
    input logic                                                        register_busy,
    input logic                                                        table_write,
    input logic [                            `BCP_NUM_STRIP_LINKS-1:0] link_enable,
    input logic [                           `BCP_NUM_STRIP_GROUPS-1:0] shadow_enable,
    input logic [(`BCP_STRIP_GROUP_REG_W-1)*`BCP_NUM_STRIP_GROUPS-1:0] entry,
    input logic [             `BCP_STRIP_SEL_W*`BCP_NUM_STRIP_POS-1:0] shadow_sel,
    input logic [                           `BCP_NUM_STRIP_GROUPS-1:0] active_enable,
    input logic [             `BCP_STRIP_SEL_W*`BCP_NUM_STRIP_POS-1:0] active_sel,
    input logic [                          2*`BCP_NUM_STRIP_LINKS-1:0] probation
);

  localparam int NUM_POS = `BCP_NUM_STRIP_POS;
  localparam int NUM_GROUPS = `BCP_NUM_STRIP_GROUPS;
  localparam int NUM_LINKS = `BCP_NUM_STRIP_LINKS;
  localparam int GROUPS_PER_LINK = `BCP_GROUPS_PER_LINK;
  localparam int SEL_W = `BCP_STRIP_SEL_W;
  localparam int GROUP_BITS = `BCP_GROUP_BITS;
  localparam int WORDS = `BCP_WORDS_PER_XING;
  localparam int ENTRY_W = `BCP_STRIP_GROUP_REG_W - 1;
  localparam logic [SEL_W-1:0] SEL_NONE = `BCP_STRIP_SEL_NONE;

  // 2-state so that checks stay off until the first reset, even from a random start
  bit started = 1'b0;
  bit rst_q = 1'b0;
  bit active;
  logic commit_seen;
  logic commit_applied;
  logic table_write_seen;
  int unsigned since_row;
  logic row_seen;
  logic [NUM_POS-1:0] zero_expected;
  logic [NUM_POS-1:0] link_error_expected;
  logic [NUM_LINKS-1:0] zeroed_expected;
  logic image_known;

  // selector entry: group word minus one in 7:5, lane (link * 2 + odd group) in 4:0
  function automatic int selector_group(logic [SEL_W-1:0] sel);
    int lane = sel[4:0];
    if (lane >= `BCP_STRIP_LANES) return -1;
    return (lane / 2) * GROUPS_PER_LINK + sel[7:5] * 2 + lane % 2;
  endfunction

  function automatic int entry_pos(logic [ENTRY_W-1:0] fields);
    return fields[4:0] * `BCP_STRIP_POS_ETA + fields[8:5];
  endfunction

  // selector and group table agree in both directions, so no position has two sources
  task automatic check_shadow();
    int owner [NUM_GROUPS];
    int group;
    foreach (owner[g]) owner[g] = -1;
    for (int pos = 0; pos < NUM_POS; pos++) begin
      if (shadow_sel[pos*SEL_W+:SEL_W] == SEL_NONE) continue;
      group = selector_group(shadow_sel[pos*SEL_W+:SEL_W]);
      a_shadow_sel_valid :
      assert (group >= 0)
      else $error("shadow selector of position %0d holds %h", pos, shadow_sel[pos*SEL_W+:SEL_W]);
      if (group < 0) continue;
      a_shadow_one_position :
      assert (owner[group] < 0)
      else $error("group %0d feeds positions %0d and %0d", group, owner[group], pos);
      owner[group] = pos;
      a_shadow_enabled :
      assert (shadow_enable[group])
      else $error("position %0d selects disabled group %0d", pos, group);
      a_shadow_entry :
      assert (entry_pos(entry[group*ENTRY_W+:ENTRY_W]) == pos)
      else
        $error(
            "position %0d selects group %0d whose entry is position %0d",
            pos,
            group,
            entry_pos(
                entry[group*ENTRY_W+:ENTRY_W]
            )
        );
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      a_shadow_enabled_fed :
      assert (!shadow_enable[g] || owner[g] >= 0)
      else $error("enabled group %0d feeds no position in the selector", g);
    end
  endtask

  task automatic check_active();
    int owner [NUM_GROUPS];
    int group;
    foreach (owner[g]) owner[g] = -1;
    for (int pos = 0; pos < NUM_POS; pos++) begin
      if (active_sel[pos*SEL_W+:SEL_W] == SEL_NONE) continue;
      group = selector_group(active_sel[pos*SEL_W+:SEL_W]);
      a_active_sel_valid :
      assert (group >= 0)
      else $error("active selector of position %0d holds %h", pos, active_sel[pos*SEL_W+:SEL_W]);
      if (group < 0) continue;
      a_active_one_position :
      assert (owner[group] < 0)
      else $error("active group %0d feeds positions %0d and %0d", group, owner[group], pos);
      owner[group] = pos;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      a_active_enable :
      assert (active_enable[g] == (owner[g] >= 0))
      else
        $error(
            "active enable of group %0d is %0b but it feeds position %0d",
            g,
            active_enable[g],
            owner[g]
        );
    end
  endtask

  // a one-cycle reset can end before a clock tick sees it, so the registered copy also disables
  always_ff @(posedge clk) begin
    rst_q <= rst_n === 1'b1;
    if (rst_n === 1'b0) started <= 1'b1;
  end

  assign active = started && rst_q && rst_n === 1'b1;

  always_ff @(posedge clk) begin
    commit_seen <= active && s_valid && s_index == 0 && s_token;
    commit_applied <= active && commit_seen;
    table_write_seen <= active && table_write;
  end

  always @(posedge clk) begin
    if (active && table_write_seen) check_shadow();
    if (active && commit_applied) check_active();
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_seen  <= 1'b0;
      since_row <= 0;
    end else if (m_row_valid) begin
      row_seen  <= 1'b1;
      since_row <= 1;
    end else if (since_row < WORDS) begin
      since_row <= since_row + 1;
    end
  end

  // zeroing expected from the row cycle: no source, link disabled or zeroed, em tower masked
  function automatic int source_link(int pos);
    int group = selector_group(active_sel[pos*SEL_W+:SEL_W]);
    return group < 0 ? -1 : group / GROUPS_PER_LINK;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      image_known <= 1'b0;
    end else if (m_row_valid) begin
      image_known <= 1'b1;
      zeroed_expected <= m_row_zeroed;
      for (int pos = 0; pos < NUM_POS; pos++) begin
        if (source_link(pos) < 0) begin
          zero_expected[pos] <= 1'b1;
          link_error_expected[pos] <= 1'b0;
        end else begin
          zero_expected[pos] <= !link_enable[source_link(
              pos
          )] || m_row_zeroed[source_link(
              pos
          )] || s_em_mask[pos];
          link_error_expected[pos] <= link_enable[source_link(
              pos
          )] && m_row_zeroed[source_link(
              pos
          )] && !s_em_mask[pos];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (active && m_image_valid && image_known) begin
      for (int pos = 0; pos < NUM_POS; pos++) begin
        a_image_zeroed :
        assert (!zero_expected[pos] || m_image_strips[pos*GROUP_BITS+:GROUP_BITS] == '0)
        else
          $error(
              "position %0d reads %h but has no kept source",
              pos,
              m_image_strips[pos*GROUP_BITS+:GROUP_BITS]
          );
        a_image_link_error :
        assert (m_image_link_error[pos] == link_error_expected[pos])
        else $error("position %0d link-error flag is %0b", pos, m_image_link_error[pos]);
      end
      a_image_zeroed_links :
      assert (m_image_zeroed == zeroed_expected)
      else $error("image zeroed links %h, row gave %h", m_image_zeroed, zeroed_expected);
    end
  end

  // released words arrive in order
  a_index_range :
  assert property (@(posedge clk) disable iff (!active) s_valid |-> s_index < WORDS);

  a_index_next :
  assert property (@(posedge clk) disable iff (!active)
      s_valid && s_index < WORDS - 1 |=> s_valid && s_index == $past(
      s_index
  ) + 1);

  a_token_held :
  assert property (@(posedge clk) disable iff (!active)
      s_valid && s_index != 0 |-> s_token == $past(
      s_token
  ));

  a_enable_held :
  assert property (@(posedge clk) disable iff (!active)
      s_valid && s_index != 0 |-> link_enable == $past(
      s_valid && s_index == 0 ? s_enable : link_enable
  ));

  // output framing
  a_row_spacing :
  assert property (@(posedge clk) disable iff (!active)
      m_row_valid && row_seen |-> since_row >= WORDS);

  a_image_after_row :
  assert property (@(posedge clk) disable iff (!active) m_row_valid |-> ##2 m_image_valid);

  a_image_from_row :
  assert property (@(posedge clk) disable iff (!active) m_image_valid |-> $past(m_row_valid, 2));

  a_row_from_last_word :
  assert property (@(posedge clk) disable iff (!active) m_row_valid |-> $past(
      s_valid && s_index == WORDS - 1
  ));

  a_image_held :
  assert property (@(posedge clk) disable iff (!active) !m_image_valid && $past(
      rst_n
  ) |-> $stable(
      m_image_strips
  ) && $stable(
      m_image_link_error
  ) && $stable(
      m_image_zeroed
  ));

  a_version_step :
  assert property (@(posedge clk) disable iff (!active)
      s_valid && s_index == 0 && s_token |-> ##2
      m_row_map_version == $past(
      m_row_map_version, 2
  ) + 8'd1);

  a_version_cause :
  assert property (@(posedge clk) disable iff (!active) $changed(
      m_row_map_version
  ) && $past(
      rst_n
  ) |-> $past(
      s_valid && s_index == 0 && s_token, 2
  ));

  // a disabled strip link is never zeroed and takes no group enable
  a_zeroed_enabled :
  assert property (@(posedge clk) disable iff (!active)
      m_row_valid |-> (m_row_zeroed & ~link_enable) == '0);

  generate
    for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
      a_row_enable :
      assert property (@(posedge clk) disable iff (!active)
          m_row_valid |-> m_row_enable[group] == (active_enable[group] &&
          link_enable[group/GROUPS_PER_LINK]));
    end
  endgenerate

  // register bus
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!active) m_reg_ack |=> !m_reg_ack);

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!active) m_reg_err |-> m_reg_ack);

  a_rdata_idle_zero :
  assert property (@(posedge clk) disable iff (!active) !m_reg_ack |-> m_reg_rdata == '0);

  a_request_idle :
  assert property (@(posedge clk) disable iff (!active)
      s_reg_sel && (s_reg_write || s_reg_read) |-> !register_busy);

  a_read_answered :
  assert property (@(posedge clk) disable iff (!active)
      s_reg_sel && s_reg_read && !s_reg_write |-> ##3 m_reg_ack);

  a_write_answered :
  assert property (@(posedge clk) disable iff (!active) s_reg_sel && s_reg_write |-> ##5 m_reg_ack);

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!active) m_reg_ack |-> $past(register_busy));

  // probation counts stay within 0 to 2, and at 2 for a disabled link after its crossing
  generate
    for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
      a_probation_range :
      assert property (@(posedge clk) disable iff (!active) probation[link*2+:2] != 2'd3);

      a_probation_disabled :
      assert property (@(posedge clk) disable iff (!active)
          m_row_valid && !link_enable[link] |-> probation[link*2+:2] == 2'd2);
    end
  endgenerate

endmodule

bind bcp_strip_map bcp_strip_map_sva u_strip_map_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_valid           (s_valid),
    .s_index           (s_index),
    .s_token           (s_token),
    .s_enable          (s_enable),
    .s_em_mask         (s_em_mask),
    .m_row_valid       (m_row_valid),
    .m_row_zeroed      (m_row_zeroed),
    .m_row_enable      (m_row_enable),
    .m_row_map_version (m_row_map_version),
    .m_image_valid     (m_image_valid),
    .m_image_strips    (m_image_strips),
    .m_image_link_error(m_image_link_error),
    .m_image_zeroed    (m_image_zeroed),
    .s_reg_write       (s_reg_write),
    .s_reg_read        (s_reg_read),
    .s_reg_sel         (s_reg_sel),
    .m_reg_rdata       (m_reg_rdata),
    .m_reg_ack         (m_reg_ack),
    .m_reg_err         (m_reg_err),
    .register_busy     (u_tables.busy_reg),
    .table_write       (u_tables.stage4_reg),
    .link_enable       (enable_reg),
    .shadow_enable     (u_tables.shadow_enable_reg),
    .entry             (u_tables.entry_reg),
    .shadow_sel        (u_tables.shadow_sel_reg),
    .active_enable     (u_tables.active_enable_reg),
    .active_sel        (u_tables.active_sel_reg),
    .probation         (probation_reg)
);
