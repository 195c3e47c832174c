`include "bcp_defines.vh"

module bcp_link_rx_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_reg_write,
    input logic                       s_reg_read,
    input logic                       s_reg_sel,
    input logic                       m_valid,
    input logic                       m_first,
    input logic                       m_last,
    input logic                       m_crc_ok,
    input logic                       m_bcn_ok,
    input logic                       m_abort,
    input logic                       locked,
    input logic                       lock_lost,
    input logic [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    input logic                       m_reg_ack,
    input logic                       m_reg_err
);

  // output word position
  logic [3:0] position;

  always_ff @(posedge clk) begin
    if (!rst_n || lock_lost) position <= 4'd0;
    else if (m_valid) position <= (position == 4'd9) ? 4'd0 : position + 4'd1;
  end

  default clocking cb @(posedge clk);
  endclocking
  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too
  default disable iff (!$sampled(
      rst_n
  ));

  // output framing
  a_first_valid :
  assert property (m_first |-> m_valid);
  a_last_valid :
  assert property (m_last |-> m_valid);
  a_first_position :
  assert property (m_valid && !lock_lost |-> m_first == (position == 4'd0));
  a_last_position :
  assert property (m_valid && !lock_lost |-> m_last == (position == 4'd9));
  a_status_with_last :
  assert property (m_crc_ok || m_bcn_ok |-> m_last);
  a_valid_locked :
  assert property (m_valid |-> locked);

  // lock
  a_abort_with_loss :
  assert property (m_abort |-> lock_lost);
  a_abort_mid_frame :
  assert property (m_abort |-> position != 4'd0);
  a_loss_unlocks :
  assert property (lock_lost |-> !locked && !m_valid);
  a_loss_was_locked :
  assert property (lock_lost |-> $past(locked));

  // register bus
  a_rdata_idle :
  assert property (!m_reg_ack |-> m_reg_rdata == '0);
  a_err_with_ack :
  assert property (m_reg_err |-> m_reg_ack);
  a_ack_requested :
  assert property (m_reg_ack |-> $past(s_reg_sel && (s_reg_read || s_reg_write)));

endmodule

bind bcp_link_rx bcp_link_rx_sva u_link_rx_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_reg_write(s_reg_write),
    .s_reg_read (s_reg_read),
    .s_reg_sel  (s_reg_sel),
    .m_valid    (m_valid),
    .m_first    (m_first),
    .m_last     (m_last),
    .m_crc_ok   (m_crc_ok),
    .m_bcn_ok   (m_bcn_ok),
    .m_abort    (m_abort),
    .locked     (locked),
    .lock_lost  (lock_lost),
    .m_reg_rdata(m_reg_rdata),
    .m_reg_ack  (m_reg_ack),
    .m_reg_err  (m_reg_err)
);
