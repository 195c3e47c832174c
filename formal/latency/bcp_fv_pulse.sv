`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

module bcp_fv_pulse (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              s_timing_valid,
    input wire                              s_timing_bcr,
    input wire                              s_timing_ecr,
    input wire                              s_timing_accept,
    input wire [           `BCP_WORD_W-1:0] s_sample_data,
    input wire                              s_sample_valid,
    input wire                              s_sample_sof,
    input wire [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire                              s_axil_awvalid,
    input wire [       `BCP_REG_DATA_W-1:0] s_axil_wdata,
    input wire [                       3:0] s_axil_wstrb,
    input wire                              s_axil_wvalid,
    input wire                              s_axil_bready,
    input wire [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire                              s_axil_arvalid,
    input wire                              s_axil_rready
);

  localparam WORDS = `BCP_WORDS_PER_XING;
  localparam [3:0] LAST_PHASE = WORDS - 1;
  localparam [3:0] RECORD_PHASE = 6;
  // slot of crossing m in P0(m) + 22, sixteen cycles after its record
  localparam SLOT_DELAY = 22 - RECORD_PHASE;
  localparam [13:0] CONTROL_WORD = 14'h0002;

  wire [`BCP_WORD_W-1:0] m_link_data;
  wire                   m_link_valid;
  wire                   m_link_sof;
  wire                   s_axil_awready;
  wire                   s_axil_wready;
  wire [            1:0] s_axil_bresp;
  wire                   s_axil_bvalid;
  wire                   s_axil_arready;
  wire [           31:0] s_axil_rdata;
  wire [            1:0] s_axil_rresp;
  wire                   s_axil_rvalid;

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

  // reset in the first cycle
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // register master: a valid and its payload hold until the ready
  reg                              aw_wait_reg;
  reg                              w_wait_reg;
  reg                              ar_wait_reg;
  reg [`BCP_PULSE_AXIL_ADDR_W-1:0] awaddr_reg;
  reg [`BCP_PULSE_AXIL_ADDR_W-1:0] araddr_reg;
  reg [                      31:0] wdata_reg;

  always @(posedge clk) begin
    aw_wait_reg <= rst_n && s_axil_awvalid && !s_axil_awready;
    w_wait_reg  <= rst_n && s_axil_wvalid && !s_axil_wready;
    ar_wait_reg <= rst_n && s_axil_arvalid && !s_axil_arready;
    awaddr_reg  <= s_axil_awaddr;
    araddr_reg  <= s_axil_araddr;
    wdata_reg   <= s_axil_wdata;
  end

  always @(*) begin
    if (rst_n && aw_wait_reg) assume (s_axil_awvalid && s_axil_awaddr == awaddr_reg);
    if (rst_n && w_wait_reg) assume (s_axil_wvalid && s_axil_wdata == wdata_reg);
    if (rst_n && ar_wait_reg) assume (s_axil_arvalid && s_axil_araddr == araddr_reg);
  end

  // local timing of the specification
  wire resync_write = rst_n && s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready
      && (s_axil_awaddr[15:2] == CONTROL_WORD) && s_axil_wdata[0];

  reg phase_set_reg;
  reg [3:0] phase_reg;
  reg resync_reg;
  wire [3:0] phase_on = (phase_reg == LAST_PHASE) ? 4'd0 : phase_reg + 1'b1;
  wire restart = rst_n && s_timing_valid && (!phase_set_reg || resync_reg);

  // a restarting strobe in phase 6 takes the record's cycle, so the crossing it ends has none
  wire in_record_phase = rst_n && phase_set_reg && (phase_on == RECORD_PHASE);
  wire record = in_record_phase && !restart;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_set_reg <= 1'b0;
      phase_reg     <= 4'd0;
      resync_reg    <= 1'b0;
    end else begin
      if (restart) begin
        phase_set_reg <= 1'b1;
        phase_reg     <= 4'd0;
      end else if (phase_set_reg) begin
        phase_reg <= phase_on;
      end
      resync_reg <= resync_write || (resync_reg && !s_timing_valid);
    end
  end

  // frame slots: none for the first three crossings, a slot under ten cycles after a sent one dropped
  reg  [         1:0] crossings_reg;
  reg  [SLOT_DELAY:1] framed_reg;
  reg  [         3:0] gap_reg;
  reg  [   WORDS-1:1] sent_reg;
  wire                slot_framed = framed_reg[SLOT_DELAY];
  wire                slot_sent = slot_framed && (gap_reg == WORDS);
  wire                slot_dropped = slot_framed && (gap_reg != WORDS);

  always @(posedge clk) begin
    if (!rst_n) begin
      crossings_reg <= 2'd0;
      framed_reg    <= {SLOT_DELAY{1'b0}};
      gap_reg       <= WORDS;
      sent_reg      <= {(WORDS - 1) {1'b0}};
    end else begin
      if (record && crossings_reg != 2'd3) crossings_reg <= crossings_reg + 1'b1;
      framed_reg <= {framed_reg[SLOT_DELAY-1:1], record && (crossings_reg == 2'd3)};
      gap_reg    <= slot_sent ? 4'd1 : (gap_reg == WORDS) ? gap_reg : gap_reg + 1'b1;
      sent_reg   <= {sent_reg[WORDS-2:1], slot_sent};
    end
  end

  // port against the slots
  always @(*) begin
    if (started_reg) begin
      assert (m_link_sof == slot_sent);
      assert (m_link_valid == (slot_sent || |sent_reg));
      assert (m_link_valid || m_link_data == {`BCP_WORD_W{1'b0}});
    end
  end

`ifdef COVER
  // frames back to back, a dropped slot followed by a sent one, reset inside a frame, a frame
  // after a record taken by a restart in phase 6
  reg back_reg;
  reg dropped_reg;
  reg unrecorded_reg;

  always @(posedge clk) begin
    back_reg       <= rst_n && sent_reg[WORDS-1];
    dropped_reg    <= rst_n && (dropped_reg || slot_dropped);
    unrecorded_reg <= rst_n && (unrecorded_reg || (in_record_phase && restart));
  end

  always @(*) begin
    if (started_reg) begin
      cover (m_link_sof && back_reg);
      cover (m_link_sof && dropped_reg);
      cover (m_link_sof && unrecorded_reg);
      cover (!rst_n && m_link_valid && !m_link_sof);
      // a frame with SAMPLE_PHASE 9 committed and playback on
      cover (m_link_sof && dut.u_control.phase_active_reg == 4'd9 && dut.u_sample.play_active_reg);
    end
  end
`endif

endmodule
