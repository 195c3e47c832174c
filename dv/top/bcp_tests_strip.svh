class bcp_tests_strip extends bcp_tests_rt;
  // window (p, e) of each shape window, one a column, far enough apart that only these hit
  int win_p[8] = '{1, 5, 9, 13, 1, 5, 9, 13};
  int win_e[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
  int unsigned win_codes[8][3];
  bit [9:0] all_strips = 10'h3FF;

  function new(bcp_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "rt_strip_disabled": strip_disabled();
      "rt_strip_latency": strip_latency();
      "rt_shape_ties": shape_ties();
      "rt_shape_width_limit": shape_width_limit();
      "rt_shape_edges": shape_edges();
      "rt_shape_zero": shape_zero();
      "rt_strip_sat": strip_sat();
      "rt_shape_thresholds": shape_thresholds();
      "rt_strip_crc": strip_crc();
      "rt_strip_zeroed": strip_zeroed();
      "rt_shape_commit": shape_commit();
      "rt_strip_regs": strip_regs();
      "rt_shape_reset_thresholds": shape_reset_thresholds();
      "rt_strip_enable_latency": strip_enable_latency();
      "rt_strip_random": strip_random();
      "rt_shape_model": shape_model();
      default: bcp_error($sformatf("unknown test %s", name));
    endcase
  endtask

  // register access

  static function bit [17:0] thr_c_addr(int set, int bin);
    return 18'h09400 + 18'h80 * set + 4 * bin;
  endfunction

  static function bit [17:0] shape_enable_addr(int set);
    return 18'h09040 + 4 * set;
  endfunction

  static function bit [17:0] group_addr(int group);
    return 18'h06000 + 4 * group;
  endfunction

  static function bit [31:0] group_value(bit enable, int phi, int eta);
    return {22'd0, eta[3:0], phi[4:0], enable};
  endfunction

  task set_shape(int set, int bin, int conc, int width, int fraction);
    write(thr_c_addr(set, bin), {8'd0, fraction[7:0], width[7:0], conc[7:0]});
  endtask

  task expect_read(bit [17:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    read(addr, data);
    if (data != value) bcp_error($sformatf("%s: 0x%05h reads %08h, expected %08h", what, addr, data, value));
  endtask

  task expect_write(bit [17:0] addr, bit [31:0] data, bit [1:0] resp_expected, string what);
    bit [1:0] resp;
    env.axil.write(addr, data, resp);
    if (resp != resp_expected)
      bcp_error($sformatf("%s: write 0x%05h = %08h answered %0d, expected %0d", what, addr, data, resp,
                          resp_expected));
  endtask

  // strip sources on, links enabled and committed, then the probation crossings
  task enable_strips(bit [9:0] links, int skew = 4);
    env.strips.set_active(links | env.strips.active_mask());
    for (int j = 0; j < 10; j++) if (links[j]) env.strips.set_skew(j, skew);
    write(18'h02010, links);
    commit();
    settle(4);
  endtask

  // a lone em tower (with its hadronic partner) makes window (p, e) the local maximum
  task place_window(int p, int e, int em, int had, int unsigned profile[8]);
    env.links.towers.set_tower(0, p + 1, e + 1, em);
    env.links.towers.set_tower(1, p + 1, e + 1, had);
    env.strips.strips.set_profile(p, e, profile);
  endtask

  function void plan_codes(int i, int em, int had, int unsigned profile[8]);
    int peak, rule;
    int unsigned e8, e3, w;
    int unsigned codes[3];
    bcp_rt_model::shape_codes(profile, em, had, peak, e8, e3, w, codes, rule);
    win_codes[i] = codes;
  endfunction

  function void images_clear();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    env.strips.strips.mode = STRIPS_IMAGE;
    env.strips.strips.clear_image();
  endfunction

  // objects of a range of bunches, so a test can tell that a case hit or missed as planned
  function int hits_of(int p, int e, int set, int frames = 3);
    int seen = 0;
    for (int n = 1; n <= frames && n <= env.rt_scoreboard.seen_log.size(); n++) begin
      bcp_result_frame f = env.rt_scoreboard.seen_log[env.rt_scoreboard.seen_log.size()-n];
      for (int w = 1; w <= 8; w++)
      if (f.words[w][0] && f.words[w][4:1] == p && f.words[w][7:5] == e && f.words[w][8+set]) seen++;
    end
    return seen;
  endfunction

  task check_strip_counters();
    bit [31:0] data;
    for (int link = 12; link < 22; link++) begin
      bcp_link_state ls = env.rt_model.links[link];
      read(bcp_rx_addr(link, 1), data);
      if (data != ls.crc_errors)
        bcp_error($sformatf("link %0d CRC_ERRORS %0d, expected %0d", link, data, ls.crc_errors));
      read(bcp_rx_addr(link, 2), data);
      if (data != ls.bcn_errors)
        bcp_error($sformatf("link %0d BCN_ERRORS %0d, expected %0d", link, data, ls.bcn_errors));
      read(bcp_rx_addr(link, 3), data);
      if (data != ls.lock_losses)
        bcp_error($sformatf("link %0d LOCK_LOSSES %0d, expected %0d", link, data, ls.lock_losses));
      read(bcp_align_link_addr(link, 0), data);
      if (data != ls.tag_errors)
        bcp_error($sformatf("link %0d TAG_ERRORS %0d, expected %0d", link, data, ls.tag_errors));
      read(bcp_align_link_addr(link, 1), data);
      if (data != ls.underflows)
        bcp_error($sformatf("link %0d UNDERFLOWS %0d, expected %0d", link, data, ls.underflows));
      read(bcp_align_link_addr(link, 2), data);
      if (data != ls.overflows)
        bcp_error($sformatf("link %0d OVERFLOWS %0d, expected %0d", link, data, ls.overflows));
      read(bcp_align_link_addr(link, 3), data);
      if (data != ls.aborts)
        bcp_error($sformatf("link %0d ABORTS %0d, expected %0d", link, data, ls.aborts));
    end
  endtask

  task check_probation();
    bit [31:0] data;
    bit [9:0] expected = 0;
    for (int j = 0; j < 10; j++) expected[j] = env.rt_model.links[12+j].probation > 0;
    read(18'h06400, data);
    if (data != expected) bcp_error($sformatf("STRIP_PROBATION %08h, expected %03h", data, expected));
  endtask

  // the model against the worked examples first, so a wrong model cannot pass the other runs
  task shape_model();
    bcp_model_check check = new();
    start(0);
    check.run();
    settle(4);
  endtask

  // faults on strip links that are off: receivers count, nothing else moves
  task strip_disabled();
    bit [31:0] data;
    start(200);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_random();
    commit();
    settle(10);
    // the tower links settle first, so that their start-up errors are cleared
    write(18'h0002C, 32'hFFFF_FFFF);
    env.strips.strips.mode = STRIPS_RANDOM;
    env.strips.set_active(all_strips);
    for (int j = 0; j < 10; j++) env.strips.set_skew(j, env.strips.rng.range(30), 40, 30);
    for (int n = 0; n < 24; n++) begin
      int j = env.strips.rng.range(9);
      case (n % 6)
        0: env.strips.inject(j, FAULT_CRC, n);
        1: env.strips.inject(j, FAULT_WRONG_BUNCH, 3);
        2: env.strips.inject(j, FAULT_SOF_MISPLACED, 4);
        3: env.strips.inject(j, FAULT_SOF_MISSING);
        4: env.strips.inject(j, FAULT_STOP, 2);
        default: env.strips.inject(j, FAULT_HEADER_CORRUPT);
      endcase
      env.timing.request_accept(1);
      settle(5);
      // a strip link far behind every release would call for a larger latency if it counted
      if (n == 12) env.strips.set_skew(3, 120);
    end
    env.strips.set_skew(3, 10);
    write(18'h0001C, 32'h003FF000);
    settle(20);
    check_strip_counters();
    read(18'h00040, data);
    if (data != 0) bcp_error($sformatf("STRIP_ERROR_STATUS %08h with every strip link off", data));
    read(18'h0002C, data);
    if (data[2:1] != 0) bcp_error($sformatf("ERROR_STATUS %08h from strip links that are off", data));
    read(18'h02008, data);
    if (data[29:20] != 0) bcp_error($sformatf("ALIGN_STATUS %08h, no strip link active", data));
    check_probation();
  endtask

  // the latest link a strip link, at the smallest latency it allows
  task strip_latency();
    start(40);
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.strips.strips.mode = STRIPS_RANDOM;
    program_loose(40);
    enable_strips(all_strips);
    for (int n = 0; n < 3; n++) begin
      int latest = n == 0 ? 30 : n == 1 ? 50 : 64;
      for (int link = 0; link < 12; link++) env.links.set_skew(link, $urandom_range(latest - 5));
      for (int j = 0; j < 10; j++) env.strips.set_skew(j, j == 2 * n + 1 ? latest : env.strips.rng.range(latest - 1));
      set_latency(latest + 3);
      commit();
      settle(6);
      env.rt_scoreboard.latency_min = 1 << 30;
      env.rt_scoreboard.latency_max = -1;
      env.rt_scoreboard.latency_samples = 0;
      settle(12);
      if (env.rt_scoreboard.latency_samples < 10)
        bcp_error($sformatf("late strip link %0d: only %0d crossings with every link intact", 2 * n + 1,
                            env.rt_scoreboard.latency_samples));
      if (env.rt_scoreboard.latency_min != BCP_WORD0_AFTER_WORD8 ||
          env.rt_scoreboard.latency_max != BCP_WORD0_AFTER_WORD8)
        bcp_error($sformatf("late strip link %0d: word 8 to word 0 %0d..%0d cycles, specified %0d",
                            2 * n + 1, env.rt_scoreboard.latency_min, env.rt_scoreboard.latency_max,
                            BCP_WORD0_AFTER_WORD8));
    end
  endtask

  // windows with the profiles of the worked examples, their mirrors and other ties, at widths
  // that tell the peak rules apart
  task shape_ties();
    int unsigned profiles[8][8] = '{
        '{0, 0, 0, 100, 100, 10, 0, 0},
        '{0, 0, 10, 100, 100, 0, 0, 0},
        '{0, 0, 100, 0, 100, 0, 0, 10},
        '{10, 0, 0, 100, 0, 100, 0, 0},
        '{0, 60, 0, 0, 0, 0, 60, 0},
        '{50, 50, 0, 0, 0, 0, 50, 50},
        '{0, 0, 0, 80, 0, 20, 0, 0},
        '{0, 0, 20, 0, 80, 0, 0, 0}
    };
    start(30);
    images_clear();
    for (int i = 0; i < 8; i++) begin
      place_window(win_p[i], win_e[i], 150, 10, profiles[i]);
      plan_codes(i, 150, 10, profiles[i]);
    end
    program_loose(20);
    // widths at the code of each window and one below, so taking the wrong peak changes a hit
    for (int i = 0; i < 8; i++) begin
      set_shape(0, win_e[i], 0, win_codes[i][1], 255);
      set_shape(1, win_e[i], 0, win_codes[i][1] - 1, 255);
      set_shape(2, win_e[i], win_codes[i][0], 255, 255);
      set_shape(3, win_e[i], win_codes[i][0] + 1, 255, 255);
    end
    write(shape_enable_addr(0), 2);
    write(shape_enable_addr(1), 2);
    write(shape_enable_addr(2), 1);
    write(shape_enable_addr(3), 1);
    enable_strips(all_strips);
    settle(8);
    for (int i = 0; i < 8; i++)
    if (hits_of(win_p[i], win_e[i], 0) == 0 || hits_of(win_p[i], win_e[i], 2) == 0)
      bcp_error($sformatf("tie window %0d: no hit at its own codes", i));
  endtask

  // W from 4 E8 - 1 to 4 E8 + 1 and the largest quotient below 256
  task shape_width_limit();
    int unsigned profiles[8][8] = '{
        '{0, 0, 0, 100, 3, 0, 0, 34},
        '{0, 0, 0, 100, 4, 0, 0, 34},
        '{0, 0, 0, 100, 2, 0, 0, 34},
        '{0, 0, 0, 100, 0, 0, 0, 25},
        '{0, 0, 0, 99, 0, 0, 0, 25},
        '{0, 0, 0, 100, 0, 0, 0, 26},
        '{0, 0, 0, 0, 0, 0, 0, 1},
        '{255, 0, 0, 0, 0, 0, 0, 254}
    };
    start(30);
    images_clear();
    for (int i = 0; i < 8; i++) begin
      place_window(win_p[i], win_e[i], 150, 10, profiles[i]);
      plan_codes(i, 150, 10, profiles[i]);
      $display("width window %0d: codes %0d %0d %0d", i, win_codes[i][0], win_codes[i][1], win_codes[i][2]);
    end
    program_loose(20);
    for (int b = 0; b < 8; b++) begin
      set_shape(0, b, 0, 254, 255);
      set_shape(1, b, 0, 255, 255);
      set_shape(2, b, 0, win_codes[b][1], 255);
    end
    for (int k = 0; k < 3; k++) write(shape_enable_addr(k), 2);
    enable_strips(all_strips);
    settle(8);
  endtask

  // cores that reach strip positions of phi 16 and eta 8
  task shape_edges();
    int unsigned profile[8] = '{0, 10, 40, 90, 30, 0, 5, 0};
    start(30);
    images_clear();
    place_window(15, 0, 150, 10, profile);
    place_window(15, 7, 150, 10, profile);
    place_window(3, 7, 150, 10, profile);
    place_window(9, 7, 150, 10, '{0, 0, 0, 0, 0, 0, 0, 90});
    // strips of phi 16 alone, in row p + 1 of window 15
    env.strips.strips.set_strips(16, 3, 200, 0, 0, 0);
    env.strips.strips.set_strips(16, 4, 0, 0, 0, 60);
    plan_codes(0, 150, 10, profile);
    program_loose(20);
    for (int b = 0; b < 8; b++) begin
      set_shape(0, b, win_codes[0][0], 255, 255);
      set_shape(1, b, 0, win_codes[0][1], 255);
      set_shape(2, b, 250, 255, 255);
      set_shape(3, b, 0, 10, 255);
    end
    write(shape_enable_addr(0), 1);
    write(shape_enable_addr(1), 2);
    write(shape_enable_addr(2), 1);
    write(shape_enable_addr(3), 2);
    enable_strips(all_strips);
    settle(8);
    // the strips at phi 16 alone, then at eta 8 alone
    env.strips.strips.clear_image();
    env.strips.strips.set_strips(16, 3, 0, 0, 90, 10);
    env.strips.strips.set_strips(3, 8, 0, 0, 0, 120);
    env.strips.strips.set_strips(16, 8, 0, 7, 0, 0);
    settle(8);
  endtask

  // E8 = 0 with the hardest concentration and width limits, and cores without towers
  task shape_zero();
    int unsigned none[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int unsigned some[8] = '{0, 0, 0, 20, 200, 0, 0, 0};
    start(30);
    images_clear();
    place_window(1, 0, 150, 0, none);
    place_window(5, 1, 150, 40, none);
    place_window(9, 2, 150, 0, some);
    // strips under cores with no tower at all, C + H = 0
    env.strips.strips.set_profile(13, 3, some);
    env.strips.strips.set_profile(1, 5, some);
    program_loose(20);
    for (int b = 0; b < 8; b++) begin
      set_shape(0, b, 255, 255, 255);
      set_shape(1, b, 0, 0, 255);
      set_shape(2, b, 0, 255, 0);
      set_shape(3, b, 255, 0, 0);
    end
    write(shape_enable_addr(0), 1);
    write(shape_enable_addr(1), 2);
    write(shape_enable_addr(2), 4);
    write(shape_enable_addr(3), 7);
    enable_strips(all_strips);
    settle(8);
    if (hits_of(1, 0, 3) == 0) bcp_error("window (1, 0) with no strips and no hadronic energy missed set 3");
    if (hits_of(5, 1, 2) != 0) bcp_error("window (5, 1) with a hadronic core passed a fraction limit of 0");
  endtask

  // a strip of 255 passes every shape test and flags nothing in the object
  task strip_sat();
    int unsigned wide[8] = '{90, 0, 0, 0, 0, 0, 0, 90};
    start(30);
    images_clear();
    place_window(1, 0, 150, 100, wide);
    place_window(5, 1, 150, 100, wide);
    place_window(9, 2, 150, 100, wide);
    env.strips.strips.set_strips(6, 2, 0, 255, 0, 0);
    env.strips.strips.set_strips(9, 3, 0, 0, 0, 255);
    // a saturated tower passes shape tests too
    env.links.towers.set_tower(0, 2, 1, 1023);
    program_loose(20);
    for (int k = 0; k < 8; k++)
    for (int b = 0; b < 8; b++) set_shape(k, b, 250, 10, 10);
    for (int k = 0; k < 8; k++) write(shape_enable_addr(k), k % 8);
    enable_strips(all_strips);
    settle(8);
    env.strips.strips.mode = STRIPS_RANDOM;
    env.strips.strips.saturated_per_mille = 30;
    env.links.towers.mode = TOWERS_CLUSTERED;
    settle(30);
  endtask

  // each code one below, at and one above its threshold, each enable alone, in em and tau mode
  task shape_thresholds();
    int unsigned profiles[8][8] = '{
        '{0, 0, 0, 80, 0, 20, 0, 0},
        '{0, 0, 25, 0, 100, 0, 25, 0},
        '{0, 0, 100, 0, 100, 0, 0, 10},
        '{10, 30, 60, 90, 40, 20, 5, 0},
        '{0, 0, 0, 70, 0, 0, 0, 30},
        '{3, 9, 27, 81, 27, 9, 3, 1},
        '{0, 50, 0, 50, 0, 50, 0, 50},
        '{0, 0, 0, 200, 40, 40, 0, 0}
    };
    int had[8] = '{10, 30, 60, 0, 90, 15, 45, 120};
    start(100);
    images_clear();
    for (int i = 0; i < 8; i++) begin
      place_window(win_p[i], win_e[i], 150, had[i], profiles[i]);
      plan_codes(i, 150, had[i], profiles[i]);
    end
    program_loose(20);
    enable_strips(all_strips);
    for (int c = 0; c < 3; c++)
    for (int offset = -1; offset <= 1; offset++)
    for (int tau = 0; tau < 2; tau++) begin
      if (tau && offset != -1 && c != 1) continue;
      for (int k = 0; k < 16; k++) begin
        write(shape_enable_addr(k), 1 << c);
        for (int i = 0; i < 8; i++) begin
          int t = int'(win_codes[i][c]) + (c == 0 ? -offset : offset);
          // the failing side: above the code for a minimum, below it for a maximum
          t = t < 0 ? 0 : t > 255 ? 255 : t;
          case (c)
            0: set_shape(k, win_e[i], t, 255, 255);
            1: set_shape(k, win_e[i], 0, t, 255);
            default: set_shape(k, win_e[i], 0, 255, t);
          endcase
        end
      end
      write(18'h09000, tau ? 32'h0000_FF00 : 0);
      commit();
      settle(5);
    end
  endtask

  // a crc error and a loss of lock on an enabled strip link, each with an accept in its crossing
  task strip_crc();
    bit [31:0] data;
    start(60);
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.strips.strips.mode = STRIPS_SHOWERS;
    program_loose(20);
    for (int k = 0; k < 8; k++) write(shape_enable_addr(k), 7);
    enable_strips(all_strips, 6);
    settle(4);
    // enabling counts newer heads while the slack is large, so start from clear flags
    write(18'h00040, 32'hFFFF_FFFF);
    write(18'h0002C, 32'hFFFF_FFFF);
    env.wait_cycles(4);
    read(18'h00040, data);
    if (data != 0) bcp_error($sformatf("STRIP_ERROR_STATUS %08h after clearing", data));
    if (env.vif.irq !== 1'b0) bcp_error("irq high with every flag clear");
    write(18'h00044, 10'h3FF);
    env.timing.min_accept_spacing = 1;
    env.strips.inject(4, FAULT_CRC, 9);
    env.timing.request_accept(1);
    settle(8);
    env.strips.inject(7, FAULT_SOF_MISPLACED, 3);
    env.timing.request_accept(2);
    settle(12);
    read(18'h00040, data);
    if (data[9:0] != 10'h090) bcp_error($sformatf("STRIP_ERROR_STATUS %08h, expected 090", data));
    read(18'h0002C, data);
    if (data[2:1] != 2'b11)
      bcp_error($sformatf("ERROR_STATUS %08h, receiver and aligner errors expected", data));
    if (env.vif.irq !== 1'b1) bcp_error("irq low with strip errors enabled");
    write(18'h00040, 10'h090);
    write(18'h0002C, 32'hFFFFFFFF);
    env.wait_cycles(4);
    read(18'h00040, data);
    if (data != 0) bcp_error($sformatf("STRIP_ERROR_STATUS %08h after clearing", data));
    if (env.vif.irq !== 1'b0) bcp_error("irq high after clearing");
    // a resync of an enabled strip link restarts its probation
    write(18'h0001C, 32'h0000_8000);
    settle(8);
    check_strip_counters();
    drain_readout();
  endtask

  // zeroed strip links set bits 54:45 only; the jet frame keeps the tower mask
  task strip_zeroed();
    start(60);
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.strips.strips.mode = STRIPS_SHOWERS;
    program_loose(20);
    enable_strips(10'h1FF);
    // strip link 9 has a source but stays off, so its bit stays 0
    env.strips.set_active(all_strips);
    env.strips.inject(0, FAULT_STOP, 3);
    env.strips.inject(5, FAULT_CRC, 1);
    env.strips.inject(9, FAULT_CRC, 1);
    settle(6);
    env.strips.inject(8, FAULT_WRONG_BUNCH, 2);
    env.links.inject(3, FAULT_CRC, 2);
    settle(10);
    // a masked em tower hides its strips and their link error
    write(bcp_mask_addr(0), 32'h0000_1000);
    commit();
    env.strips.inject(0, FAULT_CRC, 1);
    settle(10);
    // a strip link later than the release underflows, one far ahead overflows a tight skew limit
    env.strips.set_skew(2, 39);
    env.strips.set_skew(6, 0);
    set_latency(60);
    write(18'h02004, 10);
    commit();
    settle(10);
    env.strips.set_skew(2, 4);
    write(18'h02004, 64);
    commit();
    settle(10);
    check_strip_counters();
    for (int j = 0; j < 10; j++)
    $display("strip link %0d: tag errors %0d, underflows %0d, overflows %0d, aborts %0d", j,
             env.rt_model.links[12+j].tag_errors, env.rt_model.links[12+j].underflows,
             env.rt_model.links[12+j].overflows, env.rt_model.links[12+j].aborts);
  endtask

  // a commit of every strip table on the crossing of an accept, checked on T - 1 and T
  task shape_commit();
    int unsigned target;
    int unsigned profile[8] = '{0, 0, 0, 80, 0, 20, 0, 0};
    bit [1:0] resp;
    start(40);
    images_clear();
    for (int i = 0; i < 8; i++) begin
      place_window(win_p[i], win_e[i], 150, 10, profile);
      plan_codes(i, 150, 10, profile);
    end
    program_loose(20);
    enable_strips(10'h0FF);
    settle(4);
    // the new tables: strip link 8 on, groups of link 0 moved, a failing concentration for set 0,
    // a failing width for set 1
    write(18'h02010, 10'h1FF);
    write(group_addr(0), 0);
    write(group_addr(1), 0);
    write(group_addr(158), group_value(1, 0, 0));
    write(group_addr(159), group_value(1, 0, 1));
    for (int b = 0; b < 8; b++) begin
      set_shape(0, b, 205, 255, 255);
      set_shape(1, b, 0, 50, 255);
    end
    write(shape_enable_addr(0), 1);
    write(shape_enable_addr(1), 2);
    target = bcp_bunch_add(env.timing.last_bunch, 4);
    write(18'h00020, target);
    env.axil.write(18'h00024, 1, resp);
    if (resp != 2'b00) bcp_error("ARM refused");
    while (env.timing.source_bunch != bcp_bunch_add(target, -2)) env.wait_cycles(1);
    env.timing.min_accept_spacing = 1;
    env.timing.request_accept(2);
    while (env.rt_model.commit_pending) env.wait_cycles(1);
    settle(6);
    begin
      bcp_result_frame prior = null, at = null;
      foreach (env.rt_scoreboard.seen_log[i]) begin
        if (env.rt_scoreboard.seen_log[i].words[0][11:0] == bcp_bunch_add(target, -1))
          prior = env.rt_scoreboard.seen_log[i];
        if (env.rt_scoreboard.seen_log[i].words[0][11:0] == target) at = env.rt_scoreboard.seen_log[i];
      end
      if (prior == null || at == null) bcp_error("no frames of crossings T - 1 and T");
      else if (prior.words[1][9:8] != 2'b11 || at.words[1][9:8] != 2'b00)
        bcp_error($sformatf("sets 0 and 1: hits %02b at T - 1 and %02b at T, expected 11 and 00",
                            prior.words[1][9:8], at.words[1][9:8]));
    end
    check_commit_status();
    drain_readout();
  endtask

  task strip_regs();
    bit [31:0] data;
    bit [1:0] resp;
    start(0);
    expect_read(18'h06400, 32'h3FF, "STRIP_PROBATION after reset");
    expect_read(18'h02010, 0, "STRIP_ENABLE after reset");
    expect_read(18'h00040, 0, "STRIP_ERROR_STATUS after reset");
    expect_read(18'h00044, 0, "STRIP_IRQ_ENABLE after reset");
    expect_read(thr_c_addr(0, 0), 32'h00FFFF00, "THR_C after reset");
    expect_read(thr_c_addr(15, 24), 32'h00FFFF00, "THR_C after reset");
    expect_read(shape_enable_addr(9), 0, "SHAPE_ENABLE after reset");
    expect_read(group_addr(0), group_value(1, 0, 0), "STRIP_GROUP 0 after reset");
    expect_read(group_addr(152), group_value(1, 16, 8), "STRIP_GROUP 152 after reset");
    expect_read(group_addr(100), group_value(1, 11, 1), "STRIP_GROUP 100 after reset");
    read(18'h02008, data);
    if (data[29:20] != 0) bcp_error($sformatf("ALIGN_STATUS %08h after reset", data));
    // unlisted offsets
    env.axil.read(thr_c_addr(3, 25), data, resp);
    if (resp != 2'b10) bcp_error("THR_C bin 25 read not refused");
    env.axil.read(18'h06000 + 4 * 160, data, resp);
    if (resp != 2'b10) bcp_error("STRIP_GROUP 160 read not refused");
    // refusals
    expect_write(group_addr(153), group_value(1, 17, 0), 2'b10, "phi 17");
    expect_write(group_addr(153), group_value(1, 0, 9), 2'b10, "eta 9");
    expect_write(group_addr(153), group_value(1, 3, 3), 2'b10, "position of group 30");
    expect_write(group_addr(153), 32'h0000_0400, 2'b10, "bit 10 of a disabled entry");
    expect_write(group_addr(20), 32'h8000_0000 | group_value(1, 2, 2), 2'b10, "bit 31");
    expect_read(group_addr(20), group_value(1, 2, 2), "group 20 after refused writes");
    // same position again, then a move through a free position
    expect_write(group_addr(20), group_value(1, 2, 2), 2'b00, "same position");
    expect_write(group_addr(20), group_value(0, 2, 2), 2'b00, "disable");
    expect_write(group_addr(153), group_value(1, 2, 2), 2'b00, "position freed");
    expect_write(group_addr(20), group_value(1, 2, 2), 2'b10, "position taken again");
    expect_write(group_addr(154), group_value(0, 31, 15), 2'b00, "disabled entry with any fields");
    expect_read(group_addr(154), group_value(0, 31, 15), "disabled entry");
    // fields outside THR_C and SHAPE_ENABLE are dropped
    expect_write(thr_c_addr(2, 7), 32'hFF12_3456, 2'b00, "THR_C high byte");
    expect_read(thr_c_addr(2, 7), 32'h0012_3456, "THR_C");
    expect_write(shape_enable_addr(4), 32'hFFFF_FFFD, 2'b00, "SHAPE_ENABLE high bits");
    expect_read(shape_enable_addr(4), 5, "SHAPE_ENABLE");
    expect_write(18'h02010, 10'h2A5, 2'b00, "STRIP_ENABLE");
    expect_write(18'h06400, 0, 2'b10, "STRIP_PROBATION");
    expect_write(18'h00044, 10'h155, 2'b00, "STRIP_IRQ_ENABLE");
    expect_read(18'h00044, 10'h155, "STRIP_IRQ_ENABLE");
    // writes while pending are refused and change nothing
    write(18'h00020, bcp_bunch_add(env.timing.last_bunch, 30));
    write(18'h00024, 1);
    expect_write(18'h02010, 10'h3FF, 2'b10, "STRIP_ENABLE while pending");
    expect_write(group_addr(21), 0, 2'b10, "STRIP_GROUP while pending");
    expect_write(thr_c_addr(0, 0), 0, 2'b10, "THR_C while pending");
    expect_write(shape_enable_addr(0), 7, 2'b10, "SHAPE_ENABLE while pending");
    while (env.rt_model.commit_pending) env.wait_cycles(1);
    env.wait_cycles(4);
    read(18'h02008, data);
    if (data[29:20] != 10'h2A5) bcp_error($sformatf("ALIGN_STATUS %08h, strip enables 2a5 active", data));
    expect_read(18'h02010, 10'h2A5, "STRIP_ENABLE after the commit");
    expect_read(group_addr(21), group_value(1, 2, 3), "group 21 after the commit");
    // links 0 and 2 stay silent: they only miss, which counts nothing, while the others count the
    // newer heads of their large slack once enabled
    env.strips.set_active(10'h2A0);
    settle(10);
    check_probation();
    read(18'h00040, data);
    if (data[9:0] != 10'h2A0)
      bcp_error($sformatf("STRIP_ERROR_STATUS %08h, expected 2a0 from the enabled links with sources", data));
    write(18'h00040, 32'hFFFF_FFFF);
    expect_read(18'h00040, 0, "STRIP_ERROR_STATUS cleared with its links quiet");
  endtask

  // SHAPE_ENABLE on with the reset thresholds changes no hit
  task shape_reset_thresholds();
    start(100);
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.strips.strips.mode = STRIPS_RANDOM;
    env.strips.strips.max_value = 254;
    program_random();
    for (int k = 0; k < 16; k++) write(shape_enable_addr(k), 7);
    enable_strips(all_strips);
    settle(100);
  endtask

  // strip link on in the commit that changes LATENCY: it serves its probation after the restart
  task strip_enable_latency();
    start(60);
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.strips.strips.mode = STRIPS_SHOWERS;
    program_loose(20);
    enable_strips(10'h00F);
    env.strips.set_active(10'h3FF);
    for (int j = 0; j < 10; j++) env.strips.set_skew(j, 10);
    write(18'h02010, 10'h0FF);
    set_latency(50);
    commit();
    settle(10);
    write(18'h02010, 10'h3FF);
    set_latency(30);
    commit();
    settle(10);
    write(18'h02010, 10'h3F0);
    set_latency(44);
    commit();
    settle(10);
    // at a slack of 5 an enabled link is zeroed in x, x + 1 and x + 2 and used from x + 3 on
    for (int j = 0; j < 10; j++) env.strips.set_skew(j, 22);
    set_latency(30);
    commit();
    settle(10);
    begin
      int unsigned target;
      write(18'h02010, 10'h3F1);
      commit();
      target = env.rt_model.commit_target;
      settle(8);
      for (int n = 0; n < 6; n++) begin
        bit found = 0;
        foreach (env.rt_scoreboard.seen_log[i])
        if (env.rt_scoreboard.seen_log[i].words[0][11:0] == bcp_bunch_add(target, n)) begin
          found = 1;
          if (env.rt_scoreboard.seen_log[i].words[9][45] != (n < 3))
            bcp_error($sformatf("strip link 0 enabled at bunch %0d: zeroed bit %0d in x + %0d",
                                target, env.rt_scoreboard.seen_log[i].words[9][45], n));
        end
        if (!found) bcp_error($sformatf("no result frame of x + %0d", n));
      end
    end
  endtask

  // random traffic, remaps, thresholds and faults with the strips and shape tests on
  task strip_random();
    int crossings = 1200;
    void'($value$plusargs("crossings=%d", crossings));
    start(crossings / 2);
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.strips.strips.mode = STRIPS_SHOWERS;
    env.strips.strips.max_value = 255;
    program_random();
    random_shape();
    env.strips.set_active(all_strips);
    for (int j = 0; j < 10; j++) env.strips.set_skew(j, env.strips.rng.range(25), 30, 20);
    write(18'h02010, 10'h3FF);
    commit();
    env.timing.accept_per_mille = 100;
    env.timing.min_accept_spacing = 4;
    for (int phase = 0; phase < 4; phase++) begin
      env.strips.strips.mode = phase % 2 ? STRIPS_RANDOM : STRIPS_SHOWERS;
      env.links.towers.mode = phase == 1 ? TOWERS_RANDOM : TOWERS_CLUSTERED;
      env.strips.strips.saturated_per_mille = phase == 2 ? 5 : 0;
      for (int n = 0; n < crossings / 40; n++) begin
        int j = env.strips.rng.range(9);
        case (env.strips.rng.range(7))
          0: env.strips.inject(j, FAULT_CRC, env.strips.rng.range(31));
          1: env.strips.inject(j, FAULT_WRONG_BUNCH, env.strips.rng.range(20, 1));
          2: env.strips.inject(j, FAULT_SOF_MISPLACED, env.strips.rng.range(9, 1));
          3: env.strips.inject(j, FAULT_STOP, env.strips.rng.range(3, 1));
          default: ;
        endcase
        settle(10);
      end
      program_random();
      random_shape();
      random_groups();
      write(18'h02010, env.strips.rng.range(1023));
      for (int k = 0; k < 14; k++) write(bcp_mask_addr(k), $urandom() & $urandom() & $urandom());
      commit();
    end
    check_strip_counters();
    check_strip_errors();
  endtask

  function void strip_counts(output int unsigned counts[10][7]);
    for (int j = 0; j < 10; j++) begin
      bcp_link_state ls = env.rt_model.links[12+j];
      counts[j] = '{
          ls.crc_errors,
          ls.bcn_errors,
          ls.lock_losses,
          ls.tag_errors,
          ls.underflows,
          ls.overflows,
          ls.aborts
      };
    end
  endfunction

  // flags from clear, faults on enabled and disabled links alike, then the flags against the counts
  task check_strip_errors();
    int unsigned base[10][7], now[10][7];
    bit [9:0] expected = 0;
    bit [31:0] data;
    settle(10);
    write(18'h00040, 32'hFFFF_FFFF);
    env.wait_cycles(4);
    strip_counts(base);
    for (int n = 0; n < 4; n++) begin
      env.strips.inject(env.strips.rng.range(9), n % 2 ? FAULT_CRC : FAULT_WRONG_BUNCH, 3);
      settle(3);
    end
    settle(6);
    strip_counts(now);
    for (int j = 0; j < 10; j++) expected[j] = env.rt_model.active.strip_enable[j] && now[j] != base[j];
    $display("strip error flags expected %03h with links %03h enabled", expected,
             env.rt_model.active.strip_enable);
    read(18'h00040, data);
    if (data != expected)
      bcp_error($sformatf("STRIP_ERROR_STATUS %08h, expected %03h from the counts of enabled links",
                          data, expected));
  endtask

  task random_shape();
    for (int k = 0; k < 16; k++) begin
      write(shape_enable_addr(k), env.strips.rng.range(7));
      for (int b = 0; b < 25; b++)
      if (env.strips.rng.range(3) != 0)
        set_shape(k, b, env.strips.rng.range(220), env.strips.rng.range(255, 20),
                  env.strips.rng.range(255, 30));
    end
  endtask

  // swap the positions of random group pairs and move a few groups to unused entries
  task random_groups();
    bcp_tables t = env.rt_model.shadow;
    bit enable[160];
    int pos[160];
    for (int n = 0; n < 10; n++) begin
      int a = env.strips.rng.range(159);
      int b = env.strips.rng.range(159);
      int pa = t.group_pos[a];
      int pb = t.group_pos[b];
      if (a == b || !t.group_enable[a] || !t.group_enable[b]) continue;
      write(group_addr(a), 0);
      write(group_addr(b), group_value(1, pa / 9, pa % 9));
      write(group_addr(a), group_value(1, pb / 9, pb % 9));
    end
    for (int n = 0; n < 3; n++) begin
      int a = env.strips.rng.range(159);
      int b = env.strips.rng.range(159);
      int pa = t.group_pos[a];
      if (!t.group_enable[a] || t.group_enable[b]) continue;
      write(group_addr(a), 0);
      if (n % 2) write(group_addr(b), group_value(1, pa / 9, pa % 9));
    end
    enable = t.group_enable;
    pos = t.group_pos;
    env.strips.strips.set_map(enable, pos);
  endtask
endclass
