`include "bcp_defines.vh"

module bcp_tower_map_sva (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_valid,
    input logic [ `BCP_WORD_INDEX_W-1:0] s_index,
    input logic                          s_token,
    input logic                          m_row_valid,
    input logic                          m_image_valid,
    input logic [      `BCP_IMAGE_W-1:0] m_image_towers,
    input logic [      `BCP_NUM_POS-1:0] m_image_link_err,
    input logic [      `BCP_NUM_POS-1:0] m_image_live,
    input logic [      `BCP_BUNCH_W-1:0] m_image_bunch,
    input logic [        `BCP_SEQ_W-1:0] m_image_seq,
    input logic                          m_image_token,
    input logic [    `BCP_NUM_LINKS-1:0] m_image_zeroed,
    input logic [`BCP_MAP_VERSION_W-1:0] m_row_map_version,
    input logic                          s_reg_write,
    input logic                          s_reg_read,
    input logic                          s_reg_sel,
    input logic [   `BCP_REG_DATA_W-1:0] m_reg_rdata,
    input logic                          m_reg_ack,
    input logic                          m_reg_err,
    input logic                          register_busy,
    input logic                          table_write,
    input logic [    `BCP_NUM_SLOTS-1:0] shadow_enable,
    input logic [ 10*`BCP_NUM_SLOTS-1:0] entry,
    input logic [   10*`BCP_NUM_POS-1:0] shadow_sel,
    input logic [    `BCP_NUM_SLOTS-1:0] active_enable,
    input logic [   10*`BCP_NUM_POS-1:0] active_sel,
    input logic [  2*`BCP_NUM_LINKS-1:0] probation
);

  localparam int NUM_POS = `BCP_NUM_POS;
  localparam int NUM_SLOTS = `BCP_NUM_SLOTS;
  localparam int WORDS = `BCP_WORDS_PER_XING;

  // 2-state so that checks stay off until the first reset, even from a random start
  bit started = 1'b0;
  bit rst_q = 1'b0;
  bit active;
  logic commit_seen;
  logic commit_applied;
  logic table_write_seen;
  int unsigned since_row;
  logic row_seen;

  // selector entry: tower word minus one in 9:7, lane (link * 6 + tower) in 6:0
  function automatic int selector_slot(logic [9:0] sel);
    int lane = sel[6:0];
    if (lane >= `BCP_NUM_LINKS * `BCP_TOWERS_PER_WORD) return -1;
    return (lane / `BCP_TOWERS_PER_WORD) * `BCP_SLOTS_PER_LINK +
        sel[9:7] * `BCP_TOWERS_PER_WORD + lane % `BCP_TOWERS_PER_WORD;
  endfunction

  function automatic int entry_pos(logic [9:0] fields);
    return (fields[9] * `BCP_ENV_PHI + fields[4:0]) * `BCP_ENV_ETA + fields[8:5];
  endfunction

  // selector and slot table agree in both directions
  task automatic check_shadow();
    int owner[NUM_SLOTS];
    int slot;
    foreach (owner[s]) owner[s] = -1;
    for (int pos = 0; pos < NUM_POS; pos++) begin
      if (shadow_sel[pos*10+:10] == 10'h3FF) continue;
      slot = selector_slot(shadow_sel[pos*10+:10]);
      a_shadow_sel_valid :
      assert (slot >= 0)
      else $error("shadow selector of position %0d holds %h", pos, shadow_sel[pos*10+:10]);
      if (slot < 0) continue;
      a_shadow_one_position :
      assert (owner[slot] < 0)
      else $error("slot %0d feeds positions %0d and %0d", slot, owner[slot], pos);
      owner[slot] = pos;
      a_shadow_enabled :
      assert (shadow_enable[slot])
      else $error("position %0d selects disabled slot %0d", pos, slot);
      a_shadow_entry :
      assert (entry_pos(entry[slot*10+:10]) == pos)
      else
        $error(
            "position %0d selects slot %0d whose entry is position %0d",
            pos,
            slot,
            entry_pos(
                entry[slot*10+:10]
            )
        );
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      a_shadow_enabled_fed :
      assert (!shadow_enable[s] || owner[s] >= 0)
      else $error("enabled slot %0d feeds no position in the selector", s);
    end
  endtask

  task automatic check_active();
    int owner[NUM_SLOTS];
    int slot;
    foreach (owner[s]) owner[s] = -1;
    for (int pos = 0; pos < NUM_POS; pos++) begin
      if (active_sel[pos*10+:10] == 10'h3FF) continue;
      slot = selector_slot(active_sel[pos*10+:10]);
      a_active_sel_valid :
      assert (slot >= 0)
      else $error("active selector of position %0d holds %h", pos, active_sel[pos*10+:10]);
      if (slot < 0) continue;
      a_active_one_position :
      assert (owner[slot] < 0)
      else $error("active slot %0d feeds positions %0d and %0d", slot, owner[slot], pos);
      owner[slot] = pos;
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      a_active_enable :
      assert (active_enable[s] == (owner[s] >= 0))
      else
        $error(
            "active enable of slot %0d is %0b but it feeds position %0d",
            s,
            active_enable[s],
            owner[s]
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
      m_image_towers
  ) && $stable(
      m_image_link_err
  ) && $stable(
      m_image_live
  ) && $stable(
      m_image_bunch
  ) && $stable(
      m_image_seq
  ) && $stable(
      m_image_token
  ) && $stable(
      m_image_zeroed
  ));

  // a position that is not live reads zero, and a live one has no link error
  logic [`BCP_IMAGE_W-1:0] live_towers;

  always_comb begin
    for (int pos = 0; pos < NUM_POS; pos++) live_towers[pos*10+:10] = {10{m_image_live[pos]}};
  end

  a_dead_reads_zero :
  assert property (@(posedge clk) disable iff (!active)
      m_image_valid |-> (m_image_towers & ~live_towers) == '0);

  a_live_no_link_err :
  assert property (@(posedge clk) disable iff (!active)
      m_image_valid |-> (m_image_live & m_image_link_err) == '0);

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

  a_request_answered :
  assert property (@(posedge clk) disable iff (!active)
      s_reg_sel && (s_reg_write || s_reg_read) |-> ##[1:8] m_reg_ack);

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!active) m_reg_ack |-> $past(register_busy));

  // probation counts stay within 0 to 2
  generate
    for (genvar link = 0; link < `BCP_NUM_LINKS; link++) begin : g_link
      a_probation_range :
      assert property (@(posedge clk) disable iff (!active) probation[link*2+:2] != 2'd3);
    end
  endgenerate

endmodule

bind bcp_tower_map bcp_tower_map_sva u_tower_map_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_valid          (s_valid),
    .s_index          (s_index),
    .s_token          (s_token),
    .m_row_valid      (m_row_valid),
    .m_image_valid    (m_image_valid),
    .m_image_towers   (m_image_towers),
    .m_image_link_err (m_image_link_err),
    .m_image_live     (m_image_live),
    .m_image_bunch    (m_image_bunch),
    .m_image_seq      (m_image_seq),
    .m_image_token    (m_image_token),
    .m_image_zeroed   (m_image_zeroed),
    .m_row_map_version(m_row_map_version),
    .s_reg_write      (s_reg_write),
    .s_reg_read       (s_reg_read),
    .s_reg_sel        (s_reg_sel),
    .m_reg_rdata      (m_reg_rdata),
    .m_reg_ack        (m_reg_ack),
    .m_reg_err        (m_reg_err),
    .register_busy    (u_tables.busy_reg),
    .table_write      (u_tables.stage4_reg),
    .shadow_enable    (u_tables.shadow_enable_reg),
    .entry            (u_tables.entry_reg),
    .shadow_sel       (u_tables.shadow_sel_reg),
    .active_enable    (u_tables.active_enable_reg),
    .active_sel       (u_tables.active_sel_reg),
    .probation        (probation_reg)
);
