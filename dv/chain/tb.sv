`timescale 1ns / 1ps
`include "bcp_defines.vh"

module tb;
  import bcp_tb_pkg::*;
  import bcp_chain_pkg::*;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  bcp_dut_if child_if (.clk(clk));
  bcp_dut_if parent_if (.clk(clk));

  // side link from the child's output to the parent's input A, link_delay registers long
  int link_delay = 0;
  logic [65:0] link_stage[64];
  logic [65:0] child_out;
  logic [65:0] link_out;

  assign child_out = {child_if.m_side_sof, child_if.m_side_valid, child_if.m_side_data};
  always @(posedge clk) begin
    link_stage[0] <= child_out;
    for (int i = 1; i < 64; i++) link_stage[i] <= link_stage[i-1];
  end
  assign link_out = link_delay == 0 ? child_out : link_stage[link_delay-1];

  assign child_if.side_port_data = child_if.s_side_data;
  assign child_if.side_port_valid = child_if.s_side_valid;
  assign child_if.side_port_sof = child_if.s_side_sof;
  assign parent_if.side_port_data = {parent_if.s_side_data[127:64], link_out[63:0]};
  assign parent_if.side_port_valid = {parent_if.s_side_valid[1], link_out[64]};
  assign parent_if.side_port_sof = {parent_if.s_side_sof[1], link_out[65]};

  bcp_top child (
      .clk             (clk),
      .rst_n           (child_if.rst_n),
      .s_link_data     (child_if.s_link_data),
      .s_link_valid    (child_if.s_link_valid),
      .s_link_sof      (child_if.s_link_sof),
      .s_strip_data    (child_if.s_strip_data),
      .s_strip_valid   (child_if.s_strip_valid),
      .s_strip_sof     (child_if.s_strip_sof),
      .s_side_data     (child_if.side_port_data),
      .s_side_valid    (child_if.side_port_valid),
      .s_side_sof      (child_if.side_port_sof),
      .s_timing_valid  (child_if.s_timing_valid),
      .s_timing_bcr    (child_if.s_timing_bcr),
      .s_timing_ecr    (child_if.s_timing_ecr),
      .s_timing_accept (child_if.s_timing_accept),
      .m_result_data   (child_if.m_result_data),
      .m_result_valid  (child_if.m_result_valid),
      .m_result_sof    (child_if.m_result_sof),
      .m_jet_data      (child_if.m_jet_data),
      .m_jet_valid     (child_if.m_jet_valid),
      .m_jet_sof       (child_if.m_jet_sof),
      .m_side_data     (child_if.m_side_data),
      .m_side_valid    (child_if.m_side_valid),
      .m_side_sof      (child_if.m_side_sof),
      .m_readout_tdata (child_if.m_readout_tdata),
      .m_readout_tvalid(child_if.m_readout_tvalid),
      .m_readout_tready(child_if.m_readout_tready),
      .m_readout_tlast (child_if.m_readout_tlast),
      .readout_busy    (child_if.readout_busy),
      .s_axil_awaddr   (child_if.s_axil_awaddr),
      .s_axil_awvalid  (child_if.s_axil_awvalid),
      .s_axil_awready  (child_if.s_axil_awready),
      .s_axil_wdata    (child_if.s_axil_wdata),
      .s_axil_wstrb    (child_if.s_axil_wstrb),
      .s_axil_wvalid   (child_if.s_axil_wvalid),
      .s_axil_wready   (child_if.s_axil_wready),
      .s_axil_bresp    (child_if.s_axil_bresp),
      .s_axil_bvalid   (child_if.s_axil_bvalid),
      .s_axil_bready   (child_if.s_axil_bready),
      .s_axil_araddr   (child_if.s_axil_araddr),
      .s_axil_arvalid  (child_if.s_axil_arvalid),
      .s_axil_arready  (child_if.s_axil_arready),
      .s_axil_rdata    (child_if.s_axil_rdata),
      .s_axil_rresp    (child_if.s_axil_rresp),
      .s_axil_rvalid   (child_if.s_axil_rvalid),
      .s_axil_rready   (child_if.s_axil_rready),
      .irq             (child_if.irq)
  );

  bcp_top parent (
      .clk             (clk),
      .rst_n           (parent_if.rst_n),
      .s_link_data     (parent_if.s_link_data),
      .s_link_valid    (parent_if.s_link_valid),
      .s_link_sof      (parent_if.s_link_sof),
      .s_strip_data    (parent_if.s_strip_data),
      .s_strip_valid   (parent_if.s_strip_valid),
      .s_strip_sof     (parent_if.s_strip_sof),
      .s_side_data     (parent_if.side_port_data),
      .s_side_valid    (parent_if.side_port_valid),
      .s_side_sof      (parent_if.side_port_sof),
      .s_timing_valid  (parent_if.s_timing_valid),
      .s_timing_bcr    (parent_if.s_timing_bcr),
      .s_timing_ecr    (parent_if.s_timing_ecr),
      .s_timing_accept (parent_if.s_timing_accept),
      .m_result_data   (parent_if.m_result_data),
      .m_result_valid  (parent_if.m_result_valid),
      .m_result_sof    (parent_if.m_result_sof),
      .m_jet_data      (parent_if.m_jet_data),
      .m_jet_valid     (parent_if.m_jet_valid),
      .m_jet_sof       (parent_if.m_jet_sof),
      .m_side_data     (parent_if.m_side_data),
      .m_side_valid    (parent_if.m_side_valid),
      .m_side_sof      (parent_if.m_side_sof),
      .m_readout_tdata (parent_if.m_readout_tdata),
      .m_readout_tvalid(parent_if.m_readout_tvalid),
      .m_readout_tready(parent_if.m_readout_tready),
      .m_readout_tlast (parent_if.m_readout_tlast),
      .readout_busy    (parent_if.readout_busy),
      .s_axil_awaddr   (parent_if.s_axil_awaddr),
      .s_axil_awvalid  (parent_if.s_axil_awvalid),
      .s_axil_awready  (parent_if.s_axil_awready),
      .s_axil_wdata    (parent_if.s_axil_wdata),
      .s_axil_wstrb    (parent_if.s_axil_wstrb),
      .s_axil_wvalid   (parent_if.s_axil_wvalid),
      .s_axil_wready   (parent_if.s_axil_wready),
      .s_axil_bresp    (parent_if.s_axil_bresp),
      .s_axil_bvalid   (parent_if.s_axil_bvalid),
      .s_axil_bready   (parent_if.s_axil_bready),
      .s_axil_araddr   (parent_if.s_axil_araddr),
      .s_axil_arvalid  (parent_if.s_axil_arvalid),
      .s_axil_arready  (parent_if.s_axil_arready),
      .s_axil_rdata    (parent_if.s_axil_rdata),
      .s_axil_rresp    (parent_if.s_axil_rresp),
      .s_axil_rvalid   (parent_if.s_axil_rvalid),
      .s_axil_rready   (parent_if.s_axil_rready),
      .irq             (parent_if.irq)
  );

  initial begin
    bcp_chain_test test;
    string test_name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "chain";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("link_delay=%d", link_delay));
    if (link_delay < 0 || link_delay > 64) $fatal(1, "link_delay %0d out of 0 to 64", link_delay);
    test = new(child_if, parent_if, link_delay);
    test.run(test_name);
    if (bcp_error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", bcp_error_count);
    $finish;
  end
endmodule
