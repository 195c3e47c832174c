`timescale 1ns / 1ps

module tb;
  localparam int LANES = 6;
  localparam int GROUPS = 8;
  localparam int CHANNELS = 48;
  localparam int SAT = 1023;
  localparam int F_MIN = -163680;
  localparam int F_MAX = 158565;
  localparam int PEDESTAL_MIN = -262144;
  localparam int PEDESTAL_MAX = 262143;
  localparam int KIND_NONE = 0;
  localparam int KIND_PEAK = 1;
  localparam int KIND_SAT_PEAK = 2;
  localparam int KIND_SAT_ZERO = 3;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         s_peak_valid = 1'b0;
  logic [  2:0] s_peak_index = '0;
  logic [359:0] s_peak_samples = '0;
  logic [341:0] s_peak_filter = '0;
  logic [  5:0] s_peak_choice = '0;
  logic [233:0] peak_tables = '0;
  logic [ 71:0] calib_gain = '0;
  logic [ 59:0] calib_noise_cut = '0;
  logic [  5:0] calib_enable = '0;
  wire  [  5:0] m_choice;
  wire          calib_valid;
  wire  [  2:0] calib_index;
  wire  [ 11:0] calib_kind;
  wire  [113:0] calib_excess;
  wire          m_tower_valid;
  wire  [  2:0] m_tower_index;
  wire  [ 59:0] m_tower_data;

  always #1.25 clk = ~clk;

  bcp_pulse_peak u_peak (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_peak_valid  (s_peak_valid),
      .s_peak_index  (s_peak_index),
      .s_peak_samples(s_peak_samples),
      .s_peak_filter (s_peak_filter),
      .s_peak_choice (s_peak_choice),
      .peak_tables   (peak_tables),
      .m_choice      (m_choice),
      .m_calib_valid (calib_valid),
      .m_calib_index (calib_index),
      .m_calib_kind  (calib_kind),
      .m_calib_excess(calib_excess)
  );

  bcp_pulse_calib u_calib (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_calib_valid  (calib_valid),
      .s_calib_index  (calib_index),
      .s_calib_kind   (calib_kind),
      .s_calib_excess (calib_excess),
      .calib_gain     (calib_gain),
      .calib_noise_cut(calib_noise_cut),
      .calib_enable   (calib_enable),
      .m_tower_valid  (m_tower_valid),
      .m_tower_index  (m_tower_index),
      .m_tower_data   (m_tower_data)
  );

  int shape[6] = '{4, 40, 64, 44, 20, 6};
  int reset_coefs[5] = '{2, 19, 31, 21, 10};

  typedef struct {
    int pedestal;
    int sat_low;
    int sat_high;
    int gain;
    int noise_cut;
    bit enable;
  } row_t;

  // one run of every channel: samples, filter values and table rows by crossing
  int xs[CHANNELS][int];
  int fs[CHANNELS][int];
  row_t rows[CHANNELS][int];
  int length;

  // expected results of the run by output crossing
  int exp_kind[CHANNELS][int];
  int exp_excess[CHANNELS][int];
  int exp_tower[CHANNELS][int];
  bit exp_choice[CHANNELS][int];
  bit fed_choice[CHANNELS][int];

  typedef struct {
    longint cycle;
    int crossing;
    int group;
  } expect_t;

  typedef struct {
    longint cycle;
    int stage;
    int crossing;
    int group;
  } drive_t;

  expect_t peak_pending[$];
  expect_t tower_pending[$];
  drive_t drives[3][$];

  longint cycle = 0;
  longint watchdog;
  int unsigned seed;
  string test;
  string mode;
  int segments;
  int max_length;
  int reset_rate;
  int errors = 0;
  longint checks = 0;
  int sent = 0;
  int peak_checked = 0;
  int tower_checked = 0;
  int resets = 0;
  int kind_hits[4] = '{0, 0, 0, 0};
  int hits[string];
  bit require_cover;
  int peak_flushed = 0;
  int tower_flushed = 0;

  // cases the covering runs must reach
  string needed[$] = '{
      "tower at s",
      "tower at s + 1",
      "runs four apart",
      "run extended by 1",
      "run extended by 2",
      "run extended by 3",
      "ET limited at 1023",
      "noise cut",
      "masked saturated tower",
      "ET equal to NOISE_CUT",
      "ET one below NOISE_CUT",
      "difference beyond 19 bits",
      "difference below -2^18"
  };

  function automatic int rnd(int range);
    return (range <= 0) ? 0 : int'($urandom % range);
  endfunction

  function automatic int pick(int count, int v0, int v1, int v2 = 0, int v3 = 0, int v4 = 0,
                              int v5 = 0, int v6 = 0);
    int values[7] = '{v0, v1, v2, v3, v4, v5, v6};
    return values[rnd(count)];
  endfunction

  function automatic int clip(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic int sample (int channel, int crossing);
    return xs[channel].exists(crossing) ? xs[channel][crossing] : 0;
  endfunction

  function automatic int filter_value(int channel, int crossing);
    return fs[channel].exists(crossing) ? fs[channel][crossing] : 0;
  endfunction

  // the run's samples and filter values
  function automatic void draw_run(int channel);
    int coefs[5] = reset_coefs;
    string kind = mode;
    xs[channel].delete();
    fs[channel].delete();
    if (kind == "mixed") begin
      case (rnd(
          8
      ))
        0, 1: kind = "runs";
        2: kind = "random";
        3: kind = "calib";
        default: kind = "pulses";
      endcase
    end
    for (int k = 0; k < length + 6; k++) xs[channel][k] = 32 + rnd(3) - 1;
    if (kind == "random") begin
      for (int k = 0; k < length + 6; k++)
      xs[channel][k] = (rnd(5) == 0) ? SAT : (rnd(2) == 0) ? 1022 - rnd(8) : rnd(1024);
    end else if (kind == "runs") begin
      // saturated samples one to five crossings apart, edges near the thresholds
      for (int k = 3; k < length + 2; k += 4 + rnd(8)) begin
        int gap = 1 + rnd(5);
        xs[channel][k-2] = pick(7, 59, 60, 61, 399, 400, 401, rnd(1023));
        xs[channel][k-1] = pick(6, 399, 400, 401, 1021, 1022, rnd(1023));
        xs[channel][k]   = SAT;
        if (rnd(2) == 0) xs[channel][k+gap] = SAT;
        if (rnd(3) == 0) xs[channel][k+1] = SAT;
      end
    end else if (kind == "pulses") begin
      for (int p = rnd(4); p < length + 3; p += 2 + rnd(7)) begin
        int amplitude = pick(5, rnd(300), rnd(1000), 500, 1200, 1000 + rnd(3000));
        for (int k = -2; k <= 3; k++)
        if (p + k >= 0) xs[channel][p+k] = xs[channel][p+k] + amplitude * shape[k+2] / 64;
      end
      for (int k = 0; k < length + 6; k++) xs[channel][k] = clip(xs[channel][k], 0, SAT);
    end else begin
      for (int k = 0; k < length + 6; k++) xs[channel][k] = rnd(1023);
    end
    if (kind != "pulses") for (int i = 0; i < 5; i++) coefs[i] = rnd(64) - 32;
    for (int k = -2; k <= length + 1; k++) begin
      if (kind == "calib") fs[channel][k] = pick(3, F_MIN, F_MAX, F_MIN + rnd(F_MAX - F_MIN + 1));
      else
        fs[channel][k] = coefs[0] * sample (
            channel, k - 2
        ) + coefs[1] * sample (
            channel, k - 1
        ) + coefs[2] * sample (
            channel, k
        ) + coefs[3] * sample (
            channel, k + 1
        ) + coefs[4] * sample (
            channel, k + 2
        );
    end
    hits[{"run kind ", kind}]++;
  endfunction

  function automatic void draw_rows(int channel);
    bit calib = (mode == "calib") || (rnd(6) == 0);
    rows[channel].delete();
    for (int n = -1; n <= length + 3; n++) begin
      row_t row;
      row.pedestal = calib ? pick(5, PEDESTAL_MIN, PEDESTAL_MAX, -rnd(2000), 2656,
                                  rnd(300000) - 150000) : 2656 + rnd(200) - 100;
      row.gain = calib ? pick(5, 0, 1, 4095, 68, rnd(4096)) : (rnd(3) == 0) ? rnd(4096) : 68;
      row.noise_cut = (rnd(3) == 0) ? rnd(1024) : (rnd(2) == 0) ? 0 : rnd(40);
      row.sat_low = (rnd(4) == 0) ? rnd(1024) : 60;
      row.sat_high = (rnd(4) == 0) ? rnd(1024) : 400;
      row.enable = (rnd(10) != 0);
      rows[channel][n] = row;
    end
  endfunction

  // thresholds at one below, at or one above the edge samples of each run start,
  // and the far ends one crossing later, where a second choice would differ
  function automatic void edge_thresholds(int channel, int start);
    if (rnd(3) == 0 || !rows[channel].exists(start + 1)) return;
    rows[channel][start].sat_high = clip(sample (channel, start - 1) + rnd(3) - 1, 0, 1023);
    rows[channel][start].sat_low = clip(sample (channel, start - 2) + rnd(3) - 1, 0, 1023);
    rows[channel][start+1].sat_high = pick(2, 0, 1023);
    rows[channel][start+1].sat_low = pick(2, 0, 1023);
  endfunction

  // the specification's rules, with saturated runs found by extension
  function automatic void expect_run(int channel);
    int last = -100;
    int chosen[int];
    exp_kind[channel].delete();
    exp_excess[channel].delete();
    exp_tower[channel].delete();
    exp_choice[channel].delete();
    for (int k = -3; k <= length + 2; k++) begin
      if (sample (channel, k) != SAT) continue;
      if (k - last > 3) begin
        bit high = sample (
            channel, k - 1
        ) > rows[channel][k].sat_high && sample (
            channel, k - 2
        ) > rows[channel][k].sat_low;
        chosen[high?k : k+1]   = 1;
        exp_choice[channel][k] = !high;
        hits[high?"tower at s" : "tower at s + 1"]++;
        if (last > -100 && k - last == 4) hits["runs four apart"]++;
      end else begin
        hits[$sformatf("run extended by %0d", k-last)]++;
      end
      last = k;
    end
    for (int n = 0; n < length; n++) begin
      row_t row = rows[channel][n];
      int f = filter_value(channel, n);
      longint excess = (f - row.pedestal > 0) ? f - row.pedestal : 0;
      longint quotient = excess * row.gain / 4096;
      int et = (quotient > 1023) ? 1023 : int'(quotient);
      bit near = 1'b0;
      int kind;
      for (int k = n - 2; k <= n + 2; k++) near |= (sample (channel, k) == SAT);
      // NOISE_CUT at or one above the ET now and then, for the edge of the cut
      if (test != "directed" && quotient < 1023 && rnd(6) == 0) begin
        rows[channel][n].noise_cut = int'(quotient) + rnd(2);
        row = rows[channel][n];
      end
      if (et < row.noise_cut) et = 0;
      if (chosen.exists(n)) kind = KIND_SAT_PEAK;
      else if (near) kind = KIND_SAT_ZERO;
      else if (f > filter_value(channel, n - 1) && f >= filter_value(channel, n + 1))
        kind = KIND_PEAK;
      else kind = KIND_NONE;
      exp_kind[channel][n] = kind;
      exp_excess[channel][n] = int'(excess);
      exp_tower[channel][n] = !row.enable ? 0 : (kind == KIND_SAT_PEAK) ? 1023 :
          (kind == KIND_PEAK) ? et : 0;
      if (!exp_choice[channel].exists(n)) exp_choice[channel][n] = 1'b0;
      if (kind == KIND_PEAK && quotient > 1023) hits["ET limited at 1023"]++;
      if (kind == KIND_PEAK && et == 0 && quotient > 0 && row.noise_cut > 0) hits["noise cut"]++;
      if (kind == KIND_PEAK && int'(quotient) == row.noise_cut && quotient > 0)
        hits["ET equal to NOISE_CUT"]++;
      if (kind == KIND_PEAK && int'(quotient) + 1 == row.noise_cut && quotient > 0)
        hits["ET one below NOISE_CUT"]++;
      if (f - row.pedestal > 262143) hits["difference beyond 19 bits"]++;
      if (f - row.pedestal < PEDESTAL_MIN) hits["difference below -2^18"]++;
      if (!row.enable && kind == KIND_SAT_PEAK) hits["masked saturated tower"]++;
      if (kind == KIND_PEAK && row.gain == 4095 && excess > 400000) hits["largest product"]++;
    end
  endfunction

  task automatic scramble();
    s_peak_valid = 1'b0;
    s_peak_index = 3'($urandom);
    for (int i = 0; i < 12; i++) s_peak_samples[30*i+:30] = 30'($urandom);
    for (int i = 0; i < 12; i++) s_peak_filter[29*i+:29] = 29'($urandom);
    s_peak_choice = 6'($urandom);
    for (int i = 0; i < 6; i++) peak_tables[39*i+:39] = {$urandom, 7'($urandom)};
    calib_gain = {$urandom, $urandom, 8'($urandom)};
    calib_noise_cut = {$urandom, 28'($urandom)};
    calib_enable = 6'($urandom);
  endtask

  // later stages take their table rows in their own cycles
  task automatic apply_drives();
    for (int queue = 0; queue < 3; queue++) begin
      if (drives[queue].size() == 0 || drives[queue][0].cycle != cycle) continue;
      begin
        drive_t d = drives[queue].pop_front();
        for (int j = 0; j < LANES; j++) begin
          row_t row = rows[6*d.group+j][d.crossing];
          case (d.stage)
            1: calib_gain[12*j+:12] = 12'(row.gain);
            4: calib_noise_cut[10*j+:10] = 10'(row.noise_cut);
            default: calib_enable[j] = row.enable;
          endcase
        end
      end
    end
  endtask

  task automatic check_outputs();
    if (peak_pending.size() != 0 && peak_pending[0].cycle == cycle) begin
      expect_t x = peak_pending.pop_front();
      peak_checked++;
      checks += 2;
      if (calib_valid !== 1'b1 || calib_index !== 3'(x.group))
        fail($sformatf(
             "crossing %0d group %0d: calib valid %b index %0d",
             x.crossing,
             x.group,
             calib_valid,
             calib_index
             ));
      for (int j = 0; j < LANES; j++) begin
        int channel = 6 * x.group + j;
        checks += 3;
        fed_choice[channel][x.crossing] = m_choice[j];
        if (calib_kind[2*j+:2] !== 2'(exp_kind[channel][x.crossing]))
          fail($sformatf(
               "crossing %0d channel %0d kind expected %0d seen %0d",
               x.crossing,
               channel,
               exp_kind[channel][x.crossing],
               calib_kind[2*j+:2]
               ));
        if (calib_excess[19*j+:19] !== 19'(exp_excess[channel][x.crossing]))
          fail($sformatf(
               "crossing %0d channel %0d excess expected %0d seen %0d",
               x.crossing,
               channel,
               exp_excess[channel][x.crossing],
               calib_excess[19*j+:19]
               ));
        if (m_choice[j] !== exp_choice[channel][x.crossing])
          fail($sformatf(
               "crossing %0d channel %0d choice expected %b seen %b",
               x.crossing,
               channel,
               exp_choice[channel][x.crossing],
               m_choice[j]
               ));
      end
    end else if (calib_valid !== 1'b0) fail("calib valid with no group expected");

    if (tower_pending.size() != 0 && tower_pending[0].cycle == cycle) begin
      expect_t x = tower_pending.pop_front();
      tower_checked++;
      checks += 2;
      if (m_tower_valid !== 1'b1 || m_tower_index !== 3'(x.group))
        fail($sformatf(
             "crossing %0d group %0d: tower valid %b index %0d",
             x.crossing,
             x.group,
             m_tower_valid,
             m_tower_index
             ));
      for (int j = 0; j < LANES; j++) begin
        int channel = 6 * x.group + j;
        int kind = exp_kind[channel][x.crossing];
        checks++;
        kind_hits[kind]++;
        if (m_tower_data[10*j+:10] !== 10'(exp_tower[channel][x.crossing]))
          fail($sformatf(
               "crossing %0d channel %0d ET expected %0d seen %0d (kind %0d, f %0d, x %0d %0d %0d %0d %0d %0d)",
               x.crossing,
               channel,
               exp_tower[channel][x.crossing],
               m_tower_data[10*j+:10],
               kind,
               filter_value(
                   channel, x.crossing
               ),
               sample (
                   channel, x.crossing - 3
               ),
               sample (
                   channel, x.crossing - 2
               ),
               sample (
                   channel, x.crossing - 1
               ),
               sample (
                   channel, x.crossing
               ),
               sample (
                   channel, x.crossing + 1
               ),
               sample (
                   channel, x.crossing + 2
               )
               ));
      end
    end else if (m_tower_valid !== 1'b0) fail("tower valid with no group expected");
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > watchdog) begin
      $display("ERROR watchdog: no end after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    if (rst_n) check_outputs();
    else if (calib_valid !== 1'b0 || m_tower_valid !== 1'b0)
      fail($sformatf("valid %b %b in reset", calib_valid, m_tower_valid));
    scramble();
    apply_drives();
  endtask

  // the window of output crossing n for one group, as the filter delivers it
  task automatic send_group(int crossing, int group);
    expect_t x;
    s_peak_valid = 1'b1;
    s_peak_index = 3'(group);
    for (int j = 0; j < LANES; j++) begin
      int   channel = 6 * group + j;
      row_t row = rows[channel][crossing];
      for (int i = 0; i < 6; i++)
      s_peak_samples[60*j+10*i+:10] = 10'(sample (channel, crossing - 3 + i));
      for (int i = 0; i < 3; i++)
      s_peak_filter[57*j+19*i+:19] = 19'(filter_value(channel, crossing - 1 + i));
      s_peak_choice[j] = fed_choice[channel].exists(crossing - 1) ?
          fed_choice[channel][crossing-1] : 1'b0;
      peak_tables[39*j+:39] = {10'(row.sat_high), 10'(row.sat_low), 19'(row.pedestal)};
    end
    x.cycle = cycle + 1;
    x.crossing = crossing;
    x.group = group;
    peak_pending.push_back(x);
    x.cycle = cycle + 6;
    tower_pending.push_back(x);
    for (int queue = 0; queue < 3; queue++) begin
      drive_t d;
      d.stage = (queue == 0) ? 1 : queue + 3;
      d.cycle = cycle + d.stage;
      d.crossing = crossing;
      d.group = group;
      drives[queue].push_back(d);
    end
    sent++;
  endtask

  task automatic new_run(int run_length);
    length = run_length;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      draw_run(ch);
      draw_rows(ch);
      for (int k = 0; k < length + 2; k++)
      if (sample (
              ch, k
          ) == SAT && sample (
              ch, k - 1
          ) != SAT && sample (
              ch, k - 2
          ) != SAT && sample (
              ch, k - 3
          ) != SAT)
        edge_thresholds(ch, k);
      expect_run(ch);
      fed_choice[ch].delete();
    end
  endtask

  task automatic play_run();
    for (int n = 0; n < length; n++) begin
      int spacing = (rnd(10) == 0) ? pick(5, 8, 9, 11, 14, 25) : 10;
      for (int w = 0; w < GROUPS; w++) begin
        step();
        send_group(n, w);
      end
      repeat (spacing - GROUPS) step();
      if (reset_rate > 0 && rnd(1000) < reset_rate) begin
        repeat (rnd(8)) step();
        rst_n = 1'b0;
        repeat (1 + rnd(3)) step();
        peak_flushed += peak_pending.size();
        tower_flushed += tower_pending.size();
        peak_pending.delete();
        tower_pending.delete();
        foreach (drives[queue]) drives[queue].delete();
        rst_n = 1'b1;
        resets++;
        return;
      end
    end
  endtask

  // the specification's worked examples in channel 0: amplitudes 500 and 1200
  task automatic run_directed();
    int pulse500 [6] = '{63, 344, 532, 375, 188, 78};
    int pulse1200[6] = '{107, 782, 1023, 857, 407, 144};
    int pulse2000[6] = '{157, 1023, 1023, 1023, 657, 219};
    length = 24;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      xs[ch].delete();
      fs[ch].delete();
      rows[ch].delete();
      for (int k = 0; k < length + 6; k++) xs[ch][k] = 32;
      for (int n = -1; n <= length + 3; n++)
      rows[ch][n] = '{
          pedestal: 2656,
          sat_low: 60,
          sat_high: 400,
          gain: 68,
          noise_cut: 0,
          enable: 1'b1
      };
    end
    for (int k = 0; k < 6; k++) begin
      xs[0][4+k]  = pulse500[k];
      xs[0][14+k] = pulse1200[k];
      xs[1][8+k]  = pulse2000[k];
    end
    // the samples of design review row 94 form one run in channel 2
    xs[2][5]  = 100;
    xs[2][6]  = 200;
    xs[2][7]  = SAT;
    xs[2][8]  = 900;
    xs[2][9]  = SAT;
    xs[2][10] = 400;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int k = -2; k <= length + 1; k++)
      fs[ch][k] = 2 * sample (ch, k - 2) + 19 * sample (ch, k - 1) + 31 * sample (ch, k) +
          21 * sample (ch, k + 1) + 10 * sample (ch, k + 2);
      expect_run(ch);
      fed_choice[ch].delete();
    end
    if (fs[0][6] != 32909 || exp_tower[0][6] != 502) fail("model: amplitude 500 example");
    if (exp_tower[0][16] != 1023 || exp_tower[0][15] != 0 || exp_tower[0][17] != 0)
      fail("model: amplitude 1200 example");
    for (int n = 7; n <= 13; n++)
      if (exp_tower[1][n] != ((n == 10) ? 1023 : 0))
        fail("model: saturated crossing p - 1 example");
    for (int n = 5; n <= 11; n++)
      if (exp_tower[2][n] != ((n == 8) ? 1023 : 0)) fail("model: design review row 94 example");
    play_run();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("mode=%s", mode)) mode = "mixed";
    if (!$value$plusargs("segments=%d", segments)) segments = 20;
    if (!$value$plusargs("max_length=%d", max_length)) max_length = 40;
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 0;
    require_cover = $test$plusargs("require_cover");
    void'($urandom(seed));
    watchdog = 2000 + segments * (max_length + 2) * 30;
    $display("pulse peak bench: test %s, seed %0d, mode %s, %0d runs of up to %0d crossings", test,
             seed, mode, segments, max_length);

    repeat (3) step();
    rst_n = 1'b1;

    if (test == "directed") run_directed();
    else if (test == "random") begin
      for (int i = 0; i < segments; i++) begin
        new_run(1 + rnd(max_length));
        play_run();
        // the last groups leave before the next run replaces the expectations
        repeat (7 + rnd(20)) step();
      end
    end else $fatal(1, "unknown test %s", test);
    repeat (12) step();

    if (peak_pending.size() != 0 || tower_pending.size() != 0)
      fail($sformatf(
           "%0d peak and %0d tower groups never seen", peak_pending.size(), tower_pending.size()));
    $display("%0d groups, %0d resets; kinds: none %0d, peak %0d, saturated tower %0d, zero %0d",
             sent, resets, kind_hits[KIND_NONE], kind_hits[KIND_PEAK], kind_hits[KIND_SAT_PEAK],
             kind_hits[KIND_SAT_ZERO]);
    foreach (hits[k]) $display("  cover %s: %0d", k, hits[k]);
    if (require_cover) begin
      foreach (needed[i]) if (!hits.exists(needed[i])) fail({"never reached: ", needed[i]});
      foreach (kind_hits[i]) if (kind_hits[i] == 0) fail($sformatf("kind %0d never seen", i));
      if (reset_rate > 0 && resets == 0) fail("no reset");
    end
    if (errors == 0 && peak_checked + peak_flushed == sent && tower_checked + tower_flushed == sent
        && tower_checked > 0)
      $display("TEST PASSED (%0d groups, %0d checks)", sent, checks);
    else
      $error(
          "TEST FAILED: %0d errors, %0d and %0d of %0d groups checked",
          errors,
          peak_checked,
          tower_checked,
          sent
      );
    $finish;
  end

endmodule
