// the reference model against the worked examples of the specification, needing no design
class bcp_model_check;
  int unsigned checks;

  function void expect_codes(string name, int unsigned s[8], int peak, int unsigned e8,
                                       int unsigned e3, int unsigned w, int unsigned conc,
                                       int unsigned width);
    int got_peak, rule;
    int unsigned got_e8, got_e3, got_w, codes[3];
    bcp_rt_model::shape_codes(s, 0, 0, got_peak, got_e8, got_e3, got_w, codes, rule);
    checks++;
    if (got_peak != peak || got_e8 != e8 || got_e3 != e3 || got_w != w || codes[0] != conc ||
        codes[1] != width)
      bcp_error($sformatf(
                "%s: k* %0d E8 %0d E3 %0d W %0d codes %0d %0d, specified %0d %0d %0d %0d %0d %0d",
                name, got_peak, got_e8, got_e3, got_w, codes[0], codes[1], peak, e8, e3, w, conc,
                width));
  endfunction

  function void expect_fraction(int unsigned c, int unsigned h, int unsigned fraction);
    int unsigned s[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int peak, rule;
    int unsigned e8, e3, w, codes[3];
    bcp_rt_model::shape_codes(s, c, h, peak, e8, e3, w, codes, rule);
    checks++;
    if (codes[2] != fraction)
      bcp_error($sformatf("C = %0d, H = %0d: hadronic fraction %0d, specified %0d", c, h, codes[2],
                          fraction));
  endfunction

  // the worked examples of section Shower shape
  task examples();
    expect_codes("row 1", '{0, 0, 0, 100, 100, 10, 0, 0}, 4, 210, 210, 110, 255, 33);
    expect_codes("row 2", '{0, 0, 10, 100, 100, 0, 0, 0}, 3, 210, 210, 110, 255, 33);
    expect_codes("row 3", '{510, 0, 0, 0, 0, 0, 0, 510}, 0, 1020, 510, 24990, 128, 255);
    expect_codes("row 4", '{0, 0, 0, 80, 0, 20, 0, 0}, 3, 100, 80, 80, 204, 51);
    expect_codes("row 5", '{0, 0, 25, 0, 100, 0, 25, 0}, 4, 150, 100, 200, 170, 85);
    expect_codes("row 6", '{0, 0, 0, 70, 0, 0, 0, 30}, 3, 100, 70, 480, 179, 255);
    expect_codes("row 7", '{0, 0, 100, 0, 100, 0, 0, 10}, 4, 210, 100, 490, 121, 149);
    expect_codes("row 8", '{10, 0, 0, 100, 0, 100, 0, 0}, 3, 210, 100, 490, 121, 149);
    expect_codes("all zero", '{0, 0, 0, 0, 0, 0, 0, 0}, 0, 0, 0, 0, 255, 0);
    // the implications that do not reverse
    expect_codes("E3 < E8 at 255", '{1, 0, 0, 200, 99, 0, 0, 0}, 3, 300, 299, 108, 255, 23);
    expect_codes("W = 4 E8 - 1", '{0, 0, 0, 100, 3, 0, 0, 34}, 3, 137, 103, 547, 192, 255);
    expect_codes("single strip", '{0, 0, 0, 0, 0, 40, 0, 0}, 5, 40, 40, 0, 255, 0);
    expect_fraction(90, 10, 25);
    expect_fraction(300, 20, 16);
    expect_fraction(0, 5, 255);
    expect_fraction(0, 0, 0);
    expect_fraction(1, 300, 255);
  endtask

  // rule 3 by W against the centroid form of the specification, and mirrors with equal codes
  task random_profiles(int count);
    for (int n = 0; n < count; n++) begin
      int unsigned s[8], mirror[8];
      int peak, mirror_peak, rule, mirror_rule;
      int unsigned e8, e3, w, codes[3], me8, me3, mw, mcodes[3], m1 = 0;
      foreach (s[k]) s[k] = $urandom_range(3) == 0 ? $urandom_range(510) : $urandom_range(4) * 25;
      foreach (s[k]) mirror[7-k] = s[k];
      bcp_rt_model::shape_codes(s, 0, 0, peak, e8, e3, w, codes, rule);
      bcp_rt_model::shape_codes(mirror, 0, 0, mirror_peak, me8, me3, mw, mcodes, mirror_rule);
      checks++;
      if (e3 != me3 || w != mw || codes != mcodes)
        bcp_error($sformatf("profile %p and its mirror give %p and %p", s, codes, mcodes));
      foreach (s[k]) m1 += k * s[k];
      for (int a = 0; a < 8; a++)
      for (int b = a + 1; b < 8; b++) begin
        int unsigned wa = 0, wb = 0;
        foreach (s[m]) begin
          wa += int'(s[m]) * (m - a) * (m - a);
          wb += int'(s[m]) * (m - b) * (m - b);
        end
        if ((wa <= wb) != (2 * m1 <= (a + b) * e8))
          bcp_error($sformatf("profile %p: W(%0d) %0d, W(%0d) %0d against 2 M1 %0d, (a + b) E8 %0d", s,
                              a, wa, b, wb, 2 * m1, (a + b) * e8));
      end
    end
  endtask

  // one window through the whole result computation: em test with each shape test enabled alone
  task window_tests();
    bcp_rt_model model = new();
    bit [9:0] image[418];
    bit fed[418];
    bit [7:0] strips[BCP_STRIP_POSITIONS][4];
    bit flag[BCP_STRIP_POSITIONS];
    int unsigned profile[8] = '{0, 0, 0, 80, 0, 20, 0, 0};
    bcp_word_t result[10];
    foreach (image[p]) begin
      image[p] = 0;
      fed[p] = 0;
    end
    foreach (strips[q, k]) strips[q][k] = 0;
    foreach (flag[q]) flag[q] = 0;
    // window (5, 2): em 90 in one core tower, had 10, so C = 90 and H = 10 give a fraction of 25
    image[bcp_rt_model::env_pos(0, 6, 3)] = 90;
    image[bcp_rt_model::env_pos(1, 6, 3)] = 10;
    for (int k = 0; k < 8; k++) strips[9*5+2+k/4][k%4] = profile[k];
    for (int k = 0; k < 16; k++)
    for (int b = 0; b < 25; b++) model.active.cluster[k][b] = 50;
    // set 0 concentration 204 at its minimum, set 1 above, set 2 width 51 at its maximum, set 3
    // below, set 4 fraction 25 at its maximum, set 5 below, set 8 in tau mode with a failing test
    model.active.shape_enable[0] = 1;
    model.active.min_conc[0][2] = 204;
    model.active.shape_enable[1] = 1;
    model.active.min_conc[1][2] = 205;
    model.active.shape_enable[2] = 2;
    model.active.max_width[2][2] = 51;
    model.active.shape_enable[3] = 2;
    model.active.max_width[3][2] = 50;
    model.active.shape_enable[4] = 4;
    model.active.max_hadf[4][2] = 25;
    model.active.shape_enable[5] = 4;
    model.active.max_hadf[5][2] = 24;
    model.active.tau_mode[8] = 1;
    model.active.shape_enable[8] = 7;
    model.active.min_conc[8][2] = 255;
    model.compute_result(0, 0, image, image, fed, 0, strips, flag, 0, result);
    checks++;
    if (!result[1][0] || result[1][4:1] != 5 || result[1][7:5] != 2 ||
        result[1][23:8] != 16'hFFD5)
      bcp_error($sformatf("window (5, 2): object %016h, expected hits ffd5", result[1]));
    // a strip of 255 in the core passes every shape test
    strips[9*6+3][1] = 255;
    model.compute_result(0, 0, image, image, fed, 0, strips, flag, 0, result);
    checks++;
    if (result[1][23:8] != 16'hFFFF)
      bcp_error($sformatf("window (5, 2) with a strip of 255: hits %04h, expected ffff",
                          result[1][23:8]));
    // a flagged strip position in the core raises the link-error bit, and the mask bits follow
    strips[9*6+3][1] = 0;
    flag[9*6+3] = 1;
    model.compute_result(0, 0, image, image, fed, 0, strips, flag, 10'h204, result);
    checks++;
    if (!result[1][63] || result[9][54:45] != 10'h204)
      bcp_error($sformatf("flagged strip position: object %016h, word 9 %016h", result[1],
                          result[9]));
  endtask

  // ring (0, 4), bin 3 under the reset COL_BIN; rows that are not live read zero
  function void expect_estimate(string name, int unsigned towers[16], bit live_rows[16],
                                int unsigned ceiling, int unsigned scale, int unsigned offset,
                                int unsigned n, int unsigned sum, int unsigned estimate);
    bcp_tables t = new();
    bit [9:0] raw[418];
    bit live[418];
    int unsigned got_sum, got_n, got;
    foreach (raw[p]) begin
      raw[p]  = 0;
      live[p] = 0;
    end
    t.pu_ceil[0][3]   = ceiling;
    t.pu_scale[0][3]  = scale;
    t.pu_offset[0][3] = offset;
    for (int y = 1; y <= 16; y++) begin
      int pos = bcp_rt_model::env_pos(0, y, 4);
      live[pos] = live_rows[y-1];
      raw[pos]  = live_rows[y-1] ? towers[y-1] : 0;
    end
    got = bcp_rt_model::ring_estimate(t, raw, live, 0, 4, got_sum, got_n);
    checks++;
    if (got_n != n || got_sum != sum || got != estimate)
      bcp_error($sformatf("%s: n %0d sum %0d S %0d, specified %0d %0d %0d", name, got_n, got_sum, got,
                          n, sum, estimate));
  endfunction

  // the worked examples of section Pile-up subtraction
  task pileup_examples();
    int unsigned reciprocals[16] = '{
        65536, 32768, 21846, 16384, 13108, 10923, 9363, 8192,
        7282, 6554, 5958, 5462, 5042, 4682, 4370, 4096
    };
    int unsigned towers[16];
    bit live_rows[16];
    bcp_tables t = new();
    bit [9:0] raw[418], corrected[418];
    bit live[418];
    int unsigned given[4] = '{1023, 1022, 100, 15};
    int unsigned subtracted[4] = '{1023, 1002, 80, 0};
    int rows[4] = '{0, 5, 17, 18};

    checks++;
    if (bcp_rt_model::reciprocal(0) != 0) bcp_error("K(0) is not 0");
    foreach (reciprocals[i]) begin
      checks++;
      if (bcp_rt_model::reciprocal(i + 1) != reciprocals[i])
        bcp_error($sformatf("K(%0d) = %0d, specified %0d", i + 1, bcp_rt_model::reciprocal(i + 1),
                            reciprocals[i]));
    end

    foreach (towers[y]) begin
      towers[y] = 20;
      live_rows[y] = 1;
    end
    expect_estimate("16 of 20", towers, live_rows, 1023, 128, 0, 16, 320, 20);
    for (int y = 0; y < 4; y++) live_rows[y] = 0;
    expect_estimate("12 live of 20", towers, live_rows, 1023, 128, 0, 12, 240, 20);
    foreach (towers[y]) begin
      towers[y] = y == 5 ? 1023 : 0;
      live_rows[y] = 1;
    end
    expect_estimate("one of 1023, 15 of 0", towers, live_rows, 100, 128, 0, 16, 100, 6);
    foreach (towers[y]) towers[y] = 1023;
    expect_estimate("16 of 1023", towers, live_rows, 1023, 255, 255, 16, 16368, 1023);
    foreach (towers[y]) begin
      towers[y] = y == 2 ? 10 : y == 7 ? 10 : y == 11 ? 11 : 0;
      live_rows[y] = y == 2 || y == 7 || y == 11;
    end
    expect_estimate("3 live of 10, 10 and 11", towers, live_rows, 1023, 128, 0, 3, 31, 10);
    foreach (towers[y]) begin
      towers[y] = y == 9 ? 300 : 0;
      live_rows[y] = y == 9;
    end
    expect_estimate("one live of 300", towers, live_rows, 1023, 128, 0, 1, 300, 300);
    foreach (live_rows[y]) live_rows[y] = 0;
    expect_estimate("16 masked", towers, live_rows, 1023, 255, 7, 0, 0, 7);

    // S = 20 from OFFSET alone, on towers inside and outside the core rows
    foreach (raw[p]) begin
      raw[p]  = 0;
      live[p] = 0;
    end
    t.pu_ceil[1][6]   = 1023;
    t.pu_offset[1][6] = 20;
    foreach (given[i]) raw[bcp_rt_model::env_pos(1, rows[i], 7)] = given[i];
    bcp_rt_model::pileup(t, raw, live, corrected);
    foreach (given[i]) begin
      checks++;
      if (corrected[bcp_rt_model::env_pos(1, rows[i], 7)] != subtracted[i])
        bcp_error($sformatf("S = 20: tower %0d becomes %0d, specified %0d", given[i],
                            corrected[bcp_rt_model::env_pos(1, rows[i], 7)], subtracted[i]));
    end
  endtask

  // a uniform ring of x gives S = x at SCALE 128 for every n, and any ring at most one count above
  // its exact scaled mean
  task estimate_properties(int count);
    int unsigned uniform[10] = '{0, 1, 2, 3, 4, 20, 100, 511, 1000, 1023};
    bcp_tables t = new();
    bit [9:0] raw[418];
    bit live[418];
    int unsigned sum, n, estimate;
    foreach (raw[p]) begin
      raw[p]  = 0;
      live[p] = 0;
    end
    t.pu_ceil[1][5]  = 1023;
    t.pu_scale[1][5] = 128;
    for (int lives = 1; lives <= 16; lives++)
    foreach (uniform[i]) begin
      for (int y = 1; y <= 16; y++) begin
        live[bcp_rt_model::env_pos(1, y, 6)] = y <= lives;
        raw[bcp_rt_model::env_pos(1, y, 6)]  = y <= lives ? uniform[i] : 0;
      end
      estimate = bcp_rt_model::ring_estimate(t, raw, live, 1, 6, sum, n);
      checks++;
      if (estimate != uniform[i])
        bcp_error($sformatf("uniform ring of %0d with n = %0d: S %0d", uniform[i], lives, estimate));
    end
    for (int k = 0; k < count; k++) begin
      longint unsigned exact;
      t.pu_ceil[1][5]  = $urandom_range(1023);
      t.pu_scale[1][5] = $urandom_range(255);
      for (int y = 1; y <= 16; y++) begin
        live[bcp_rt_model::env_pos(1, y, 6)] = $urandom_range(3) != 0;
        raw[bcp_rt_model::env_pos(1, y, 6)] =
            live[bcp_rt_model::env_pos(1, y, 6)] ? $urandom_range(1023) : 0;
      end
      estimate = bcp_rt_model::ring_estimate(t, raw, live, 1, 6, sum, n);
      exact = n == 0 ? 0 : longint'(sum) * t.pu_scale[1][5] / (128 * n);
      if (exact > 1023) exact = 1023;
      checks++;
      if (estimate != exact && estimate != exact + 1)
        bcp_error($sformatf("sum %0d, n %0d, SCALE %0d: S %0d against the scaled mean %0d", sum, n,
                            t.pu_scale[1][5], estimate, exact));
    end
  endtask

  task run(int count = 2000);
    examples();
    pileup_examples();
    estimate_properties(count);
    random_profiles(count);
    window_tests();
    $display("model self-check: %0d checks", checks);
  endtask
endclass
