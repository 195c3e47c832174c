`include "bcp_defines.vh"

module bcp_control_sva (
    input logic clk,
    input logic rst_n,

    input logic                       s_axil_awvalid,
    input logic                       s_axil_awready,
    input logic                       s_axil_wvalid,
    input logic                       s_axil_wready,
    input logic [                1:0] s_axil_bresp,
    input logic                       s_axil_bvalid,
    input logic                       s_axil_bready,
    input logic                       s_axil_arvalid,
    input logic                       s_axil_arready,
    input logic [`BCP_REG_DATA_W-1:0] s_axil_rdata,
    input logic [                1:0] s_axil_rresp,
    input logic                       s_axil_rvalid,
    input logic                       s_axil_rready,

    input logic s_timing_valid,

    input logic [        `BCP_REG_ADDR_W-1:0] m_reg_addr,
    input logic [        `BCP_REG_DATA_W-1:0] m_reg_wdata,
    input logic                               m_reg_write,
    input logic                               m_reg_read,
    input logic [`BCP_RB_UNITS_WITH_SIDE-1:0] m_reg_sel,
    input logic [`BCP_RB_UNITS_WITH_SIDE-1:0] s_reg_ack,

    input logic                    m_xing_valid,
    input logic [`BCP_BUNCH_W-1:0] m_xing_bunch,
    input logic                    m_xing_commit,
    input logic                    m_timing_resync,
    input logic                    m_commit_armed,
    input logic                    m_commit_pending,

    input logic [`BCP_NUM_RX_LINKS-1:0] m_link_resync,
    input logic                         m_bcr_recover,
    input logic                         s_readout_margin_short,
    input logic                         bcr_moved,
    input logic                         bcr_error,
    input logic [                  7:0] s_align_latency,
    input logic [                  7:0] latency_reg,
    input logic                         released_recent,
    input logic                         recovery_on_reg,
    input logic                         recovery_short_reg,
    input logic [                  7:0] recovery_age_reg,
    input logic                         recovery_fire,

    input logic [31:0] error_status_reg,
    input logic [31:0] irq_enable_reg,
    input logic        irq,

    input logic [   `BCP_NUM_RX_LINKS-1:0] s_rx_error,
    input logic [  `BCP_NUM_ALL_LINKS-1:0] s_align_error,
    input logic [`BCP_NUM_STRIP_LINKS-1:0] s_strip_enable,
    input logic [ `BCP_NUM_SIDE_LINKS-1:0] s_side_keep,
    input logic [ `BCP_NUM_SIDE_LINKS-1:0] s_side_error,
    input logic [                    11:0] strip_error_status_reg,
    input logic [                    11:0] strip_irq_enable_reg,

    input logic [`BCP_RB_UNITS_WITH_SIDE-1:0] s_reg_err,
    input logic [      `BCP_SIDE_DELAY_W-1:0] record_side_delay,
    input logic                               record_side_drop
);

  logic        unit_answer;
  logic [11:0] strip_raw;
  logic [11:0] strip_fault;

  assign unit_answer = |(s_reg_ack & m_reg_sel);
  assign strip_raw = s_rx_error[`BCP_FIRST_STRIP_LINK+:12]
      | {s_side_error, s_align_error[`BCP_FIRST_STRIP_LINK+:`BCP_NUM_STRIP_LINKS]};
  assign strip_fault = strip_raw & {s_side_keep, s_strip_enable};

  // quiet in reset
  a_reset_handshake :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
                   && !s_axil_bvalid && !s_axil_rvalid);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_reg_write && !m_reg_read && (m_reg_sel == '0)
                   && !m_xing_valid && !m_commit_armed && !m_commit_pending);

  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too

  // slave side of the handshakes
  a_aw_with_w :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_axil_awready == s_axil_wready);

  a_one_address :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !(s_axil_awready && s_axil_arready));

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (s_axil_bvalid || s_axil_rvalid) |-> !s_axil_awready && !s_axil_arready);

  a_one_response :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(s_axil_bvalid && s_axil_rvalid));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  a_resp_code :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (s_axil_bvalid |-> (s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10))
      and(s_axil_rvalid |-> (s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10)));

  // the master must hold what it presents
  a_master_aw :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid);

  a_master_w :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid);

  a_master_ar :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid);

  // register bus requests
  a_req_kind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(m_reg_write && m_reg_read));

  a_req_onehot :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (m_reg_write || m_reg_read) |-> $onehot(
      m_reg_sel
  ));

  a_sel_onehot0 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot0(m_reg_sel));

  a_req_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (m_reg_write || m_reg_read) |=> !m_reg_write && !m_reg_read);

  a_req_from_idle :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (m_reg_write || m_reg_read) |-> $past(
      m_reg_sel
  ) == '0);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (m_reg_sel != '0) && !unit_answer |=> !m_reg_write && !m_reg_read && $stable(
      m_reg_addr
  ) && $stable(
      m_reg_wdata
  ) && ($stable(
      m_reg_sel
  ) || (m_reg_sel == '0)));

  a_sel_drop :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) unit_answer |=> m_reg_sel == '0);

  // crossing records, at least seven cycles apart because a restart in phase 6 drops the record
  a_record_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_xing_valid |=> !m_xing_valid ##1 !m_xing_valid ##1 !m_xing_valid ##1 !m_xing_valid
      ##1 !m_xing_valid ##1 !m_xing_valid);

  a_record_bunch :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_xing_valid |-> m_xing_bunch <= `BCP_BUNCH_LAST);

  a_commit_in_record :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_xing_commit |-> m_xing_valid && m_commit_armed);

  a_armed_drop :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_xing_valid && m_xing_commit |=> !m_commit_armed && m_commit_pending);

  a_armed_pending :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_commit_armed |-> m_commit_pending);

  // ARM only with the margin for the larger slice counts
  a_arm_margin :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) $past(
      rst_n
  ) && $rose(
      m_commit_pending
  ) |-> !$past(
      s_readout_margin_short
  ));

  // a moved bcr: record of bunch 0, an error unless restarted, then all links resynced.
  // A restarting strobe in phase 6 drops the record after the move is counted.
  a_bcr_record :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bcr_moved |=> m_timing_resync || (m_xing_valid && (m_xing_bunch == '0)));

  a_bcr_error :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) bcr_error |=> error_status_reg[0]);

  a_bcr_error_moved :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) bcr_error |-> bcr_moved);

  // the search starts at d = 6 in P0 + 6
  a_recovery_load :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) bcr_moved |=> recovery_on_reg && (recovery_age_reg == 8'd6) && (recovery_short_reg == $past(
      released_recent
  )));

  a_latency_follow :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rst_n ##1 rst_n |-> latency_reg == $past(
      s_align_latency
  ));

  // the first d with d + 22 reaching the latency of the cycle before, none earlier
  a_recovery_due :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) recovery_on_reg &&
      ({1'b0, recovery_age_reg} + 9'd22 >= {1'b0, latency_reg}) |-> recovery_fire);

  a_recovery_early :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) recovery_fire &&
      !recovery_short_reg |-> ({1'b0, recovery_age_reg} + 9'd22 >= {1'b0, latency_reg}));

  a_recovery_short :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) recovery_fire && recovery_short_reg |-> recovery_age_reg == 8'd6);

  // the latency is at most 255, so d never passes 233
  a_recovery_bound :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) recovery_on_reg |-> recovery_age_reg >= 8'd6 && recovery_age_reg <= 8'd233);

  a_recovery_fire :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) recovery_fire |=> m_link_resync[`BCP_NUM_ALL_LINKS-1:0] == '1);

  // the side aligner gets the recovery pulse in the closing cycle of every moved bcr
  a_bcr_recover :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_bcr_recover == bcr_moved);

  a_recovery_count :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) recovery_on_reg && !recovery_fire &&
      !bcr_moved |=> recovery_on_reg && (recovery_age_reg == $past(
      recovery_age_reg
  ) + 8'd1));

  a_recovery_once :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) recovery_fire && !bcr_moved |=> !recovery_on_reg);

  a_resync_strobe :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_timing_resync |-> s_timing_valid);

  a_irq :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) irq ==
      (|(error_status_reg & irq_enable_reg) || |(strip_error_status_reg & strip_irq_enable_reg)));

  // an enabled strip link sets its bit and bit 1 or 2, a disabled one nothing
  a_strip_set :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (strip_fault != '0) |=> ((strip_error_status_reg & $past(
      strip_fault
  )) == $past(
      strip_fault
  )) && (error_status_reg[2:1] != 2'b00));

  a_strip_cause :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) rst_n ##1 rst_n |-> (strip_error_status_reg & ~$past(
      strip_error_status_reg
  ) & ~$past(
      strip_fault
  )) == '0);

  a_strip_disabled_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (strip_raw != '0) && (strip_fault == '0) && (s_rx_error[`BCP_NUM_LINKS-1:0] == '0) &&
      (s_align_error[`BCP_NUM_LINKS-1:0] == '0) |=> (error_status_reg[2:1] & ~$past(
      error_status_reg[2:1]
  )) == 2'b00);

  // coverage
  c_same_cycle :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_axil_awvalid && s_axil_wvalid && s_axil_arvalid && !s_axil_awready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid);

  c_timeout :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (m_reg_sel != '0) && !unit_answer ##17 (s_axil_bvalid || s_axil_rvalid));

  c_bcr_recovery :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) recovery_fire);

  c_recovery_short :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) recovery_fire && recovery_short_reg && (latency_reg > 8'd28));

  c_arm_margin :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_readout_margin_short && m_commit_armed);

  c_strip_error :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) (strip_fault != '0) && (strip_raw != strip_fault));

  c_commit :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) m_xing_valid && m_xing_commit);

  // SIDE_DELAY of every record for the side playback slots: the shadow written through the
  // side aligner, made active by the commit token, 0 after reset
  localparam logic [`BCP_AXIL_ADDR_W-1:0] SIDE_DELAY_BYTE = `BCP_ADDR_SIDE_DELAY;

  logic                         side_write_open;
  logic [`BCP_SIDE_DELAY_W-1:0] side_write_value;
  logic [`BCP_SIDE_DELAY_W-1:0] side_shadow_model;
  logic [`BCP_SIDE_DELAY_W-1:0] side_active_model;

  always @(posedge clk) begin
    if (!rst_n) begin
      side_write_open   <= 1'b0;
      side_shadow_model <= '0;
      side_active_model <= '0;
    end else begin
      if (m_reg_write || m_reg_read) begin
        side_write_open <= m_reg_write && m_reg_sel[`BCP_RB_SIDE_ALIGN]
            && (m_reg_addr == SIDE_DELAY_BYTE[`BCP_AXIL_ADDR_W-1:2]);
        side_write_value <= m_reg_wdata[`BCP_SIDE_DELAY_W-1:0];
      end else if (s_reg_ack[`BCP_RB_SIDE_ALIGN]) begin
        side_write_open <= 1'b0;
        if (side_write_open && !s_reg_err[`BCP_RB_SIDE_ALIGN])
          side_shadow_model <= side_write_value;
      end
      if (m_xing_valid && m_xing_commit) side_active_model <= side_shadow_model;
    end
  end

  a_record_side_delay :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_xing_valid |-> record_side_delay == (m_xing_commit ? side_shadow_model : side_active_model));

  a_record_side_drop :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_xing_valid |-> record_side_drop ==
      (m_xing_commit && side_shadow_model != side_active_model));

  c_side_drop_record :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) m_xing_valid && record_side_drop);

endmodule

bind bcp_control bcp_control_sva u_control_sva (.*);
