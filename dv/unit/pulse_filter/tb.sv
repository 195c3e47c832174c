`timescale 1ns / 1ps

module tb;
  localparam int LANES = 6;
  localparam int GROUPS = 8;
  localparam int CHANNELS = 48;
  localparam int SW = 10;
  localparam int CW = 6;
  localparam int FW = 19;
  localparam int F_MIN = -163680;
  localparam int F_MAX = 158565;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         s_word_valid = 1'b0;
  logic [  2:0] s_word_index = '0;
  logic [ 59:0] s_word_data = '0;
  logic         s_word_run_start = 1'b0;
  logic         s_word_prev_bad = 1'b0;
  logic [179:0] filter_coefs = '0;
  logic [  5:0] s_choice = '0;
  wire          m_peak_valid;
  wire  [  2:0] m_peak_index;
  wire  [359:0] m_peak_samples;
  wire  [341:0] m_peak_filter;
  wire  [  5:0] m_peak_choice;

  always #1.25 clk = ~clk;

  bcp_pulse_filter dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_word_valid    (s_word_valid),
      .s_word_index    (s_word_index),
      .s_word_data     (s_word_data),
      .s_word_run_start(s_word_run_start),
      .s_word_prev_bad (s_word_prev_bad),
      .filter_coefs    (filter_coefs),
      .s_choice        (s_choice),
      .m_peak_valid    (m_peak_valid),
      .m_peak_index    (m_peak_index),
      .m_peak_samples  (m_peak_samples),
      .m_peak_filter   (m_peak_filter),
      .m_peak_choice   (m_peak_choice)
  );

  // shape of the specification's test pulse, k = -2 to 3
  int shape[6] = '{4, 40, 64, 44, 20, 6};
  int reset_coefs[5] = '{2, 19, 31, 21, 10};

  // channel history of the current run, by crossing number
  int x_seen[CHANNELS][int];
  int f_seen[CHANNELS][int];
  bit choice_seen[CHANNELS][int];
  int run_first[CHANNELS];
  int pulse_add[CHANNELS][int];

  typedef struct {
    longint cycle;
    int group;
    int pass;
    int samples[LANES][6];
    int filters[LANES][3];
    bit choices[LANES];
  } expect_t;

  typedef struct {
    longint cycle;
    int group;
    int pass;
  } capture_t;

  expect_t     pending            [    $];
  capture_t    captures           [    $];

  longint      cycle = 0;
  longint      watchdog;
  int unsigned seed;
  string       test;
  string       sample_mode;
  string       coef_mode;
  int          passes;
  int          max_run;
  int          max_gap;
  int          cut_rate;
  int          bad_rate;
  int          reset_rate;
  int          pass_count = 0;
  int          errors = 0;
  longint      checks = 0;
  int          groups_checked = 0;
  int          groups_sent = 0;
  int          runs = 0;
  int          cuts = 0;
  int          resets = 0;
  int          bad_passes = 0;
  int          shortened = 0;
  int          f_low_hits = 0;
  int          f_high_hits = 0;
  int          choice_hits = 0;
  bit          require_cover;
  bit          require_extremes;
  bit          forcing = 1'b0;
  int          forced             [LANES];

  function automatic int rnd(int range);
    return (range <= 0) ? 0 : int'($urandom % range);
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic int history(int channel, int crossing);
    if (crossing < run_first[channel] || !x_seen[channel].exists(crossing)) return 0;
    return x_seen[channel][crossing];
  endfunction

  function automatic int filtered(int channel, int crossing);
    if (!f_seen[channel].exists(crossing)) return 0;
    return f_seen[channel][crossing];
  endfunction

  function automatic bit choice_of(int channel, int crossing);
    if (crossing < run_first[channel] || !choice_seen[channel].exists(crossing)) return 1'b0;
    return choice_seen[channel][crossing];
  endfunction

  function automatic void clear_channel(int channel, int first);
    x_seen[channel].delete();
    f_seen[channel].delete();
    choice_seen[channel].delete();
    run_first[channel] = first;
  endfunction

  // the filter of the specification, f(n) = c0 x(n-2) + ... + c4 x(n+2)
  function automatic int filter_sum(int coefs[5], int x[5]);
    int sum = 0;
    for (int i = 0; i < 5; i++) sum += coefs[i] * x[i];
    return sum;
  endfunction

  function automatic int signed6(int value);
    return (value >= 32) ? value - 64 : value;
  endfunction

  // samples: test pulses over a pedestal, uniform, or the range ends
  function automatic int draw_sample(int channel, int crossing);
    string mode = sample_mode;
    int value;
    if (mode == "mixed") begin
      case (rnd(
          4
      ))
        0: mode = "random";
        1: mode = "extreme";
        default: mode = "pulses";
      endcase
    end
    if (mode == "random") return rnd(1024);
    if (mode == "extreme") return (rnd(4) == 0) ? rnd(1024) : ((rnd(3) == 0) ? 0 : 1023);
    if (rnd(7) == 0) begin
      int amplitude = (rnd(4) == 0) ? 1000 + rnd(2500) : rnd(1000);
      for (int k = 0; k < 6; k++)
      pulse_add[channel][crossing+k] = (pulse_add[channel].exists(crossing + k) ? pulse_add[
                                        channel][crossing+k] : 0) + amplitude * shape[k] / 64;
    end
    value = 32 + rnd(5) - 2;
    if (pulse_add[channel].exists(crossing)) begin
      value += pulse_add[channel][crossing];
      pulse_add[channel].delete(crossing);
    end
    return (value > 1023) ? 1023 : (value < 0) ? 0 : value;
  endfunction

  function automatic void draw_coefs(output int coefs[5]);
    string mode = coef_mode;
    if (mode == "mixed") mode = (rnd(3) == 0) ? "extreme" : (rnd(2) == 0) ? "random" : "reset";
    case (mode)
      "reset": coefs = reset_coefs;
      "extreme": begin
        int value = (rnd(2) == 0) ? -32 : 31;
        for (int i = 0; i < 5; i++) coefs[i] = (rnd(5) == 0) ? signed6(rnd(64)) : value;
      end
      default: for (int i = 0; i < 5; i++) coefs[i] = signed6(rnd(64));
    endcase
  endfunction

  // random values on every input the filter must ignore this cycle
  task automatic scramble();
    s_word_valid     = 1'b0;
    s_word_index     = 3'($urandom);
    s_word_data      = {$urandom, $urandom};
    s_word_run_start = 1'($urandom);
    s_word_prev_bad  = 1'($urandom);
    for (int i = 0; i < 6; i++) filter_coefs[30*i+:30] = 30'($urandom);
  endtask

  task automatic check_outputs();
    if (captures.size() != 0 && captures[0].cycle < cycle) void'(captures.pop_front());
    if (pending.size() != 0 && pending[0].cycle < cycle) begin
      fail($sformatf("group %0d of pass %0d never seen", pending[0].group, pending[0].pass));
      void'(pending.pop_front());
    end
    if (pending.size() != 0 && pending[0].cycle == cycle) begin
      expect_t x = pending.pop_front();
      groups_checked++;
      checks += 2;
      if (m_peak_valid !== 1'b1 || m_peak_index !== 3'(x.group))
        fail($sformatf(
             "pass %0d group %0d: valid %b index %0d", x.pass, x.group, m_peak_valid, m_peak_index
             ));
      for (int j = 0; j < LANES; j++) begin
        for (int i = 0; i < 6; i++) begin
          checks++;
          if (m_peak_samples[60*j+10*i+:10] !== 10'(x.samples[j][i]))
            fail($sformatf(
                 "pass %0d channel %0d x(n%0d) expected %0d seen %0d",
                 x.pass,
                 6 * x.group + j,
                 i - 3,
                 x.samples[j][i],
                 m_peak_samples[60*j+10*i+:10]
                 ));
        end
        for (int i = 0; i < 3; i++) begin
          checks++;
          if (m_peak_filter[57*j+19*i+:19] !== 19'(x.filters[j][i]))
            fail($sformatf(
                 "pass %0d channel %0d f(n%0d) expected %0d seen %0d",
                 x.pass,
                 6 * x.group + j,
                 i - 1,
                 x.filters[j][i],
                 $signed(
                     m_peak_filter[57*j+19*i+:19]
                 )
                 ));
        end
        checks++;
        if (m_peak_choice[j] !== x.choices[j])
          fail($sformatf(
               "pass %0d channel %0d choice expected %b seen %b",
               x.pass,
               6 * x.group + j,
               x.choices[j],
               m_peak_choice[j]
               ));
      end
    end else if (rst_n && m_peak_valid !== 1'b0) begin
      fail($sformatf("m_peak_valid %b with no group expected", m_peak_valid));
    end
  endtask

  // check this cycle's outputs, then drive random inputs for it
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > watchdog) begin
      $display("ERROR watchdog: no end after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    if (rst_n) check_outputs();
    else if (m_peak_valid !== 1'b0) fail($sformatf("m_peak_valid %b in reset", m_peak_valid));
    scramble();
    s_choice = 6'($urandom);
    if (captures.size() != 0 && captures[0].cycle == cycle) begin
      capture_t c = captures.pop_front();
      for (int j = 0; j < LANES; j++) begin
        int channel = 6 * c.group + j;
        if (c.pass >= run_first[channel]) choice_seen[channel][c.pass] = s_choice[j];
      end
    end
  endtask

  task automatic send_group(int pass, int group, bit run_start, bit prev_bad);
    expect_t  x;
    capture_t c;
    x.cycle = cycle + 4;
    x.group = group;
    x.pass = pass;
    s_word_valid = 1'b1;
    s_word_index = 3'(group);
    s_word_run_start = run_start;
    s_word_prev_bad = prev_bad;
    for (int j = 0; j < LANES; j++) begin
      int channel = 6 * group + j;
      int sample;
      int coefs[5];
      int window[5];
      if (run_start) clear_channel(channel, pass);
      else if (prev_bad && x_seen[channel].exists(pass - 1)) x_seen[channel][pass-1] = 0;
      sample = forcing ? forced[j] : draw_sample(channel, pass);
      draw_coefs(coefs);
      for (int i = 0; i < 6; i++) x.samples[j][i] = history(channel, pass - 6 + i);
      for (int i = 0; i < 4; i++) window[i] = history(channel, pass - 4 + i);
      window[4] = sample;
      x.filters[j][0] = filtered(channel, pass - 4);
      x.filters[j][1] = filtered(channel, pass - 3);
      x.filters[j][2] = filter_sum(coefs, window);
      x.choices[j] = choice_of(channel, pass - 1);
      if (x.choices[j]) choice_hits++;
      if (x.filters[j][2] == F_MIN) f_low_hits++;
      if (x.filters[j][2] == F_MAX) f_high_hits++;
      x_seen[channel][pass]   = sample;
      f_seen[channel][pass-2] = x.filters[j][2];
      s_word_data[10*j+:10]   = 10'(sample);
      for (int i = 0; i < 5; i++) filter_coefs[30*j+6*i+:6] = 6'(coefs[i]);
    end
    pending.push_back(x);
    c.cycle = cycle + 5;
    c.group = group;
    c.pass  = pass;
    captures.push_back(c);
    groups_sent++;
  endtask

  // one crossing: groups 0 to groups - 1 in consecutive cycles from this one
  task automatic send_pass(bit run_start, bit prev_bad, int groups);
    bit per_word = (rnd(8) == 0);
    for (int w = 0; w < groups; w++) begin
      send_group(pass_count, w, run_start, per_word ? 1'($urandom) : prev_bad);
      if (w + 1 < groups) step();
    end
    pass_count++;
  endtask

  // a run: crossings ten cycles apart, the last one possibly cut by the next run's start
  task automatic send_run();
    int length = 1 + rnd(max_run);
    runs++;
    for (int i = 0; i < length; i++) begin
      bit last = (i == length - 1);
      int groups = GROUPS;
      bit bad = (i > 0) && (rnd(100) < bad_rate);
      if (last && rnd(100) < cut_rate) begin
        groups = rnd(GROUPS);
        cuts++;
      end
      if (bad) bad_passes++;
      step();
      if (groups > 0) send_pass(i == 0, bad, groups);
      else pass_count++;
      if (!last) repeat (10 - groups) step();
      else if (groups < GROUPS) begin
        // the next run starts right after the cut
        repeat (rnd(3)) step();
      end else begin
        int gap = rnd(max_gap + 1);
        if (gap < 2) shortened++;
        repeat (gap) step();
      end
      if (reset_rate > 0 && rnd(1000) < reset_rate) begin
        do_reset();
        return;
      end
    end
  endtask

  task automatic do_reset();
    repeat (rnd(6)) step();
    rst_n = 1'b0;
    repeat (1 + rnd(3)) step();
    groups_sent -= pending.size();
    pending.delete();
    captures.delete();
    for (int ch = 0; ch < CHANNELS; ch++) clear_channel(ch, pass_count);
    rst_n = 1'b1;
    resets++;
  endtask

  // the specification's worked example: amplitude 500 over pedestal 32, reset coefficients
  task automatic run_directed();
    int samples[8] = '{32, 32, 63, 344, 532, 375, 188, 78};
    int expected[3] = '{26847, 32909, 27149};
    int window[5];
    int filter_of[8];
    int base;
    for (int n = 2; n < 6; n++) begin
      for (int i = 0; i < 5; i++) window[i] = (n - 2 + i < 8) ? samples[n-2+i] : 32;
      filter_of[n] = filter_sum(reset_coefs, window);
    end
    if (filter_of[3] != expected[0] || filter_of[4] != expected[1] || filter_of[5] != expected[2])
      fail($sformatf(
           "model: worked example gives f = %0d, %0d, %0d", filter_of[3], filter_of[4], filter_of[5]
           ));
    coef_mode = "reset";
    base = pass_count;
    for (int i = 0; i < 12; i++) begin
      step();
      for (int w = 0; w < GROUPS; w++) begin
        forcing = 1'b1;
        for (int j = 0; j < LANES; j++) forced[j] = (i < 8) ? samples[i] : 32;
        send_group(base + i, w, i == 0, 1'b0);
        forcing = 1'b0;
        if (w + 1 < GROUPS) step();
      end
      pass_count++;
      repeat (2) step();
    end
    // f(p) leaves with output crossing p = 4 in the pass of crossing 7
    runs++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("passes=%d", passes)) passes = 400;
    if (!$value$plusargs("max_run=%d", max_run)) max_run = 30;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 20;
    if (!$value$plusargs("cut_rate=%d", cut_rate)) cut_rate = 30;
    if (!$value$plusargs("bad_rate=%d", bad_rate)) bad_rate = 10;
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 0;
    if (!$value$plusargs("samples=%s", sample_mode)) sample_mode = "mixed";
    if (!$value$plusargs("coefs=%s", coef_mode)) coef_mode = "mixed";
    require_cover = $test$plusargs("require_cover");
    require_extremes = $test$plusargs("require_extremes");
    void'($urandom(seed));
    watchdog = 2000 + passes * (40 + max_gap);
    for (int ch = 0; ch < CHANNELS; ch++) clear_channel(ch, 0);
    $display("pulse filter bench: test %s, seed %0d, %0d passes, samples %s, coefficients %s",
             test, seed, passes, sample_mode, coef_mode);

    repeat (3) step();
    rst_n = 1'b1;

    if (test == "directed") run_directed();
    else if (test == "random") while (pass_count < passes) send_run();
    else $fatal(1, "unknown test %s", test);
    repeat (20) step();

    if (pending.size() != 0) fail($sformatf("%0d expected groups never seen", pending.size()));
    $display("%0d runs, %0d passes, %0d cut, %0d with a bad crossing before, %0d shortened gaps",
             runs, pass_count, cuts, bad_passes, shortened);
    $display("%0d resets, %0d carried choice bits, f at %0d: %0d, f at %0d: %0d", resets,
             choice_hits, F_MIN, f_low_hits, F_MAX, f_high_hits);
    if (require_cover) begin
      if (cuts == 0) fail("no run was cut");
      if (bad_passes == 0) fail("no crossing followed a bad one");
      if (choice_hits == 0) fail("no choice bit came back");
      if (reset_rate > 0 && resets == 0) fail("no reset");
    end
    if (require_extremes && (f_low_hits == 0 || f_high_hits == 0))
      fail("f did not reach both ends of its range");
    if (errors == 0 && groups_checked == groups_sent && groups_checked > 0)
      $display("TEST PASSED (%0d groups, %0d checks)", groups_checked, checks);
    else
      $error(
          "TEST FAILED: %0d errors, %0d of %0d groups checked", errors, groups_checked, groups_sent
      );
    $finish;
  end

endmodule
