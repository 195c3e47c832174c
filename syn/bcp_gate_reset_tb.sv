`timescale 1ns / 1ps
`include "bcp_defines.vh"

// netlist from unknown state: every input unknown while reset is held
module bcp_gate_reset_tb;
  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 40;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  logic                               rst_n;
  logic [      `BCP_LINKS_DATA_W-1:0] s_link_data;
  logic [         `BCP_NUM_LINKS-1:0] s_link_valid;
  logic [         `BCP_NUM_LINKS-1:0] s_link_sof;
  logic [`BCP_STRIP_LINKS_DATA_W-1:0] s_strip_data;
  logic [   `BCP_NUM_STRIP_LINKS-1:0] s_strip_valid;
  logic [   `BCP_NUM_STRIP_LINKS-1:0] s_strip_sof;
  logic [ `BCP_SIDE_LINKS_DATA_W-1:0] s_side_data;
  logic [    `BCP_NUM_SIDE_LINKS-1:0] s_side_valid;
  logic [    `BCP_NUM_SIDE_LINKS-1:0] s_side_sof;
  logic                               s_timing_valid;
  logic                               s_timing_bcr;
  logic                               s_timing_ecr;
  logic                               s_timing_accept;
  logic [            `BCP_WORD_W-1:0] m_result_data;
  logic                               m_result_valid;
  logic                               m_result_sof;
  logic [            `BCP_WORD_W-1:0] m_jet_data;
  logic                               m_jet_valid;
  logic                               m_jet_sof;
  logic [            `BCP_WORD_W-1:0] m_side_data;
  logic                               m_side_valid;
  logic                               m_side_sof;
  logic [            `BCP_WORD_W-1:0] m_readout_tdata;
  logic                               m_readout_tvalid;
  logic                               m_readout_tready;
  logic                               m_readout_tlast;
  logic                               readout_busy;
  logic [       `BCP_AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                               s_axil_awvalid;
  logic                               s_axil_awready;
  logic [        `BCP_REG_DATA_W-1:0] s_axil_wdata;
  logic [                        3:0] s_axil_wstrb;
  logic                               s_axil_wvalid;
  logic                               s_axil_wready;
  logic [                        1:0] s_axil_bresp;
  logic                               s_axil_bvalid;
  logic                               s_axil_bready;
  logic [       `BCP_AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                               s_axil_arvalid;
  logic                               s_axil_arready;
  logic [        `BCP_REG_DATA_W-1:0] s_axil_rdata;
  logic [                        1:0] s_axil_rresp;
  logic                               s_axil_rvalid;
  logic                               s_axil_rready;
  logic                               irq;

  bcp_top dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_link_data     (s_link_data),
      .s_link_valid    (s_link_valid),
      .s_link_sof      (s_link_sof),
      .s_strip_data    (s_strip_data),
      .s_strip_valid   (s_strip_valid),
      .s_strip_sof     (s_strip_sof),
      .s_side_data     (s_side_data),
      .s_side_valid    (s_side_valid),
      .s_side_sof      (s_side_sof),
      .s_timing_valid  (s_timing_valid),
      .s_timing_bcr    (s_timing_bcr),
      .s_timing_ecr    (s_timing_ecr),
      .s_timing_accept (s_timing_accept),
      .m_result_data   (m_result_data),
      .m_result_valid  (m_result_valid),
      .m_result_sof    (m_result_sof),
      .m_jet_data      (m_jet_data),
      .m_jet_valid     (m_jet_valid),
      .m_jet_sof       (m_jet_sof),
      .m_side_data     (m_side_data),
      .m_side_valid    (m_side_valid),
      .m_side_sof      (m_side_sof),
      .m_readout_tdata (m_readout_tdata),
      .m_readout_tvalid(m_readout_tvalid),
      .m_readout_tready(m_readout_tready),
      .m_readout_tlast (m_readout_tlast),
      .readout_busy    (readout_busy),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq)
  );

  wire [14:0] control = {
    m_result_valid,
    m_result_sof,
    m_jet_valid,
    m_jet_sof,
    m_side_valid,
    m_side_sof,
    m_readout_tvalid,
    m_readout_tlast,
    readout_busy,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq
  };

  // reset values, in the order of the expected pattern below
  wire [11:0] reset_values = {
    m_result_valid,
    m_jet_valid,
    m_side_valid,
    m_side_sof,
    m_readout_tvalid,
    readout_busy,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    |m_side_data
  };

  int errors = 0;

  task automatic drive_unknown();
    s_link_data      = 'x;
    s_link_valid     = 'x;
    s_link_sof       = 'x;
    s_strip_data     = 'x;
    s_strip_valid    = 'x;
    s_strip_sof      = 'x;
    s_side_data      = 'x;
    s_side_valid     = 'x;
    s_side_sof       = 'x;
    s_timing_valid   = 1'bx;
    s_timing_bcr     = 1'bx;
    s_timing_ecr     = 1'bx;
    s_timing_accept  = 1'bx;
    m_readout_tready = 1'bx;
    s_axil_awaddr    = 'x;
    s_axil_awvalid   = 1'bx;
    s_axil_wdata     = 'x;
    s_axil_wstrb     = 'x;
    s_axil_wvalid    = 1'bx;
    s_axil_bready    = 1'bx;
    s_axil_araddr    = 'x;
    s_axil_arvalid   = 1'bx;
    s_axil_rready    = 1'bx;
  endtask

  task automatic drive_idle();
    s_link_data      = '0;
    s_link_valid     = '0;
    s_link_sof       = '0;
    s_strip_data     = '0;
    s_strip_valid    = '0;
    s_strip_sof      = '0;
    s_side_data      = '0;
    s_side_valid     = '0;
    s_side_sof       = '0;
    s_timing_valid   = 1'b0;
    s_timing_bcr     = 1'b0;
    s_timing_ecr     = 1'b0;
    s_timing_accept  = 1'b0;
    m_readout_tready = 1'b1;
    s_axil_awaddr    = '0;
    s_axil_awvalid   = 1'b0;
    s_axil_wdata     = '0;
    s_axil_wstrb     = '0;
    s_axil_wvalid    = 1'b0;
    s_axil_bready    = 1'b1;
    s_axil_araddr    = '0;
    s_axil_arvalid   = 1'b0;
    s_axil_rready    = 1'b1;
  endtask

  initial begin
    rst_n = 1'b0;
    drive_unknown();

    // reset values from the second edge on
    repeat (2) @(posedge clk);
    for (int cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      #0.5;
      if ($isunknown(control) || $isunknown(m_side_data) || reset_values !== 12'b000001000000) begin
        $error(
            "reset cycle %0d: expected result, jet and side valid 0, side sof 0, tvalid 0, busy 1, axil ready/valid 0, side data 0, seen %b (result valid, jet valid, side valid, side sof, tvalid, busy, awready, wready, bvalid, arready, rvalid, side data nonzero), control %b (result valid, sof, jet valid, sof, side valid, sof, tvalid, tlast, busy, awready, wready, bvalid, arready, rvalid, irq)",
            cycle, reset_values, control);
        errors++;
      end
      @(posedge clk);
    end

    // released with idle inputs
    #0.5;
    drive_idle();
    rst_n = 1'b1;
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(control)) begin
        $error(
            "cycle %0d after reset with idle inputs: expected known control outputs, seen %b (result valid, sof, jet valid, sof, side valid, sof, tvalid, tlast, busy, awready, wready, bvalid, arready, rvalid, irq)",
            cycle, control);
        errors++;
      end
      if (m_side_valid === 1'b0 && m_side_data !== '0) begin
        $error("cycle %0d after reset with idle inputs: side data %h between frames, expected zero",
               cycle, m_side_data);
        errors++;
      end
    end

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #1000;
    $fatal(1, "watchdog: no end after 1000 ns");
  end
endmodule
