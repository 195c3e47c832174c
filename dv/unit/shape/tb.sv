`timescale 1ns / 1ps

module tb;
  import shape_model_pkg::*;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          s_image_valid = 1'b0;
  logic [4895:0] s_strips = '0;
  logic [ 152:0] s_strip_link_error = '0;
  logic [   9:0] s_zeroed = '0;
  logic [4179:0] s_towers = '0;
  wire           m_valid;
  wire  [   2:0] m_col;
  wire  [ 127:0] m_concentration;
  wire  [ 127:0] m_width;
  wire  [ 127:0] m_had_fraction;
  wire  [  15:0] m_strip_sat;
  wire  [  15:0] m_link_error;
  wire  [   9:0] m_zeroed;

  always #1.25 clk = ~clk;

  bcp_shape dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_image_valid     (s_image_valid),
      .s_strips          (s_strips),
      .s_strip_link_error(s_strip_link_error),
      .s_zeroed          (s_zeroed),
      .s_towers          (s_towers),
      .m_valid           (m_valid),
      .m_col             (m_col),
      .m_concentration   (m_concentration),
      .m_width           (m_width),
      .m_had_fraction    (m_had_fraction),
      .m_strip_sat       (m_strip_sat),
      .m_link_error      (m_link_error),
      .m_zeroed          (m_zeroed)
  );

  // cases of interest, counted per checked window
  localparam int LIMIT_E8_ZERO = 0;
  localparam int LIMIT_E3_FULL = 1;
  localparam int LIMIT_E3_BELOW = 2;
  localparam int LIMIT_W_BELOW = 3;
  localparam int LIMIT_W_AT = 4;
  localparam int LIMIT_W_ABOVE = 5;
  localparam int LIMIT_C_ZERO = 6;
  localparam int LIMIT_CH_ZERO = 7;
  localparam int LIMIT_CONC_QUOTIENT = 8;
  localparam int LIMIT_HF_QUOTIENT = 9;
  localparam int LIMIT_WIDTH_QUOTIENT = 10;
  localparam int LIMIT_STRIP_254 = 11;
  localparam int LIMIT_CORE_FULL = 12;
  localparam int LIMIT_S_FULL = 13;
  localparam int LIMITS = 14;

  string limit_names[LIMITS] = '{
      "E8 = 0",
      "E3 = E8 > 0",
      "E3 = E8 - 1",
      "W = 4 E8 - 1",
      "W = 4 E8",
      "W = 4 E8 + 1",
      "C = 0, H > 0",
      "C + H = 0",
      "concentration 255 from the quotient",
      "hadronic fraction 255 from the quotient",
      "width 255 from the quotient",
      "strip of 254, no 255",
      "C or H at 4092",
      "s(0) = s(7) = 510"
  };

  // cases the directed run must reach
  string needed_hits[13] = '{
      "tie 0",
      "tie 1",
      "tie 2",
      "tie 3",
      "three or more maxima",
      "strip saturation",
      "link error",
      "concentration 254",
      "width 1",
      "width 254",
      "hadronic fraction 1",
      "hadronic fraction 254",
      "core edge window"
  };

  function automatic bit [LIMITS-1:0] limits_of(window_c x);
    bit [LIMITS-1:0] hit = '0;
    hit[LIMIT_E8_ZERO] = (x.e8 == 0);
    hit[LIMIT_E3_FULL] = (x.e8 > 0 && x.e3 == x.e8);
    hit[LIMIT_E3_BELOW] = (x.e3 + 1 == x.e8);
    hit[LIMIT_W_BELOW] = (x.w + 1 == 4 * x.e8);
    hit[LIMIT_W_AT] = (x.e8 > 0 && x.w == 4 * x.e8);
    hit[LIMIT_W_ABOVE] = (x.w == 4 * x.e8 + 1);
    hit[LIMIT_C_ZERO] = (x.c == 0 && x.h > 0);
    hit[LIMIT_CH_ZERO] = (x.c + x.h == 0);
    hit[LIMIT_CONC_QUOTIENT] = (x.concentration == 255 && x.e3 < x.e8);
    hit[LIMIT_HF_QUOTIENT] = (x.had_fraction == 255 && x.c > 0);
    hit[LIMIT_WIDTH_QUOTIENT] = (x.width == 255 && x.w < 4 * x.e8);
    hit[LIMIT_STRIP_254] = (x.strip_top == 254);
    hit[LIMIT_CORE_FULL] = (x.c == 4092 || x.h == 4092);
    hit[LIMIT_S_FULL] = (x.s[0] == 510 && x.s[7] == 510);
    return hit;
  endfunction

  // E3 is at least s(k*), so at least E8 / 8, and the concentration has no bin for 0
  covergroup window_cg with function sample (
      int unsigned concentration,
      int unsigned width,
      int unsigned had_fraction,
      int tie,
      int maxima,
      bit strip_sat,
      bit [LIMITS-1:0] limits
  );
    cp_concentration: coverpoint concentration {bins mid = {[1 : 254]}; bins full = {255};}
    cp_width: coverpoint width {bins zero = {0}; bins mid = {[1 : 254]}; bins full = {255};}
    cp_had_fraction: coverpoint had_fraction {
      bins zero = {0}; bins mid = {[1 : 254]}; bins full = {255};
    }
    cp_tie: coverpoint tie {
      bins none = {TIE_NONE};
      bins neighbor = {TIE_NEIGHBOR};
      bins centroid = {TIE_CENTROID};
      bins lower = {TIE_LOWER};
    }
    cp_maxima: coverpoint maxima {bins one = {1}; bins two = {2}; bins three = {[3 : 8]};}
    cp_strip_sat: coverpoint strip_sat;
    cp_e8_zero: coverpoint limits[LIMIT_E8_ZERO] {bins hit = {1};}
    cp_e3_full: coverpoint limits[LIMIT_E3_FULL] {bins hit = {1};}
    cp_e3_below: coverpoint limits[LIMIT_E3_BELOW] {bins hit = {1};}
    cp_w_below: coverpoint limits[LIMIT_W_BELOW] {bins hit = {1};}
    cp_w_at: coverpoint limits[LIMIT_W_AT] {bins hit = {1};}
    cp_w_above: coverpoint limits[LIMIT_W_ABOVE] {bins hit = {1};}
    cp_c_zero: coverpoint limits[LIMIT_C_ZERO] {bins hit = {1};}
    cp_ch_zero: coverpoint limits[LIMIT_CH_ZERO] {bins hit = {1};}
    cp_conc_quotient: coverpoint limits[LIMIT_CONC_QUOTIENT] {bins hit = {1};}
    cp_hf_quotient: coverpoint limits[LIMIT_HF_QUOTIENT] {bins hit = {1};}
    cp_width_quotient: coverpoint limits[LIMIT_WIDTH_QUOTIENT] {bins hit = {1};}
    cp_core_full: coverpoint limits[LIMIT_CORE_FULL] {bins hit = {1};}
    cp_s_full: coverpoint limits[LIMIT_S_FULL] {bins hit = {1};}
    x_tie_sat: cross cp_tie, cp_strip_sat;
  endgroup

  window_cg cover_windows = new();

  class expect_c;
    longint  cycle;
    image_c  img;
    int      index;
    column_c column;
  endclass

  class scoreboard_c;
    expect_c pending           [     $];
    int      errors                      = 0;
    int      columns                     = 0;
    int      added                       = 0;
    longint  checks                      = 0;
    int      kinds[string];
    int      limit_hits        [LIMITS];
    int      code_hits[string];

    function new();
      foreach (limit_hits[i]) limit_hits[i] = 0;
    endfunction

    function void add(image_c img, int index, longint image_cycle);
      for (int c = 0; c < COLS; c++) begin
        expect_c x = new();
        x.cycle  = image_cycle + 9 + c;
        x.img    = img;
        x.index  = index;
        x.column = new();
        x.column.compute(img, c);
        pending.push_back(x);
        added++;
      end
    endfunction

    function void flush();
      added -= pending.size();
      pending.delete();
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 40) $display("ERROR %s", text);
    endfunction

    function string describe(expect_c x, window_c w);
      return $sformatf(
          "image %0d (%s) window phi %0d eta %0d: s = %0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d C %0d H %0d (k* %0d E8 %0d E3 %0d W %0d)",
          x.index,
          x.img.kind,
          w.p,
          w.e,
          w.s[0],
          w.s[1],
          w.s[2],
          w.s[3],
          w.s[4],
          w.s[5],
          w.s[6],
          w.s[7],
          w.c,
          w.h,
          w.kstar,
          w.e8,
          w.e3,
          w.w
      );
    endfunction

    function void compare_code(string what, expect_c x, window_c w, int unsigned expected,
                               logic [7:0] seen);
      checks++;
      if (seen !== 8'(expected))
        fail($sformatf("%s expected %0d seen %0d: %s", what, expected, seen, describe(x, w)));
    endfunction

    function void count(window_c w);
      bit [LIMITS-1:0] hit = limits_of(w);
      for (int i = 0; i < LIMITS; i++) if (hit[i]) limit_hits[i]++;
      code_hits[$sformatf("tie %0d", w.tie)]++;
      if (w.maxima >= 3) code_hits["three or more maxima"]++;
      if (w.strip_sat) code_hits["strip saturation"]++;
      if (w.link_error) code_hits["link error"]++;
      if (w.concentration == 254) code_hits["concentration 254"]++;
      if (w.width == 1) code_hits["width 1"]++;
      if (w.width == 254) code_hits["width 254"]++;
      if (w.had_fraction == 1) code_hits["hadronic fraction 1"]++;
      if (w.had_fraction == 254) code_hits["hadronic fraction 254"]++;
      if (w.p == 15 || w.e == 7) code_hits["core edge window"]++;
      cover_windows.sample(w.concentration, w.width, w.had_fraction, w.tie, w.maxima, w.strip_sat,
                           hit);
    endfunction

    function void check(longint cycle);
      if (pending.size() != 0 && pending[0].cycle < cycle) begin
        fail($sformatf(
             "column %0d of image %0d expected at cycle %0d was never seen",
             pending[0].column.col,
             pending[0].index,
             pending[0].cycle
             ));
        void'(pending.pop_front());
      end
      if (pending.size() != 0 && pending[0].cycle == cycle) begin
        expect_c x = pending.pop_front();
        column_c s = x.column;
        columns++;
        kinds[x.img.kind]++;
        checks += 4;
        if (m_valid !== 1'b1 || m_col !== 3'(s.col))
          fail($sformatf(
               "image %0d column %0d at cycle %0d: m_valid %b m_col %0d",
               x.index,
               s.col,
               cycle,
               m_valid,
               m_col
               ));
        if (m_strip_sat !== s.strip_sat_bits())
          fail($sformatf(
               "image %0d column %0d strip saturation expected %h seen %h",
               x.index,
               s.col,
               s.strip_sat_bits(),
               m_strip_sat
               ));
        if (m_link_error !== s.link_error_bits())
          fail($sformatf(
               "image %0d column %0d link error expected %h seen %h",
               x.index,
               s.col,
               s.link_error_bits(),
               m_link_error
               ));
        if (m_zeroed !== 10'(x.img.zeroed))
          fail($sformatf(
               "image %0d column %0d zeroed expected %h seen %h",
               x.index,
               s.col,
               10'(x.img.zeroed),
               m_zeroed
               ));
        for (int p = 0; p < WINS; p++) begin
          window_c w = s.win[p];
          compare_code("concentration", x, w, w.concentration, m_concentration[8*p+:8]);
          compare_code("width", x, w, w.width, m_width[8*p+:8]);
          compare_code("hadronic fraction", x, w, w.had_fraction, m_had_fraction[8*p+:8]);
          count(w);
        end
      end else if (m_valid !== 1'b0) begin
        fail($sformatf("m_valid %b at cycle %0d with no column expected", m_valid, cycle));
      end
    endfunction
  endclass

  scoreboard_c sb;
  image_gen_c  gen;
  longint      cycle = 0;
  longint      watchdog;
  int unsigned seed;
  string       test;
  int          images;
  int          max_gap;
  int          reset_rate;
  int          lead;
  int          free_from;
  bit          require_cover;
  string       kinds         [$];
  string       kind_arg;
  int          sent = 0;
  int          resets = 0;

  // check this cycle's outputs, then drive its inputs
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > watchdog) begin
      $display("ERROR watchdog: no end after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    if (rst_n) sb.check(cycle);
    else if (m_valid !== 1'b0)
      sb.fail($sformatf("m_valid %b in reset at cycle %0d", m_valid, cycle));
  endtask

  task automatic scramble();
    for (int i = 0; i < 153; i++) s_strips[32*i+:32] = $urandom;
    for (int i = 0; i < 130; i++) s_towers[32*i+:32] = $urandom;
    s_towers[4179:4160] = 20'($urandom);
    s_strip_link_error = {5{$urandom}};
    s_zeroed = 10'($urandom);
  endtask

  // the image pulse, then the image held until it may change
  task automatic send(image_c img, int gap);
    s_image_valid      = 1'b1;
    s_strips           = img.strips_bits();
    s_strip_link_error = img.strip_err_bits();
    s_towers           = img.towers_bits();
    s_zeroed           = 10'(img.zeroed);
    sb.add(img, sent, cycle);
    sent++;
    step();
    s_image_valid = 1'b0;
    for (int i = 1; i < gap; i++) begin
      // the zeroed mask is defined only with the pulse
      s_zeroed = 10'($urandom);
      if (i >= free_from) scramble();
      step();
    end
  endtask

  // reset a few cycles into the sweep; the next image comes in the first cycle after it
  task automatic reset_sweep();
    int length = 1 + gen.rnd(3);
    sb.flush();
    rst_n = 1'b0;
    repeat (length) step();
    rst_n = 1'b1;
    resets++;
  endtask

  function automatic int gap_draw();
    return 10 + gen.rnd(max_gap - 9);
  endfunction

  task automatic send_next(image_c img);
    if (reset_rate > 0 && gen.rnd(100) < reset_rate) begin
      send(img, 1 + gen.rnd(18));
      reset_sweep();
    end else send(img, gap_draw());
  endtask

  function automatic void split_kinds();
    int start = 0;
    for (int i = 0; i <= kind_arg.len(); i++) begin
      if (i == kind_arg.len() || kind_arg[i] == ",") begin
        if (i > start) kinds.push_back(kind_arg.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // the model against the worked examples of the specification
  function automatic int check_examples();
    int unsigned profiles[9][8] = '{
        '{0, 0, 0, 100, 100, 10, 0, 0},
        '{0, 0, 10, 100, 100, 0, 0, 0},
        '{510, 0, 0, 0, 0, 0, 0, 510},
        '{0, 0, 0, 80, 0, 20, 0, 0},
        '{0, 0, 25, 0, 100, 0, 25, 0},
        '{0, 0, 0, 70, 0, 0, 0, 30},
        '{0, 0, 100, 0, 100, 0, 0, 10},
        '{10, 0, 0, 100, 0, 100, 0, 0},
        '{0, 0, 0, 0, 0, 0, 0, 0}
    };
    // k*, E8, E3, W, concentration, width
    int unsigned expected[9][6] = '{
        '{4, 210, 210, 110, 255, 33},
        '{3, 210, 210, 110, 255, 33},
        '{0, 1020, 510, 24990, 128, 255},
        '{3, 100, 80, 80, 204, 51},
        '{4, 150, 100, 200, 170, 85},
        '{3, 100, 70, 480, 179, 255},
        '{4, 210, 100, 490, 121, 149},
        '{3, 210, 100, 490, 121, 149},
        '{0, 0, 0, 0, 255, 0}
    };
    int unsigned fractions[4][3] = '{'{90, 10, 25}, '{300, 20, 16}, '{0, 5, 255}, '{0, 0, 0}};
    int wrong = 0;
    window_c x = new();

    for (int n = 0; n < 9; n++) begin
      x.from_strips(profiles[n], 0, 0);
      if (x.kstar != int'(expected[n][0]) || x.e8 != expected[n][1] || x.e3 != expected[n][2]
          || x.w != expected[n][3] || x.concentration != expected[n][4] || x.width != expected[n][5]) begin
        $display("ERROR model: worked example %0d gives k* %0d E8 %0d E3 %0d W %0d codes %0d %0d",
                 n, x.kstar, x.e8, x.e3, x.w, x.concentration, x.width);
        wrong++;
      end
    end

    // the first profile with the lower k would give 243 and 42
    x.from_strips(profiles[0], 0, 0);
    if (x.concentration_code(x.three_sum(3)) != 243 || x.width_code(x.second_moment(3)) != 42) begin
      $display("ERROR model: lower-k reading of the first example gives %0d %0d",
               x.concentration_code(x.three_sum(3)), x.width_code(x.second_moment(3)));
      wrong++;
    end

    // 64 W / E8 of the third example
    x.from_strips(profiles[2], 0, 0);
    if ((64 * x.w) / x.e8 != 1568) begin
      $display("ERROR model: third example 64 W / E8 is %0d", (64 * x.w) / x.e8);
      wrong++;
    end

    // the lower k would give the seventh profile k* = 2 and a width of 198
    x.from_strips(profiles[6], 0, 0);
    if (x.width_code(x.second_moment(2)) != 198) begin
      $display("ERROR model: lower-k reading of the seventh example gives width %0d", x.width_code(
               x.second_moment(2)));
      wrong++;
    end

    // rule 3 as the specification states it: W(a) <= W(b) exactly when 2 M1 <= (a + b) E8
    for (int n = 0; n < 9; n++) begin
      int unsigned m1 = 0;
      x.from_strips(profiles[n], 0, 0);
      for (int k = 0; k < 8; k++) m1 += k * x.s[k];
      for (int a = 0; a < 8; a++)
      for (int b = a + 1; b < 8; b++)
      if ((x.second_moment(a) <= x.second_moment(b)) != (2 * m1 <= (a + b) * x.e8)) begin
        $display("ERROR model: centroid test of example %0d, peaks %0d and %0d", n, a, b);
        wrong++;
      end
    end

    // limit cases that do not reverse
    x.from_strips('{1, 0, 0, 200, 99, 0, 0, 0}, 1, 300);
    if (x.e3 != 299 || x.e8 != 300 || x.concentration != 255 || x.had_fraction != 255) begin
      $display("ERROR model: one-way example gives E3 %0d E8 %0d codes %0d %0d", x.e3, x.e8,
               x.concentration, x.had_fraction);
      wrong++;
    end
    x.from_strips('{0, 0, 0, 100, 3, 0, 0, 34}, 0, 0);
    if (x.w + 1 != 4 * x.e8 || x.width != 255) begin
      $display("ERROR model: one-way example gives W %0d E8 %0d width %0d", x.w, x.e8, x.width);
      wrong++;
    end
    x.from_strips('{0, 0, 0, 0, 0, 90, 0, 0}, 0, 0);
    if (x.width != 0 || x.e8 == 0) begin
      $display("ERROR model: a single strip gives width %0d", x.width);
      wrong++;
    end

    for (int n = 0; n < 4; n++) begin
      x.from_strips(profiles[3], fractions[n][0], fractions[n][1]);
      if (x.had_fraction != fractions[n][2]) begin
        $display("ERROR model: C %0d H %0d gives hadronic fraction %0d", fractions[n][0],
                 fractions[n][1], x.had_fraction);
        wrong++;
      end
    end
    return wrong;
  endfunction

  // every profile and its mirror image give the same codes
  function automatic int check_mirrors();
    string names[5] = '{"examples", "ties", "plateau", "limits", "codes"};
    int wrong = 0;
    foreach (names[i])
    for (int n = 0; n < gen.list_size(names[i]); n++) begin
      window_c a = new(), b = new();
      profile_c x = gen.lists[names[i]][n];
      profile_c m = x.mirror();
      a.from_strips(x.s, 0, 0);
      b.from_strips(m.s, 0, 0);
      if (a.concentration != b.concentration || a.width != b.width) begin
        $display("ERROR model: %s profile %0d and its mirror give %0d %0d and %0d %0d", names[i],
                 n, a.concentration, a.width, b.concentration, b.width);
        wrong++;
      end
    end
    return wrong;
  endfunction

  task automatic run_directed();
    string list_kinds[5] = '{"examples", "ties", "plateau", "limits", "codes"};
    string image_kinds[14] = '{
        "saturation",
        "saturation",
        "strips_full",
        "strips_full",
        "towers_full",
        "towers_mix",
        "towers_mix",
        "edge",
        "zero",
        "small",
        "sparse",
        "mixed",
        "high",
        "tie_heavy"
    };
    foreach (list_kinds[i]) begin
      string kind = list_kinds[i];
      for (int parity = 0; parity < 2; parity++) begin
        gen.next[kind] = 0;
        while (gen.next[kind] < gen.list_size(kind)) send_next(gen.make(kind, parity, 1));
      end
    end
    foreach (image_kinds[i]) send_next(gen.make(image_kinds[i], i % 2));
  endtask

  task automatic run_random();
    for (int n = 0; n < images; n++) send_next(gen.make(kinds[gen.rnd(kinds.size())]));
  endtask

  initial begin
    int model_errors;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("images=%d", images)) images = 40;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 10;
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 0;
    if (!$value$plusargs("lead=%d", lead)) lead = 0;
    if (!$value$plusargs("free_from=%d", free_from)) free_from = 10;
    require_cover = $test$plusargs("require_cover");
    if (!$value$plusargs("kinds=%s", kind_arg))
      kind_arg = {
        "random,random,small,mixed,high,sparse,zero,saturation,strips_full,towers_full,",
        "towers_mix,edge,tie_heavy,examples,ties,plateau,limits,codes"
      };
    split_kinds();
    void'($urandom(seed));
    gen = new();
    sb = new();
    watchdog = 400 + 60 * (max_gap + 20) + images * (max_gap + 24);
    $display("shape bench: seed %0d, test %s, %0d images, gaps 10 to %0d, reset rate %0d%%", seed,
             test, images, max_gap, reset_rate);
    $display("profiles: %0d examples, %0d ties, %0d plateaus, %0d limits, %0d codes, %0d dropped",
             gen.list_size("examples"), gen.list_size("ties"), gen.list_size("plateau"),
             gen.list_size("limits"), gen.list_size("codes"), gen.dropped);

    model_errors = check_examples() + check_mirrors();
    sb.errors += model_errors;

    // random inputs under reset, then the first image in the first cycle after it
    scramble();
    repeat (3) step();
    rst_n = 1'b1;
    repeat (lead) step();

    if (test == "directed") run_directed();
    else if (test == "random") run_random();
    else $fatal(1, "unknown test %s", test);
    repeat (24) step();

    if (sb.pending.size() != 0)
      sb.fail($sformatf("%0d expected columns never seen", sb.pending.size()));
    foreach (sb.kinds[k]) $display("  %s: %0d columns", k, sb.kinds[k]);
    for (int i = 0; i < LIMITS; i++) begin
      $display("  cover %s: %0d windows", limit_names[i], sb.limit_hits[i]);
      if (require_cover && sb.limit_hits[i] == 0)
        sb.fail($sformatf("no window with %s", limit_names[i]));
    end
    foreach (sb.code_hits[k]) $display("  cover %s: %0d windows", k, sb.code_hits[k]);
    if (require_cover) begin
      foreach (needed_hits[i])
      if (!sb.code_hits.exists(needed_hits[i]))
        sb.fail($sformatf("no window with %s", needed_hits[i]));
    end
    $display("%0d images sent, %0d resets, %0d columns and %0d checks", sent, resets, sb.columns,
             sb.checks);
    // a reset can cut the columns of the image before it and of the one before that
    if (sb.errors == 0 && sb.columns == sb.added && sb.columns > 0
        && sb.columns >= (sent - 2 * resets) * COLS)
      $display("TEST PASSED (%0d columns, %0d checks)", sb.columns, sb.checks);
    else
      $error(
          "TEST FAILED: %0d errors, %0d of %0d columns checked", sb.errors, sb.columns, sb.added
      );
    $finish;
  end

endmodule
