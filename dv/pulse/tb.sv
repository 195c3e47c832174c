`timescale 1ns / 1ps

module tb;
  import bcp_pulse_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  logic rst_n = 1'b0;

  logic s_timing_valid = 0;
  logic s_timing_bcr = 0;
  logic s_timing_ecr = 0;
  logic s_timing_accept = 0;
  logic [63:0] s_sample_data = 0;
  logic s_sample_valid = 0;
  logic s_sample_sof = 0;
  logic [63:0] m_link_data;
  logic m_link_valid;
  logic m_link_sof;

  logic [15:0] s_axil_awaddr = 0;
  logic s_axil_awvalid = 0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = 0;
  logic [3:0] s_axil_wstrb = 0;
  logic s_axil_wvalid = 0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 0;
  logic [15:0] s_axil_araddr = 0;
  logic s_axil_arvalid = 0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 0;

  bcp_pulse_top dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_timing_valid (s_timing_valid),
      .s_timing_bcr   (s_timing_bcr),
      .s_timing_ecr   (s_timing_ecr),
      .s_timing_accept(s_timing_accept),
      .s_sample_data  (s_sample_data),
      .s_sample_valid (s_sample_valid),
      .s_sample_sof   (s_sample_sof),
      .m_link_data    (m_link_data),
      .m_link_valid   (m_link_valid),
      .m_link_sof     (m_link_sof),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready)
  );

  pulse_rng bus_rng;
  pulse_rng test_rng;
  pulse_rng noise_rng;
  pulse_model model;
  int mismatches;
  int frames_checked;
  longint max_cycles;

  `include "bcp_axil_master.svh"
  `include "bcp_pulse_source.svh"
  `include "bcp_pulse_scoreboard.svh"
  `include "bcp_pulse_coverage.svh"
  `include "bcp_pulse_tests.svh"

  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "cycle watchdog: %0d cycles", cycle);
  end

  initial begin
    string test;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    bus_rng = new(64'(seed) * 5 + 1);
    test_rng = new(64'(seed) * 7 + 3);
    noise_rng = new(64'(seed) * 11 + 5);
    model = new();
    mismatches = 0;
    frames_checked = 0;
    if (!$value$plusargs("test=%s", test)) $fatal(1, "no +test");
    model_selftest();
    run_test(test);
    finish_test();
  end
endmodule
