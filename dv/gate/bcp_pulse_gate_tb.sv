`timescale 1ns / 1ps
`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

// pulse processor netlist from unknown state, then one run of crossings with pulses
module bcp_pulse_gate_tb;
  localparam RESET_CYCLES = 4;
  localparam IDLE_CYCLES = 7;
  localparam CROSSINGS = 40;
  localparam CHANNELS = 48;
  localparam PEDESTAL_COUNTS = 32;
  localparam SAT = 1023;
  localparam FRAME_OFFSET = 52;
  localparam MARKED_AT_START = 4;
  localparam int SHAPE[6] = '{4, 40, 64, 44, 20, 6};

  // default channel table
  localparam int COEF[5] = '{2, 19, 31, 21, 10};
  localparam int PEDESTAL = 2656;
  localparam int GAIN = 68;
  localparam int SAT_LOW = 60;
  localparam int SAT_HIGH = 400;

  // register offsets
  localparam [15:0] REG_ID = 16'h0000;
  localparam [15:0] REG_TIMING_ERRORS = 16'h0014;
  localparam [15:0] REG_BAD_CROSSINGS = 16'h0028;
  localparam [15:0] REG_MARKED_FRAMES = 16'h002C;
  localparam [15:0] REG_DROPPED_FRAMES = 16'h0030;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  logic                              rst_n;
  logic                              s_timing_valid;
  logic                              s_timing_bcr;
  logic                              s_timing_ecr;
  logic                              s_timing_accept;
  logic [           `BCP_WORD_W-1:0] s_sample_data;
  logic                              s_sample_valid;
  logic                              s_sample_sof;
  logic [           `BCP_WORD_W-1:0] m_link_data;
  logic                              m_link_valid;
  logic                              m_link_sof;
  logic [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                              s_axil_awvalid;
  logic                              s_axil_awready;
  logic [       `BCP_REG_DATA_W-1:0] s_axil_wdata;
  logic [                       3:0] s_axil_wstrb;
  logic                              s_axil_wvalid;
  logic                              s_axil_wready;
  logic [                       1:0] s_axil_bresp;
  logic                              s_axil_bvalid;
  logic                              s_axil_bready;
  logic [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                              s_axil_arvalid;
  logic                              s_axil_arready;
  logic [       `BCP_REG_DATA_W-1:0] s_axil_rdata;
  logic [                       1:0] s_axil_rresp;
  logic                              s_axil_rvalid;
  logic                              s_axil_rready;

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

  wire [6:0] control = {
    m_link_valid,
    m_link_sof,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  int errors = 0;
  int frames_checked = 0;
  int marked_checked = 0;
  int towers_seen = 0;
  int cycle = 0;
  int first_strobe;

  int samples[CHANNELS][CROSSINGS];
  logic [63:0] frame_words[CROSSINGS][10];

  // reference model from the interface specification
  function automatic int sample_at(int channel, int crossing);
    if (crossing < 0 || crossing >= CROSSINGS) return 0;
    return samples[channel][crossing];
  endfunction

  function automatic int filter_at(int channel, int crossing);
    int sum = 0;
    for (int tap = 0; tap < 5; tap++) sum += COEF[tap] * sample_at(channel, crossing + tap - 2);
    return sum;
  endfunction

  function automatic bit saturated(int channel, int crossing);
    return sample_at(channel, crossing) == SAT;
  endfunction

  function automatic bit run_start(int channel, int crossing);
    return saturated(channel, crossing) && !saturated(channel, crossing - 1) &&
        !saturated(channel, crossing - 2) && !saturated(channel, crossing - 3);
  endfunction

  function automatic bit chosen(int channel, int crossing);
    bit early;
    if (run_start(channel, crossing)) begin
      early = sample_at(channel, crossing - 1) > SAT_HIGH &&
          sample_at(channel, crossing - 2) > SAT_LOW;
      if (early) return 1'b1;
    end
    if (run_start(channel, crossing - 1)) begin
      early = sample_at(channel, crossing - 2) > SAT_HIGH &&
          sample_at(channel, crossing - 3) > SAT_LOW;
      if (!early) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int tower_et(int channel, int crossing);
    longint excess;
    longint quotient;
    int f;
    if (chosen(channel, crossing)) return 1023;
    for (int k = crossing - 2; k <= crossing + 2; k++) if (saturated(channel, k)) return 0;
    f = filter_at(channel, crossing);
    if (!(f > filter_at(channel, crossing - 1) && f >= filter_at(channel, crossing + 1))) return 0;
    excess = longint'(f) - PEDESTAL;
    if (excess < 0) excess = 0;
    quotient = (excess * GAIN) >> 12;
    return quotient > 1023 ? 1023 : int'(quotient);
  endfunction

  // reflected CRC-32, words least significant bit first
  function automatic logic [31:0] frame_crc(logic [63:0] words[10]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int w = 0; w < 9; w++)
    for (int b = 0; b < 64; b++) begin
      crc = (crc[0] ^ words[w][b]) ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic void build_frame(int crossing);
    bit marked = crossing < MARKED_AT_START;
    logic [31:0] crc;
    frame_words[crossing][0] = 64'(crossing % 3564);
    for (int w = 1; w <= 8; w++) begin
      frame_words[crossing][w] = '0;
      for (int j = 0; j < 6; j++) begin
        int et = marked ? 0 : tower_et(6 * (w - 1) + j, crossing);
        frame_words[crossing][w][10*j+:10] = 10'(et);
        if (et != 0) towers_seen++;
      end
    end
    crc = frame_crc(frame_words[crossing]);
    frame_words[crossing][9] = {32'h0, marked ? ~crc : crc};
  endfunction

  function automatic void add_pulse(int channel, int peak, int amplitude);
    for (int k = -2; k <= 3; k++) begin
      int crossing = peak + k;
      if (crossing >= 0 && crossing < CROSSINGS) begin
        samples[channel][crossing] += (amplitude * SHAPE[k+2]) / 64;
        if (samples[channel][crossing] > SAT) samples[channel][crossing] = SAT;
      end
    end
  endfunction

  // check frame and example pulses of the specification
  function automatic void check_model();
    logic [63:0] words[10];
    words[0] = 64'h123;
    words[1] = 64'h008c1c0540e01c00;
    words[2] = 64'h0134460fc380c42a;
    words[3] = 64'h01dc701a46216c54;
    words[4] = 64'h02849a24c8c2147e;
    words[5] = 64'h032cc42f4b62bca8;
    words[6] = 64'h03d4ee39ce0364d2;
    words[7] = 64'h047d184450a40cfc;
    words[8] = 64'h0525424ed344b526;
    if (frame_crc(words) !== 32'hAF4881B8) begin
      $error("model: check frame CRC %h, expected AF4881B8", frame_crc(words));
      errors++;
    end
    if (tower_et(5, 12) != 502 || filter_at(5, 12) != 32909) begin
      $error("model: pulse of 500 gives ET %0d, f %0d, expected 502, 32909", tower_et(5, 12),
             filter_at(5, 12));
      errors++;
    end
    if (tower_et(30, 20) != 1023 || tower_et(30, 21) != 0 || tower_et(30, 19) != 0) begin
      $error("model: pulse of 1200 gives ET %0d %0d %0d around its peak, expected 0 1023 0",
             tower_et(30, 19), tower_et(30, 20), tower_et(30, 21));
      errors++;
    end
  endfunction

  function automatic void make_samples();
    for (int channel = 0; channel < CHANNELS; channel++)
    for (int crossing = 0; crossing < CROSSINGS; crossing++)
    samples[channel][crossing] = PEDESTAL_COUNTS;
    add_pulse(5, 12, 500);
    add_pulse(30, 20, 1200);
    // random pulses, overlaps allowed
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (channel == 5 || channel == 30) continue;
      repeat ($urandom_range(
          0, 2
      ))
      add_pulse(channel, $urandom_range(6, CROSSINGS - 6), $urandom_range(5, 1300));
    end
  endfunction

  function automatic logic [63:0] sample_word(int crossing, int word);
    logic [63:0] data = '0;
    for (int j = 0; j < 6; j++)
    data[10*j+:10] = crossing < CROSSINGS ? 10'(samples[6*word+j][crossing]) : 10'(PEDESTAL_COUNTS);
    return data;
  endfunction

  task automatic drive_unknown();
    s_timing_valid  = 1'bx;
    s_timing_bcr    = 1'bx;
    s_timing_ecr    = 1'bx;
    s_timing_accept = 1'bx;
    s_sample_data   = 'x;
    s_sample_valid  = 1'bx;
    s_sample_sof    = 1'bx;
    s_axil_awaddr   = 'x;
    s_axil_awvalid  = 1'bx;
    s_axil_wdata    = 'x;
    s_axil_wstrb    = 'x;
    s_axil_wvalid   = 1'bx;
    s_axil_bready   = 1'bx;
    s_axil_araddr   = 'x;
    s_axil_arvalid  = 1'bx;
    s_axil_rready   = 1'bx;
  endtask

  task automatic drive_idle();
    s_timing_valid  = 1'b0;
    s_timing_bcr    = 1'b0;
    s_timing_ecr    = 1'b0;
    s_timing_accept = 1'b0;
    s_sample_data   = '0;
    s_sample_valid  = 1'b0;
    s_sample_sof    = 1'b0;
    s_axil_awaddr   = '0;
    s_axil_awvalid  = 1'b0;
    s_axil_wdata    = '0;
    s_axil_wstrb    = '0;
    s_axil_wvalid   = 1'b0;
    s_axil_bready   = 1'b1;
    s_axil_araddr   = '0;
    s_axil_arvalid  = 1'b0;
    s_axil_rready   = 1'b1;
  endtask

  // inputs of a cycle are driven and its outputs checked at the falling edge
  task automatic check_link();
    int since = cycle - first_strobe - FRAME_OFFSET;
    int crossing = since >= 0 ? since / 10 : -1;
    int word = since >= 0 ? since % 10 : 0;
    bit expected = crossing >= 0 && crossing <= CROSSINGS - 4;
    if ($isunknown(control) || $isunknown(m_link_data)) begin
      $error(
          "cycle %0d: unknown output, control %b (link valid, sof, awready, wready, bvalid, arready, rvalid), link data %h",
          cycle, control, m_link_data);
      errors++;
    end else if (!expected) begin
      if (m_link_valid || m_link_sof || m_link_data != 0) begin
        $error("cycle %0d: expected an idle link, seen valid %b sof %b data %h", cycle,
               m_link_valid, m_link_sof, m_link_data);
        errors++;
      end
    end else if (!m_link_valid || m_link_sof != (word == 0) || m_link_data !== frame_words[crossing][word]) begin
      $error(
          "cycle %0d: frame of crossing %0d word %0d, expected %h with sof %b, seen valid %b sof %b data %h",
          cycle, crossing, word, frame_words[crossing][word], word == 0, m_link_valid, m_link_sof,
          m_link_data);
      errors++;
    end else if (word == 9) begin
      frames_checked++;
      if (crossing < MARKED_AT_START) marked_checked++;
    end
  endtask

  task automatic read_register(input [15:0] address, input [31:0] expected, input string name);
    @(negedge clk);
    s_axil_araddr  = address;
    s_axil_arvalid = 1'b1;
    #0.2;
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    if (s_axil_rresp !== 2'b00 || s_axil_rdata !== expected) begin
      $error("%s: expected %h OKAY, seen %h resp %b", name, expected, s_axil_rdata, s_axil_rresp);
      errors++;
    end
  endtask

  initial begin
    make_samples();
    check_model();
    for (int crossing = 0; crossing <= CROSSINGS - 4; crossing++) build_frame(crossing);
    first_strobe = RESET_CYCLES + IDLE_CYCLES;

    // reset values from the cycle after the first reset edge
    rst_n = 1'b0;
    drive_unknown();
    @(posedge clk);
    for (cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(
              control
          ) || control[6:5] !== 2'b00 || control[4:0] !== 5'b00000 || m_link_data !== '0) begin
        $error("reset cycle %0d: expected link and axil outputs low, seen control %b data %h",
               cycle, control, m_link_data);
        errors++;
      end
    end

    // released with idle inputs, then a strobe every ten cycles and eight words from phase 0
    @(negedge clk);
    drive_idle();
    rst_n = 1'b1;
    fork
      begin
        for (; cycle < first_strobe + FRAME_OFFSET + 10 * (CROSSINGS - 3); cycle++) begin
          automatic int since = cycle - first_strobe;
          automatic int crossing = since / 10;
          automatic int phase = since % 10;
          check_link();
          if (since >= 0) begin
            s_timing_valid = phase == 0;
            s_sample_valid = phase < 8;
            s_sample_sof   = phase == 0;
            s_sample_data  = phase < 8 ? sample_word(crossing, phase) : '0;
          end
          @(negedge clk);
        end
      end
      begin
        wait (cycle == first_strobe + 10 * (CROSSINGS - 6));
        read_register(REG_ID, 32'h4243_5050, "ID");
        read_register(REG_TIMING_ERRORS, 0, "TIMING_ERRORS");
        read_register(REG_BAD_CROSSINGS, 0, "BAD_CROSSINGS");
        read_register(REG_MARKED_FRAMES, MARKED_AT_START, "MARKED_FRAMES");
        read_register(REG_DROPPED_FRAMES, 0, "DROPPED_FRAMES");
      end
    join

    $display("summary: %0d frames checked, %0d of them marked, %0d towers above zero expected",
             frames_checked, marked_checked, towers_seen);
    if (frames_checked != CROSSINGS - 3 || towers_seen == 0) begin
      $error("expected %0d frames with towers", CROSSINGS - 3);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #5000;
    $fatal(1, "watchdog: no end after 5000 ns");
  end
endmodule
