`include "bcp_defines.vh"

module bcp_pileup_sva (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      s_image_valid,
    input logic [                  `BCP_IMAGE_W-1:0] s_image_towers,
    input logic [                  `BCP_NUM_POS-1:0] s_image_live,
    input logic [                  `BCP_NUM_POS-1:0] s_image_link_err,
    input logic [                  `BCP_BUNCH_W-1:0] s_image_bunch,
    input logic [                    `BCP_SEQ_W-1:0] s_image_seq,
    input logic                                      s_image_token,
    input logic [                `BCP_NUM_LINKS-1:0] s_image_zeroed,
    input logic [            `BCP_STRIP_IMAGE_W-1:0] s_strip_strips,
    input logic [            `BCP_NUM_STRIP_POS-1:0] s_strip_link_error,
    input logic [          `BCP_NUM_STRIP_LINKS-1:0] s_strip_zeroed,
    input logic                                      m_image_valid,
    input logic [                  `BCP_IMAGE_W-1:0] m_image_towers,
    input logic [                  `BCP_IMAGE_W-1:0] m_image_raw,
    input logic [                  `BCP_NUM_POS-1:0] m_image_link_err,
    input logic [                  `BCP_BUNCH_W-1:0] m_image_bunch,
    input logic [                    `BCP_SEQ_W-1:0] m_image_seq,
    input logic                                      m_image_token,
    input logic [                `BCP_NUM_LINKS-1:0] m_image_zeroed,
    input logic [            `BCP_STRIP_IMAGE_W-1:0] m_strip_strips,
    input logic [            `BCP_NUM_STRIP_POS-1:0] m_strip_link_error,
    input logic [          `BCP_NUM_STRIP_LINKS-1:0] m_strip_zeroed,
    input logic                                      s_reg_write,
    input logic                                      s_reg_read,
    input logic                                      s_reg_sel,
    input logic [               `BCP_REG_DATA_W-1:0] m_reg_rdata,
    input logic                                      m_reg_ack,
    input logic                                      m_reg_err,
    input logic                                      valid1,
    input logic                                      valid2,
    input logic                                      valid3,
    input logic                                      token1,
    input logic                                      token2,
    input logic [`BCP_NUM_RINGS*`BCP_PU_ENTRY_W-1:0] selected_entries,
    input logic [`BCP_NUM_RINGS*`BCP_PU_ENTRY_W-1:0] active_entries
);

  localparam int TW = `BCP_TOWER_W;
  localparam int SAT = 1023;
  localparam int ENV_ROWS = `BCP_ENV_PHI;
  localparam int ENV_COLS = `BCP_ENV_ETA;
  localparam int RINGS = `BCP_NUM_RINGS;
  localparam int LATENCY = `BCP_PU_STAGES;

  default clocking cb @(posedge clk);
  endclocking
  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too
  default disable iff (!$sampled(
      rst_n
  ));

  // every tower of a ring loses the same estimate, floored at zero, and a
  // saturated tower keeps 1023
  function automatic bit rings_consistent(logic [`BCP_IMAGE_W-1:0] corrected,
                                          logic [`BCP_IMAGE_W-1:0] raw);
    for (int ring = 0; ring < RINGS; ring++) begin
      int estimate = 0;
      for (int row = 0; row < ENV_ROWS; row++) begin
        int pos = ((ring / ENV_COLS) * ENV_ROWS + row) * ENV_COLS + ring % ENV_COLS;
        int t = raw[pos*TW+:TW];
        int c = corrected[pos*TW+:TW];
        if (t == SAT) begin
          if (c != SAT) return 0;
        end else begin
          if (c > t || c == SAT) return 0;
          if (t - c > estimate) estimate = t - c;
        end
      end
      for (int row = 0; row < ENV_ROWS; row++) begin
        int pos = ((ring / ENV_COLS) * ENV_ROWS + row) * ENV_COLS + ring % ENV_COLS;
        int t = raw[pos*TW+:TW];
        int c = corrected[pos*TW+:TW];
        if (t != SAT && c != ((t > estimate) ? t - estimate : 0)) return 0;
      end
    end
    return 1;
  endfunction

  // input contract: one crossing in the stages at a time, images a crossing
  // apart, and the image held while the stages read it
  a_one_crossing :
  assert property (s_image_valid |-> !valid1 && !valid2 && !valid3);

  a_image_spacing :
  assert property (s_image_valid |=> !s_image_valid [* 9]);

  a_image_held :
  assert property (valid1 || valid2 || valid3 |-> $stable(
      {
        s_image_towers,
        s_image_live,
        s_image_link_err,
        s_image_bunch,
        s_image_seq,
        s_image_token,
        s_image_zeroed,
        s_strip_strips,
        s_strip_link_error,
        s_strip_zeroed
      }
  ));

  // control changes no shadow entry while the token crossing reads them
  a_selected_stable_for_token :
  assert property (token1 || token2 |-> $stable(selected_entries));

  // fixed latency, and the token with its crossing
  a_latency :
  assert property (s_image_valid |-> ##LATENCY m_image_valid);

  a_no_stray_valid :
  assert property (m_image_valid |-> $past(s_image_valid, LATENCY));

  a_token :
  assert property (m_image_valid |-> m_image_token == $past(s_image_token, LATENCY));

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_image_valid);

  // copies of the crossing's inputs
  a_raw_copy :
  assert property (m_image_valid |-> m_image_raw == $past(s_image_towers, LATENCY));

  a_travelling_copy :
  assert property (m_image_valid |-> {
    m_image_link_err, m_image_bunch, m_image_seq, m_image_zeroed
  } == $past(
      {s_image_link_err, s_image_bunch, s_image_seq, s_image_zeroed}, LATENCY
  ));

  a_strip_copy :
  assert property (m_image_valid |-> {m_strip_strips, m_strip_link_error, m_strip_zeroed} == $past(
      {s_strip_strips, s_strip_link_error, s_strip_zeroed}, LATENCY
  ));

  a_rings_consistent :
  assert property (m_image_valid |-> rings_consistent(m_image_towers, m_image_raw));

  // outputs hold from one m_image_valid to the next
  logic held;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else if (m_image_valid) held <= 1'b1;
  end

  a_outputs_hold :
  assert property (held && !m_image_valid |-> $stable(
      {
        m_image_towers,
        m_image_raw,
        m_image_link_err,
        m_image_bunch,
        m_image_seq,
        m_image_token,
        m_image_zeroed,
        m_strip_strips,
        m_strip_link_error,
        m_strip_zeroed
      }
  ));

  // tables: zero after reset, active entries change only with the token
  a_reset_clears_tables :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> selected_entries == '0 &&
                   active_entries == '0);

  a_active_with_token :
  assert property ($past(
      rst_n
  ) && $changed(
      active_entries
  ) |-> $past(
      s_image_valid && s_image_token
  ));

  // register bus: one request at a time, answered once within eight cycles
  logic request;
  logic pending;

  assign request = s_reg_sel && (s_reg_read || s_reg_write);

  always_ff @(posedge clk) begin
    if (!rst_n) pending <= 1'b0;
    else if (m_reg_ack) pending <= 1'b0;
    else if (request) pending <= 1'b1;
  end

  a_single_request :
  assert property (request |-> !pending);

  a_ack_in_time :
  assert property (request |-> ##[1:8] m_reg_ack);

  a_ack_requested :
  assert property (m_reg_ack |-> pending);

  a_ack_pulse :
  assert property (m_reg_ack |=> !m_reg_ack);

  a_rdata_idle_zero :
  assert property (!m_reg_ack |-> m_reg_rdata == '0);

  a_err_with_ack :
  assert property (m_reg_err |-> m_reg_ack);

  a_err_no_data :
  assert property (m_reg_err |-> m_reg_rdata == '0);

endmodule

bind bcp_pileup bcp_pileup_sva u_pileup_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_image_valid     (s_image_valid),
    .s_image_towers    (s_image_towers),
    .s_image_live      (s_image_live),
    .s_image_link_err  (s_image_link_err),
    .s_image_bunch     (s_image_bunch),
    .s_image_seq       (s_image_seq),
    .s_image_token     (s_image_token),
    .s_image_zeroed    (s_image_zeroed),
    .s_strip_strips    (s_strip_strips),
    .s_strip_link_error(s_strip_link_error),
    .s_strip_zeroed    (s_strip_zeroed),
    .m_image_valid     (m_image_valid),
    .m_image_towers    (m_image_towers),
    .m_image_raw       (m_image_raw),
    .m_image_link_err  (m_image_link_err),
    .m_image_bunch     (m_image_bunch),
    .m_image_seq       (m_image_seq),
    .m_image_token     (m_image_token),
    .m_image_zeroed    (m_image_zeroed),
    .m_strip_strips    (m_strip_strips),
    .m_strip_link_error(m_strip_link_error),
    .m_strip_zeroed    (m_strip_zeroed),
    .s_reg_write       (s_reg_write),
    .s_reg_read        (s_reg_read),
    .s_reg_sel         (s_reg_sel),
    .m_reg_rdata       (m_reg_rdata),
    .m_reg_ack         (m_reg_ack),
    .m_reg_err         (m_reg_err),
    .valid1            (valid1_reg),
    .valid2            (valid2_reg),
    .valid3            (valid3_reg),
    .token1            (token1_reg),
    .token2            (token2_reg),
    .selected_entries  (selected_entries),
    .active_entries    (active_entries)
);
