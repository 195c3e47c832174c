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
    model.compute_result(0, 0, image, fed, 0, strips, flag, 0, result);
    checks++;
    if (!result[1][0] || result[1][4:1] != 5 || result[1][7:5] != 2 ||
        result[1][23:8] != 16'hFFD5)
      bcp_error($sformatf("window (5, 2): object %016h, expected hits ffd5", result[1]));
    // a strip of 255 in the core passes every shape test
    strips[9*6+3][1] = 255;
    model.compute_result(0, 0, image, fed, 0, strips, flag, 0, result);
    checks++;
    if (result[1][23:8] != 16'hFFFF)
      bcp_error($sformatf("window (5, 2) with a strip of 255: hits %04h, expected ffff",
                          result[1][23:8]));
    // a flagged strip position in the core raises the link-error bit, and the mask bits follow
    strips[9*6+3][1] = 0;
    flag[9*6+3] = 1;
    model.compute_result(0, 0, image, fed, 0, strips, flag, 10'h204, result);
    checks++;
    if (!result[1][63] || result[9][54:45] != 10'h204)
      bcp_error($sformatf("flagged strip position: object %016h, word 9 %016h", result[1],
                          result[9]));
  endtask

  task run(int count = 2000);
    examples();
    random_profiles(count);
    window_tests();
    $display("model self-check: %0d checks", checks);
  endtask
endclass
