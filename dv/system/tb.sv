`timescale 1ns / 1ps
`include "bcp_defines.vh"

module tb;
  import bcp_tb_pkg::*;
  import bcp_system_pkg::*;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  bcp_dut_if dut_if (.clk(clk));

  assign dut_if.side_port_data  = dut_if.s_side_data;
  assign dut_if.side_port_valid = dut_if.s_side_valid;
  assign dut_if.side_port_sof   = dut_if.s_side_sof;

  // tower link i comes from pulse processor i, on the timing of Burnisher-CP
  logic [`BCP_LINKS_DATA_W-1:0] tower_data;
  logic [   `BCP_NUM_LINKS-1:0] tower_valid;
  logic [   `BCP_NUM_LINKS-1:0] tower_sof;
  virtual bcp_pulse_lane_if lane_vifs[12];

  for (genvar i = 0; i < 12; i++) begin : lane
    bcp_pulse_lane_if lane_if (.clk(clk));

    bcp_pulse_top pulse (
        .clk            (clk),
        .rst_n          (dut_if.rst_n),
        .s_timing_valid (dut_if.s_timing_valid),
        .s_timing_bcr   (dut_if.s_timing_bcr),
        .s_timing_ecr   (dut_if.s_timing_ecr),
        .s_timing_accept(dut_if.s_timing_accept),
        .s_sample_data  (lane_if.s_sample_data),
        .s_sample_valid (lane_if.s_sample_valid),
        .s_sample_sof   (lane_if.s_sample_sof),
        .m_link_data    (lane_if.m_link_data),
        .m_link_valid   (lane_if.m_link_valid),
        .m_link_sof     (lane_if.m_link_sof),
        .s_axil_awaddr  (lane_if.s_axil_awaddr),
        .s_axil_awvalid (lane_if.s_axil_awvalid),
        .s_axil_awready (lane_if.s_axil_awready),
        .s_axil_wdata   (lane_if.s_axil_wdata),
        .s_axil_wstrb   (lane_if.s_axil_wstrb),
        .s_axil_wvalid  (lane_if.s_axil_wvalid),
        .s_axil_wready  (lane_if.s_axil_wready),
        .s_axil_bresp   (lane_if.s_axil_bresp),
        .s_axil_bvalid  (lane_if.s_axil_bvalid),
        .s_axil_bready  (lane_if.s_axil_bready),
        .s_axil_araddr  (lane_if.s_axil_araddr),
        .s_axil_arvalid (lane_if.s_axil_arvalid),
        .s_axil_arready (lane_if.s_axil_arready),
        .s_axil_rdata   (lane_if.s_axil_rdata),
        .s_axil_rresp   (lane_if.s_axil_rresp),
        .s_axil_rvalid  (lane_if.s_axil_rvalid),
        .s_axil_rready  (lane_if.s_axil_rready)
    );

    assign tower_data[64*i+:64] = lane_if.m_link_data;
    assign tower_valid[i] = lane_if.m_link_valid;
    assign tower_sof[i] = lane_if.m_link_sof;

    initial lane_vifs[i] = lane_if;
  end

  bcp_top dut (
      .clk             (clk),
      .rst_n           (dut_if.rst_n),
      .s_link_data     (tower_data),
      .s_link_valid    (tower_valid),
      .s_link_sof      (tower_sof),
      .s_strip_data    (dut_if.s_strip_data),
      .s_strip_valid   (dut_if.s_strip_valid),
      .s_strip_sof     (dut_if.s_strip_sof),
      .s_side_data     (dut_if.side_port_data),
      .s_side_valid    (dut_if.side_port_valid),
      .s_side_sof      (dut_if.side_port_sof),
      .s_timing_valid  (dut_if.s_timing_valid),
      .s_timing_bcr    (dut_if.s_timing_bcr),
      .s_timing_ecr    (dut_if.s_timing_ecr),
      .s_timing_accept (dut_if.s_timing_accept),
      .m_result_data   (dut_if.m_result_data),
      .m_result_valid  (dut_if.m_result_valid),
      .m_result_sof    (dut_if.m_result_sof),
      .m_jet_data      (dut_if.m_jet_data),
      .m_jet_valid     (dut_if.m_jet_valid),
      .m_jet_sof       (dut_if.m_jet_sof),
      .m_side_data     (dut_if.m_side_data),
      .m_side_valid    (dut_if.m_side_valid),
      .m_side_sof      (dut_if.m_side_sof),
      .m_readout_tdata (dut_if.m_readout_tdata),
      .m_readout_tvalid(dut_if.m_readout_tvalid),
      .m_readout_tready(dut_if.m_readout_tready),
      .m_readout_tlast (dut_if.m_readout_tlast),
      .readout_busy    (dut_if.readout_busy),
      .s_axil_awaddr   (dut_if.s_axil_awaddr),
      .s_axil_awvalid  (dut_if.s_axil_awvalid),
      .s_axil_awready  (dut_if.s_axil_awready),
      .s_axil_wdata    (dut_if.s_axil_wdata),
      .s_axil_wstrb    (dut_if.s_axil_wstrb),
      .s_axil_wvalid   (dut_if.s_axil_wvalid),
      .s_axil_wready   (dut_if.s_axil_wready),
      .s_axil_bresp    (dut_if.s_axil_bresp),
      .s_axil_bvalid   (dut_if.s_axil_bvalid),
      .s_axil_bready   (dut_if.s_axil_bready),
      .s_axil_araddr   (dut_if.s_axil_araddr),
      .s_axil_arvalid  (dut_if.s_axil_arvalid),
      .s_axil_arready  (dut_if.s_axil_arready),
      .s_axil_rdata    (dut_if.s_axil_rdata),
      .s_axil_rresp    (dut_if.s_axil_rresp),
      .s_axil_rvalid   (dut_if.s_axil_rvalid),
      .s_axil_rready   (dut_if.s_axil_rready),
      .irq             (dut_if.irq)
  );

  bcp_tb_checkers checkers (
      .clk             (clk),
      .rst_n           (dut_if.rst_n),
      .m_result_valid  (dut_if.m_result_valid),
      .m_result_sof    (dut_if.m_result_sof),
      .m_readout_tvalid(dut_if.m_readout_tvalid),
      .m_readout_tready(dut_if.m_readout_tready),
      .m_readout_tlast (dut_if.m_readout_tlast),
      .m_readout_tdata (dut_if.m_readout_tdata),
      .s_axil_bvalid   (dut_if.s_axil_bvalid),
      .s_axil_bready   (dut_if.s_axil_bready),
      .s_axil_bresp    (dut_if.s_axil_bresp),
      .s_axil_rvalid   (dut_if.s_axil_rvalid),
      .s_axil_rready   (dut_if.s_axil_rready),
      .s_axil_rdata    (dut_if.s_axil_rdata)
  );

  initial begin
    bcp_system_test test;
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "system_pulses";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // the lane interfaces are handed over at time 0 by the generate blocks
    #0.1;
    test = new(dut_if, lane_vifs);
    test.run(test_name);
    if (bcp_error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", bcp_error_count);
    $finish;
  end
endmodule
