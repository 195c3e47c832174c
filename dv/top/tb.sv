`timescale 1ns / 1ps
`include "bcp_defines.vh"

module tb;
  import bcp_tb_pkg::*;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  bcp_dut_if dut_if (.clk(clk));

  assign dut_if.side_port_data  = dut_if.s_side_data;
  assign dut_if.side_port_valid = dut_if.s_side_valid;
  assign dut_if.side_port_sof   = dut_if.s_side_sof;

  bcp_top dut (
      .clk             (clk),
      .rst_n           (dut_if.rst_n),
      .s_link_data     (dut_if.s_link_data),
      .s_link_valid    (dut_if.s_link_valid),
      .s_link_sof      (dut_if.s_link_sof),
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
    bcp_env env;
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rt_one_crossing";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    env = new(dut_if);
    env.run(test_name);
    if (bcp_error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", bcp_error_count);
    $finish;
  end
endmodule
