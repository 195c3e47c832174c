`include "bcp_defines.vh"

module bcp_energy_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_image_valid,
    input logic                        s_image_token,
    input logic                        col_valid,
    input logic                        cut_load,
    input logic                        hold_load,
    input logic                        weight_load,
    input logic                        mult_active,
    input logic                        m_valid,
    input logic [`BCP_ENERGY_ET_W-1:0] m_et,
    input logic [`BCP_ENERGY_XY_W-1:0] m_ex,
    input logic [`BCP_ENERGY_XY_W-1:0] m_ey,
    input logic                        m_sat,
    input logic                        s_reg_sel,
    input logic                        s_reg_read,
    input logic                        s_reg_write,
    input logic [ `BCP_REG_DATA_W-1:0] m_reg_rdata,
    input logic                        m_reg_ack,
    input logic                        m_reg_err
);

  default clocking cb @(posedge clk);
  endclocking
  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too
  default disable iff (!$sampled(
      rst_n
  ));

  // image in R + 14, sums in R + 35
  localparam int LATENCY = 19 + `BCP_SHAPE_SCHEDULE_SHIFT;

  // images at most once a crossing, sums exactly LATENCY cycles after each
  a_image_spacing :
  assert property (s_image_valid |=> !s_image_valid [* 9]);

  a_latency :
  assert property (s_image_valid |-> ##LATENCY m_valid);

  a_no_stray_valid :
  assert property (m_valid |-> $past(s_image_valid, LATENCY));

  a_output_spacing :
  assert property (m_valid |=> !m_valid [* 9]);

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !m_valid);

  // the sums read zero after reset and hold until the next m_valid
  a_reset_clears_outputs :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> {m_et, m_ex, m_ey, m_sat} == '0);

  a_outputs_hold :
  assert property (!m_valid && $past(rst_n) |-> $stable({m_et, m_ex, m_ey, m_sat}));

  // reset clears the sweep, so no column is valid in the cycle after it
  a_reset_clears_sweep :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !col_valid);

  // token order: cuts between two sweeps, weights between two multiply runs
  a_cut_copy_between_sweeps :
  assert property (cut_load |-> !col_valid);

  a_weight_copy_after_sweep :
  assert property (s_image_valid && s_image_token |-> ##8 weight_load);

  a_weight_copy_of_token :
  assert property (weight_load |-> $past(s_image_valid && s_image_token, 8));

  a_bank_free :
  assert property (hold_load |-> !mult_active);

  // register bus, every request answered in the next cycle
  a_ack_next_cycle :
  assert property (s_reg_sel && (s_reg_read || s_reg_write) |=> m_reg_ack);

  a_ack_pulse :
  assert property (m_reg_ack |=> !m_reg_ack);

  a_ack_requested :
  assert property (m_reg_ack |-> $past(s_reg_sel && (s_reg_read || s_reg_write)));

  a_rdata_idle_zero :
  assert property (!m_reg_ack |-> m_reg_rdata == '0);

  a_err_with_ack :
  assert property (m_reg_err |-> m_reg_ack);

endmodule

bind bcp_energy bcp_energy_sva u_energy_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_image_valid(s_image_valid),
    .s_image_token(s_image_token),
    .col_valid    (col_valid_reg),
    .cut_load     (cut_load),
    .hold_load    (hold_load),
    .weight_load  (weight_load),
    .mult_active  (mult_active_reg),
    .m_valid      (m_valid),
    .m_et         (m_et),
    .m_ex         (m_ex),
    .m_ey         (m_ey),
    .m_sat        (m_sat),
    .s_reg_sel    (s_reg_sel),
    .s_reg_read   (s_reg_read),
    .s_reg_write  (s_reg_write),
    .m_reg_rdata  (m_reg_rdata),
    .m_reg_ack    (m_reg_ack),
    .m_reg_err    (m_reg_err)
);
