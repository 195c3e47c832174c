class bcp_tests_pu extends bcp_tests_jet;
  bcp_tests_strip strip_tests;
  int unsigned against_raw, differs_from_raw;

  function new(bcp_env env);
    super.new(env);
    strip_tests = new(env);
  endfunction

  task run(string name);
    case (name)
      "pu_examples": examples();
      "pu_rings": rings();
      "pu_live": live_counts();
      "pu_edge": edge_clusters();
      "pu_zeroed_link": zeroed_link();
      "pu_raw_declustering": raw_declustering();
      "pu_commit": table_commits();
      "pu_commit_accept": commit_accept();
      "pu_pending": pending_writes();
      "pu_registers": pu_registers();
      "pu_reset": reset_with_pileup();
      "pu_shape": shape_codes();
      "pu_energy": energy_sums();
      "pu_jets_shape": jets_and_shape();
      "pu_random": random_pileup();
      "pu_latency": latency_with_pileup();
      default: bcp_error($sformatf("unknown test %s", name));
    endcase
  endtask

  // table access

  static function bit [17:0] pu_addr(int layer, int bin);
    return 18'h07000 + 18'h80 * layer + 4 * bin;
  endfunction

  static function bit [31:0] pu_value(int ceiling, int scale, int offset);
    return {6'd0, offset[7:0], scale[7:0], ceiling[9:0]};
  endfunction

  task set_pu(int layer, int bin, int ceiling, int scale, int offset);
    write(pu_addr(layer, bin), pu_value(ceiling, scale, offset));
  endtask

  task set_pu_layer(int layer, int ceiling, int scale, int offset);
    for (int b = 0; b < 25; b++) set_pu(layer, b, ceiling, scale, offset);
  endtask

  // mostly moderate estimates, with the field limits now and then
  task program_random_pu();
    for (int layer = 0; layer < 2; layer++)
    for (int b = 0; b < 25; b++) begin
      int ceiling, scale, offset;
      case ($urandom_range(7))
        0: ceiling = 0;
        1: ceiling = 1023;
        2: ceiling = $urandom_range(40, 1);
        default: ceiling = $urandom_range(1023);
      endcase
      case ($urandom_range(7))
        0: scale = 0;
        1: scale = 255;
        2: scale = 1;
        default: scale = $urandom_range(200, 40);
      endcase
      case ($urandom_range(9))
        0: offset = 255;
        1: offset = 1;
        2: offset = $urandom_range(255);
        default: offset = $urandom_range(20);
      endcase
      set_pu(layer, b, ceiling, scale, offset);
    end
  endtask

  task write_masks(bit masked[418]);
    for (int k = 0; k < 14; k++) begin
      bit [31:0] word = 0;
      for (int b = 0; b < 32; b++) if (32 * k + b < 418) word[b] = masked[32*k+b];
      write(bcp_mask_addr(k), word);
    end
  endtask

  // checks on what the compared frames showed

  // the last compared crossing whose raw image holds value at a marker position
  function bcp_expected compared_with(int pos, int value);
    for (int i = env.rt_scoreboard.compared_log.size() - 1; i >= 0; i--)
    if (env.rt_scoreboard.compared_log[i].raw[pos] == value) return env.rt_scoreboard.compared_log[i];
    return null;
  endfunction

  function void expect_ring(string name, bcp_expected e, int layer, int column, int n, int sum,
                            int estimate);
    if (e == null) begin
      bcp_error($sformatf("%s: no compared crossing with its image", name));
      return;
    end
    if (e.pu_info.live_count[layer][column] != n || e.pu_info.ring_sum[layer][column] != sum ||
        e.pu_info.estimate[layer][column] != estimate)
      bcp_error($sformatf(
                "%s: ring (%0d, %0d) of bunch %0d has n %0d sum %0d S %0d, specified %0d %0d %0d",
                name, layer, column, e.released.bunch, e.pu_info.live_count[layer][column],
                e.pu_info.ring_sum[layer][column], e.pu_info.estimate[layer][column], n, sum,
                estimate));
  endfunction

  // the frames the raw image would give under the same tables; a crossing whose frames differ from
  // these is one on which a design without the subtraction fails
  function bit raw_frames_differ(bcp_expected e);
    bcp_word_t result[10], jet[10];
    bcp_jet_info info;
    int unsigned infos = env.rt_model.info_q.size();
    bit differs = 0;
    env.rt_model.compute_result(e.released.bunch, e.released.seq, e.raw, e.raw, e.fed_by_zeroed,
                                e.zeroed, e.strips, e.strip_flag, e.strip_zeroed, result);
    while (env.rt_model.info_q.size() > infos) void'(env.rt_model.info_q.pop_back());
    info = env.rt_model.jet_model.compute(env.rt_model.active, e.released.bunch, e.released.seq,
                                          e.raw, e.raw, e.fed_by_zeroed, e.zeroed, jet);
    for (int w = 0; w < 9; w++) if (result[w] != e.released.result[w] || jet[w] != e.released.jet[w])
      differs = 1;
    return differs;
  endfunction

  // the last compared crossings whose frames tell the corrected image from the raw one; the caller
  // makes sure they all ran under the active tables
  function void count_against_raw(int last);
    int size = env.rt_scoreboard.compared_log.size();
    for (int i = size > last ? size - last : 0; i < size; i++) begin
      bcp_expected e = env.rt_scoreboard.compared_log[i];
      if (e.token) continue;
      against_raw++;
      if (raw_frames_differ(e)) differs_from_raw++;
    end
  endfunction

  function void require_against_raw(int unsigned at_least);
    $display("%0d of %0d compared crossings differ from the frames of the raw image",
             differs_from_raw, against_raw);
    if (differs_from_raw < at_least)
      bcp_error($sformatf("only %0d compared crossings tell the corrected image from the raw one, test needs %0d",
                          differs_from_raw, at_least));
  endfunction

  // a reported jet whose 4x4 area holds a non-zero corrected tower at pos in a ring with S > 0
  static function bit jet_covers(bcp_expected e, int pos);
    int layer = pos / 209;
    int phi = (pos % 209) / 11;
    int eta = pos % 11;
    if (e.image[pos] == 0 || e.pu_info.estimate[layer][eta] == 0) return 0;
    for (int i = 0; i < 8; i++) begin
      bit [31:0] jet = bcp_jet_model::jet_of(e.released.jet, i);
      if (jet[29:22] == 0) continue;
      if (phi >= jet[3:0] && phi <= jet[3:0] + 3 && eta >= jet[6:4] && eta <= jet[6:4] + 3) return 1;
    end
    return 0;
  endfunction

  // worked examples of section Pile-up subtraction, each in a ring of its own
  task examples();
    bcp_model_check check = new();
    bit masked[418];
    bcp_expected e;

    start(20);
    check.pileup_examples();
    check.estimate_properties(2000);
    $display("model self-check: %0d checks", check.checks);
    program_loose(30);
    set_jet_thresholds(0, 40);
    set_pu(0, 0, 1023, 128, 0);
    set_pu(0, 1, 1023, 128, 0);
    set_pu(0, 2, 100, 128, 0);
    set_pu(0, 3, 1023, 255, 255);
    set_pu(1, 0, 1023, 128, 0);
    set_pu(1, 1, 1023, 128, 0);
    set_pu(1, 2, 1023, 255, 7);
    foreach (masked[p]) masked[p] = 0;
    for (int y = 1; y <= 16; y++) begin
      masked[bcp_rt_model::env_pos(1, y, 1)] = y != 3 && y != 8 && y != 12;
      masked[bcp_rt_model::env_pos(1, y, 2)] = y != 10;
      masked[bcp_rt_model::env_pos(1, y, 3)] = 1;
    end
    write_masks(masked);
    commit();

    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    for (int y = 1; y <= 16; y++) begin
      env.links.towers.set_tower(0, y, 1, 20);
      env.links.towers.set_tower(0, y, 2, 20);
      env.links.towers.set_tower(0, y, 3, y == 6 ? 1023 : 0);
      env.links.towers.set_tower(0, y, 4, 1023);
      env.links.towers.set_tower(1, y, 1, y == 3 || y == 8 ? 10 : y == 12 ? 11 : 900);
      env.links.towers.set_tower(1, y, 2, y == 10 ? 300 : 50);
      env.links.towers.set_tower(1, y, 3, 600);
    end
    // outside the core rows of the rings, and a few towers in rings with empty tables
    env.links.towers.set_tower(0, 0, 1, 35);
    env.links.towers.set_tower(0, 17, 2, 19);
    env.links.towers.set_tower(0, 18, 3, 90);
    env.links.towers.set_tower(0, 0, 4, 500);
    env.links.towers.set_tower(0, 17, 4, 1022);
    env.links.towers.set_tower(1, 0, 1, 10);
    env.links.towers.set_tower(1, 18, 2, 400);
    env.links.towers.set_tower(1, 0, 3, 5);
    env.links.towers.set_tower(1, 17, 3, 7);
    env.links.towers.set_tower(1, 18, 3, 100);
    env.links.towers.set_tower(0, 9, 7, 150);
    env.links.towers.set_tower(1, 12, 6, 120);
    settle(14);
    e = compared_with(bcp_rt_model::env_pos(0, 17, 4), 1022);
    expect_ring("16 of 20", e, 0, 1, 16, 320, 20);
    expect_ring("one of 1023, 15 of 0", e, 0, 3, 16, 100, 6);
    expect_ring("16 of 1023", e, 0, 4, 16, 16368, 1023);
    expect_ring("3 live of 10, 10 and 11", e, 1, 1, 3, 31, 10);
    expect_ring("one live of 300", e, 1, 2, 1, 300, 300);
    expect_ring("16 masked", e, 1, 3, 0, 0, 7);
    if (e != null) begin
      int unsigned given[4] = '{500, 1022, 1023, 0};
      int rows[4] = '{0, 17, 5, 18};
      foreach (rows[i])
      if (e.image[bcp_rt_model::env_pos(0, rows[i], 4)] != (given[i] == 1023 ? 1023 : 0))
        bcp_error($sformatf("ring (0, 4) with S = 1023: tower %0d in row %0d becomes %0d", given[i],
                            rows[i], e.image[bcp_rt_model::env_pos(0, rows[i], 4)]));
      if (!raw_frames_differ(e)) bcp_error("the example image gives the raw image's frames");
    end

    // link 0 feeds rows 1 to 4 of ring (0, 2): 12 live of 20
    env.links.inject(0, FAULT_CRC, 3);
    settle(14);
    e = null;
    foreach (env.rt_scoreboard.compared_log[i])
    if (env.rt_scoreboard.compared_log[i].zeroed == 12'h001) e = env.rt_scoreboard.compared_log[i];
    expect_ring("12 live of 20, 4 from a zeroed link", e, 0, 2, 12, 240, 20);
  endtask

  // CEIL, SCALE and OFFSET at 0, 1 and their maximum in every combination for both layers, then
  // rings with a saturated tower, towers below S, and the towers outside the core
  task rings();
    int limits[3][3] = '{'{0, 1, 1023}, '{0, 1, 255}, '{0, 1, 255}};
    bcp_expected e;
    bit reached[string];

    start(60);
    program_loose(40);
    set_jet_thresholds(0, 30);
    set_jet_size(8'hC0);
    env.links.towers.mode = TOWERS_SATURATED;
    env.links.towers.occupancy_per_mille = 700;
    env.links.towers.max_value = 300;
    env.links.towers.saturated_per_mille = 15;
    for (int round = 0; round < 4; round++) begin
      for (int layer = 0; layer < 2; layer++)
      for (int b = 0; b < 8; b++) begin
        int combo = (8 * round + b + 11 * layer) % 27;
        set_pu(layer, b, limits[0][combo/9], limits[1][(combo/3)%3], limits[2][combo%3]);
      end
      commit();
      settle(12);
      count_against_raw(8);
    end
    require_against_raw(20);

    // rings of their own: a saturated tower in an estimate above 0, towers below S, and
    // estimates that differ from column 0 to 10
    set_pu_layer(0, 1023, 128, 10);
    set_pu_layer(1, 1023, 128, 10);
    set_pu(1, 6, 1023, 255, 255);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    for (int y = 1; y <= 16; y++) begin
      env.links.towers.set_tower(0, y, 5, y == 9 ? 1023 : 80);
      env.links.towers.set_tower(1, y, 6, y == 4 ? 600 : y == 12 ? 200 : 30);
      env.links.towers.set_tower(0, y, 9, y == 10 ? 200 : 40);
      if (y < 4 || y > 8) env.links.towers.set_tower(0, y, 0, 25);
    end
    // core towers whose windows win, with towers of rows 0, 17 and 18 and columns 0, 9 and 10
    // inside their 4x4 areas but outside the neighbor windows' cores
    env.links.towers.set_tower(0, 5, 1, 600);
    env.links.towers.set_tower(0, 7, 0, 150);
    env.links.towers.set_tower(0, 8, 8, 600);
    env.links.towers.set_tower(0, 10, 10, 180);
    env.links.towers.set_tower(0, 7, 10, 150);
    env.links.towers.set_tower(0, 1, 3, 600);
    env.links.towers.set_tower(0, 0, 5, 300);
    env.links.towers.set_tower(0, 16, 3, 600);
    env.links.towers.set_tower(0, 17, 4, 140);
    env.links.towers.set_tower(0, 18, 4, 150);
    settle(14);
    e = compared_with(bcp_rt_model::env_pos(0, 10, 10), 180);
    if (e == null) bcp_error("no compared crossing with the ring image");
    else begin
      if (e.image[bcp_rt_model::env_pos(0, 9, 5)] != 1023 || e.pu_info.estimate[0][5] == 0)
        bcp_error("saturated tower of ring (0, 5) not kept at 1023 under S above 0");
      if (!e.pu_info.floored[1] || e.image[bcp_rt_model::env_pos(1, 2, 6)] != 0)
        bcp_error("towers of ring (1, 6) below S not at 0");
      if (e.pu_info.estimate[0][9] == e.pu_info.estimate[0][10] ||
          e.pu_info.estimate[0][0] == e.pu_info.estimate[0][1])
        bcp_error("the rings outside the core do not take estimates of their own");
      reached["column 0"] = jet_covers(e, bcp_rt_model::env_pos(0, 7, 0));
      reached["column 9"] = jet_covers(e, bcp_rt_model::env_pos(0, 10, 9));
      reached["column 10"] = jet_covers(e, bcp_rt_model::env_pos(0, 10, 10)) &&
          jet_covers(e, bcp_rt_model::env_pos(0, 7, 10));
      reached["row 0"] = jet_covers(e, bcp_rt_model::env_pos(0, 0, 5));
      reached["row 17"] = jet_covers(e, bcp_rt_model::env_pos(0, 17, 4));
      reached["row 18"] = jet_covers(e, bcp_rt_model::env_pos(0, 18, 4));
      foreach (reached[name])
      if (!reached[name])
        bcp_error($sformatf("no reported jet holds the corrected tower of %s", name));
      if (!raw_frames_differ(e)) bcp_error("the ring image gives the raw image's frames");
    end

    // a hadronic ring of 1023 with S = 1023, and towers beside it that the estimate takes to 0
    env.links.towers.clear_image();
    for (int y = 1; y <= 16; y++) env.links.towers.set_tower(1, y, 7, 1023);
    env.links.towers.set_tower(1, 0, 7, 700);
    env.links.towers.set_tower(1, 18, 7, 1022);
    env.links.towers.set_tower(0, 18, 7, 66);
    settle(14);
    e = compared_with(bcp_rt_model::env_pos(0, 18, 7), 66);
    if (e == null) bcp_error("no compared crossing with the saturated ring");
    else if (e.pu_info.estimate[1][7] != 1023 || e.image[bcp_rt_model::env_pos(1, 0, 7)] != 0 ||
             e.image[bcp_rt_model::env_pos(1, 18, 7)] != 0 ||
             e.image[bcp_rt_model::env_pos(1, 9, 7)] != 1023)
      bcp_error($sformatf("ring (1, 7): S %0d, towers of 700, 1022 and 1023 become %0d, %0d and %0d",
                          e.pu_info.estimate[1][7], e.image[bcp_rt_model::env_pos(1, 0, 7)],
                          e.image[bcp_rt_model::env_pos(1, 18, 7)],
                          e.image[bcp_rt_model::env_pos(1, 9, 7)]));
  endtask

  // n from 0 to 16 by masks, then positions out by a zeroed link and by disabled slots
  task live_counts();
    bit masked[418];
    int plan[2][11];
    bcp_expected e;
    int zeroed_link = 7;
    int unfed[3] = '{bcp_rt_model::env_pos(1, 3, 8), bcp_rt_model::env_pos(1, 9, 8),
                     bcp_rt_model::env_pos(0, 14, 2)};

    start(40);
    program_loose(40);
    set_jet_thresholds(0, 50);
    set_pu_layer(0, 1023, 128, 2);
    set_pu_layer(1, 1023, 128, 2);
    foreach (masked[p]) masked[p] = 0;
    for (int layer = 0; layer < 2; layer++)
    for (int column = 0; column < 11; column++) begin
      int n = layer == 0 ? column : 11 + column;
      plan[layer][column] = n > 16 ? 16 : n;
      for (int y = 1; y <= 16 - plan[layer][column]; y++)
      masked[bcp_rt_model::env_pos(layer, y, column)] = 1;
    end
    write_masks(masked);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    for (int layer = 0; layer < 2; layer++)
    for (int column = 0; column < 11; column++)
    for (int y = 0; y < 19; y++)
    env.links.towers.set_tower(layer, y, column,
                               masked[bcp_rt_model::env_pos(layer, y, column)] ? 700 : 24 + 8 * (y % 3));
    env.links.towers.set_tower(0, 18, 0, 33);
    settle(14);
    e = compared_with(bcp_rt_model::env_pos(0, 18, 0), 33);
    if (e == null) bcp_error("no compared crossing with the masked image");
    else
      for (int layer = 0; layer < 2; layer++)
      for (int column = 0; column < 11; column++)
      if (e.pu_info.live_count[layer][column] != plan[layer][column])
        bcp_error($sformatf("ring (%0d, %0d): n %0d, planned %0d by the masks", layer, column,
                            e.pu_info.live_count[layer][column], plan[layer][column]));

    // no masks, three disabled slots and a zeroed link
    foreach (masked[p]) masked[p] = 0;
    write_masks(masked);
    foreach (unfed[i]) write(bcp_slot_addr(unfed[i]), 0);
    commit();
    env.links.towers.set_tower(0, 18, 0, 34);
    settle(12);
    env.links.inject(zeroed_link, FAULT_CRC, 7);
    settle(12);
    e = null;
    foreach (env.rt_scoreboard.compared_log[i])
    if (env.rt_scoreboard.compared_log[i].zeroed == 12'h001 << zeroed_link &&
        env.rt_scoreboard.compared_log[i].raw[bcp_rt_model::env_pos(0, 18, 0)] == 34)
      e = env.rt_scoreboard.compared_log[i];
    if (e == null) bcp_error($sformatf("no compared crossing with link %0d zeroed", zeroed_link));
    else
      for (int layer = 0; layer < 2; layer++)
      for (int column = 0; column < 11; column++) begin
        int n = 0;
        for (int y = 1; y <= 16; y++) begin
          int pos = bcp_rt_model::env_pos(layer, y, column);
          bit fed = 1;
          foreach (unfed[i]) if (unfed[i] == pos) fed = 0;
          if (fed && pos / 48 != zeroed_link) n++;
        end
        if (e.pu_info.live_count[layer][column] != n)
          bcp_error($sformatf("ring (%0d, %0d) with link %0d zeroed: n %0d, planned %0d", layer,
                              column, zeroed_link, e.pu_info.live_count[layer][column], n));
      end
  endtask

  // clusters at both eta edges of the core, with a larger estimate in the ring beyond the edge:
  // the raw sums pick the local maximum, not the corrected ones
  task edge_clusters();
    bcp_expected e;
    start(30);
    program_loose(30);
    set_jet_thresholds(0, 40);
    set_pu_layer(0, 1023, 128, 0);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    // high edge: raw maximum (7, 7), corrected sums would pick (7, 6)
    env.links.towers.set_tower(0, 8, 7, 100);
    env.links.towers.set_tower(0, 8, 8, 200);
    env.links.towers.set_tower(0, 8, 9, 110);
    for (int y = 1; y <= 16; y++) if (y != 8) env.links.towers.set_tower(0, y, 9, 64);
    // low edge: raw maximum outside the core at (12, -1), corrected sums would pick (12, 0)
    env.links.towers.set_tower(0, 13, 0, 110);
    env.links.towers.set_tower(0, 13, 1, 200);
    env.links.towers.set_tower(0, 13, 2, 100);
    for (int y = 1; y <= 16; y++) if (y != 13) env.links.towers.set_tower(0, y, 0, 64);
    settle(14);
    e = compared_with(bcp_rt_model::env_pos(0, 13, 0), 110);
    if (e == null) bcp_error("no compared crossing with the edge clusters");
    else begin
      bit high_raw = 0, high_corrected = 0, low_object = 0;
      $display("edge estimates: columns 7, 8, 9 S %0d %0d %0d; columns 0, 1, 2 S %0d %0d %0d",
               e.pu_info.estimate[0][7], e.pu_info.estimate[0][8], e.pu_info.estimate[0][9],
               e.pu_info.estimate[0][0], e.pu_info.estimate[0][1], e.pu_info.estimate[0][2]);
      if (!e.pu_info.maxima_moved) bcp_error("the corrected sums pick the same local maxima");
      if (e.pu_info.estimate[0][9] <= e.pu_info.estimate[0][8] ||
          e.pu_info.estimate[0][0] <= e.pu_info.estimate[0][1])
        bcp_error("the ring beyond the edge does not take the larger estimate");
      for (int w = 1; w <= 8; w++) begin
        bcp_word_t object = e.released.result[w];
        if (!object[0]) continue;
        if (object[4:1] == 7 && object[7:5] == 7) high_raw = 1;
        if (object[4:1] == 7 && object[7:5] == 6) high_corrected = 1;
        if (object[4:1] == 12 && object[7:5] == 0) low_object = 1;
      end
      if (!high_raw || high_corrected || low_object)
        bcp_error($sformatf("expected objects: (7, 7) %0d of 1, (7, 6) %0d of 0, (12, 0) %0d of 0",
                            high_raw, high_corrected, low_object));
      if (!raw_frames_differ(e)) bcp_error("the edge image gives the raw image's frames");
    end

    // the same clusters in the hadronic layer and on a random background
    set_pu_layer(1, 1023, 160, 4);
    commit();
    env.links.towers.mode = TOWERS_PLATEAU;
    env.links.towers.clusters = 8;
    settle(20);
    count_against_raw(16);
    require_against_raw(4);
  endtask

  // every em tower at 4 and every hadronic one at 7: a zeroed link leaves 12 or 13 live towers in the
  // rings it feeds, and S stays at the towers' value there, so every corrected tower is 0
  task zeroed_link();
    int links[2] = '{0, 6};
    bcp_expected e;
    start(30);
    program_loose(10);
    set_jet_thresholds(0, 10);
    set_pu_layer(0, 1023, 128, 0);
    set_pu_layer(1, 1023, 128, 0);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    for (int y = 0; y < 19; y++)
    for (int c = 0; c < 11; c++) begin
      env.links.towers.set_tower(0, y, c, 4);
      env.links.towers.set_tower(1, y, c, 7);
    end
    settle(12);
    foreach (links[i]) begin
      env.links.inject(links[i], FAULT_CRC, 5 + i);
      settle(12);
      e = null;
      foreach (env.rt_scoreboard.compared_log[k])
      if (env.rt_scoreboard.compared_log[k].zeroed == 12'h001 << links[i])
        e = env.rt_scoreboard.compared_log[k];
      if (e == null) begin
        bcp_error($sformatf("no compared crossing with link %0d zeroed", links[i]));
        continue;
      end
      for (int layer = 0; layer < 2; layer++)
      for (int c = 0; c < 11; c++)
      if (e.pu_info.estimate[layer][c] != (layer ? 7 : 4))
        bcp_error($sformatf("link %0d zeroed: ring (%0d, %0d) with n = %0d has S %0d, uniform towers of %0d",
                            links[i], layer, c, e.pu_info.live_count[layer][c],
                            e.pu_info.estimate[layer][c], layer ? 7 : 4));
      if (e.released.jet[1][17:0] != 0)
        bcp_error($sformatf("link %0d zeroed: ET %0d from a uniform image", links[i],
                            e.released.jet[1][17:0]));
      begin
        string counts = "";
        foreach (e.pu_info.live_count[layer, c])
        counts = $sformatf("%s%s%0d", counts, c ? " " : layer ? "; hadronic " : "em ",
                           e.pu_info.live_count[layer][c]);
        $display("link %0d zeroed, n of the rings: %s", links[i], counts);
      end
    end
  endtask

  // raw RoI cores of 100 and 99 on two neighboring windows whose corrected em_et are 40 and 59, at a
  // cluster threshold of 50: the raw local maximum fails, its neighbor passes but is no local
  // maximum, and no object is reported
  task raw_declustering();
    bcp_expected e;
    start(30);
    program_loose(50);
    for (int k = 0; k < 16; k++) set_thresholds(k, 2, 50, 1023, 1023, 1023);
    set_jet_thresholds(0, 10);
    set_pu(0, 2, 1023, 0, 40);
    set_pu(0, 3, 1023, 0, 20);
    set_pu(0, 4, 1023, 0, 20);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    env.links.towers.set_tower(0, 7, 3, 50);
    env.links.towers.set_tower(0, 7, 4, 50);
    env.links.towers.set_tower(0, 7, 5, 49);
    settle(14);
    e = compared_with(bcp_rt_model::env_pos(0, 7, 5), 49);
    if (e == null) bcp_error("no compared crossing with the two windows");
    else begin
      int unsigned em_et[2];
      em_et[0] = e.image[bcp_rt_model::env_pos(0, 7, 3)] + e.image[bcp_rt_model::env_pos(0, 7, 4)];
      em_et[1] = e.image[bcp_rt_model::env_pos(0, 7, 4)] + e.image[bcp_rt_model::env_pos(0, 7, 5)];
      if (em_et[0] != 40 || em_et[1] != 59)
        bcp_error($sformatf("corrected em_et %0d and %0d, planned 40 and 59", em_et[0], em_et[1]));
      if (e.released.result[1] != 0)
        bcp_error($sformatf("expected no object, the model reports %s",
                            bcp_rt_scoreboard::object_text(e.released.result[1])));
      if (!e.pu_info.maxima_moved) bcp_error("the corrected sums pick the same local maxima");
      if (!raw_frames_differ(e)) bcp_error("the two windows give the raw image's frames");
    end
  endtask

  // new tables on the token crossing T and the old ones on T - 1, in result frame, jet frame,
  // energy sums and shape codes alike
  task table_commits();
    int unsigned pairs = 0;
    start(60);
    program_loose(60);
    set_jet_thresholds(100, 150);
    set_trig_weights(900);
    set_pu_layer(0, 500, 128, 3);
    set_pu_layer(1, 300, 100, 1);
    commit();
    env.links.towers.mode = TOWERS_RANDOM;
    env.links.towers.occupancy_per_mille = 800;
    env.links.towers.max_value = 200;
    settle(6);

    // PU_TABLE alone, three times
    for (int n = 0; n < 3; n++) begin
      for (int b = 0; b < 25; b++) begin
        set_pu(0, b, n == 1 ? 60 : 1023, 40 + 60 * n, n == 2 ? 0 : 8 + b);
        set_pu(1, b, 1023, 200 - 50 * n, 2 * n);
      end
      commit();
      pairs += check_token_pair("PU_TABLE");
      settle(4);
    end

    // COL_BIN alone: the thresholds of the new bins equal the old ones, the estimates do not
    for (int c = 0; c < 8; c++) begin
      for (int k = 0; k < 16; k++) set_thresholds(k, 24 - 3 * c, 60 + 5 * k, 1023, 1023, 1023);
      for (int j = 0; j < 8; j++) set_jet_thr(j, 24 - 3 * c, 100 + 150 * j);
    end
    for (int b = 0; b < 25; b++) begin
      set_pu(0, b, 1023, 30 + 9 * b, b % 4);
      set_pu(1, b, 1023, 250 - 8 * b, 1);
    end
    commit();
    for (int c = 0; c < 8; c++) write(bcp_col_bin_addr(c), 24 - 3 * c);
    commit();
    pairs += check_token_pair("COL_BIN");
    settle(4);
    if (pairs != 8) bcp_error($sformatf("%0d of 8 crossings around a commit told the tables apart", pairs));
  endtask

  // T and T - 1 each computed under both table sets: the frames must differ between them, and the
  // design's were compared with the right set
  function int unsigned check_token_pair(string what);
    int token = -1;
    int unsigned told = 0;
    foreach (env.rt_scoreboard.compared_log[i]) if (env.rt_scoreboard.compared_log[i].token) token = i;
    if (token < 1) begin
      bcp_error($sformatf("%s: no compared token crossing and crossing before it", what));
      return 0;
    end
    for (int n = 0; n < 2; n++) begin
      bcp_expected e = env.rt_scoreboard.compared_log[token-1+n];
      bcp_tables tables[2] = '{env.rt_model.previous, env.rt_model.active};
      bcp_word_t result[2][10], jet[2][10];
      bit [9:0] image[418];
      for (int t = 0; t < 2; t++) begin
        bcp_jet_info info;
        int unsigned infos = env.rt_model.info_q.size();
        bcp_tables keep = env.rt_model.active;
        bcp_rt_model::pileup(tables[t], e.raw, e.live, image);
        env.rt_model.active = tables[t];
        env.rt_model.compute_result(e.released.bunch, e.released.seq, image, e.raw, e.fed_by_zeroed,
                                    e.zeroed, e.strips, e.strip_flag, e.strip_zeroed, result[t]);
        env.rt_model.active = keep;
        while (env.rt_model.info_q.size() > infos) void'(env.rt_model.info_q.pop_back());
        info = env.rt_model.jet_model.compute(tables[t], e.released.bunch, e.released.seq, image,
                                              e.raw, e.fed_by_zeroed, e.zeroed, jet[t]);
      end
      if (result[n] != e.released.result || jet[n] != e.released.jet)
        bcp_error($sformatf("testbench: %s crossing (seq %0d) not expected with its tables",
                            n ? "token" : "previous", e.released.seq));
      if (result[0][1:8] != result[1][1:8] && jet[0][1] != jet[1][1] && jet[0][2:5] != jet[1][2:5])
        told++;
      else
        bcp_error($sformatf("%s commit, %s crossing: objects, energy sums and jets do not all differ between the tables",
                            what, n ? "token" : "previous"));
      $display("%s commit, %s crossing seq %0d: %s under the old tables, %s under the new", what,
               n ? "token" : "previous", e.released.seq, bcp_jet_model::energy_text(jet[0][1]),
               bcp_jet_model::energy_text(jet[1][1]));
    end
    return told;
  endfunction

  // a PU_TABLE commit whose target carries an accept: the event holds the link words as received
  // and the token crossing's frames as produced with the new table
  task commit_accept();
    int unsigned target;
    bit [1:0] resp;
    bcp_ro_log entry = null;
    bcp_expected e = null;
    start(30);
    program_loose(60);
    set_jet_thresholds(100, 150);
    set_pu_layer(0, 500, 128, 3);
    set_pu_layer(1, 300, 100, 1);
    commit();
    env.links.towers.mode = TOWERS_RANDOM;
    env.links.towers.occupancy_per_mille = 800;
    env.links.towers.max_value = 200;
    settle(6);
    for (int b = 0; b < 25; b++) set_pu(0, b, 1023, 220, 5);
    target = bcp_bunch_add(env.timing.last_bunch, 5);
    write(18'h00020, target);
    env.axil.write(18'h00024, 1, resp);
    if (resp != 2'b00) begin
      bcp_error($sformatf("ARM for bunch %0d refused", target));
      return;
    end
    while (env.timing.source_bunch != bcp_bunch_add(target, -1)) env.wait_cycles(1);
    env.timing.request_accept(1);
    while (env.rt_model.commit_pending) env.wait_cycles(1);
    settle(4);
    check_commit_status();
    drain_readout();
    foreach (env.ro_scoreboard.log[i])
    if (env.ro_scoreboard.log[i].expected.bunch == target) entry = env.ro_scoreboard.log[i];
    foreach (env.rt_scoreboard.compared_log[i])
    if (env.rt_scoreboard.compared_log[i].token) e = env.rt_scoreboard.compared_log[i];
    if (entry == null || e == null || e.released.bunch != target) begin
      bcp_error($sformatf("no compared event and token crossing for the target bunch %0d", target));
      return;
    end
    // tower slice words 5 on hold the enabled slots of the reset map in order
    begin
      int raw_kept = 0;
      for (int s = 0; s < 418; s++) begin
        bit [9:0] slice_tower = entry.seen.words[6+s/6][10*(s%6)+:10];
        bit [9:0] link_tower = e.released.frame[s/48][1+(s%48)/6][10*((s%48)%6)+:10];
        if (slice_tower != link_tower)
          bcp_error($sformatf("target event: slot %0d reads %0d, the link sent %0d", s, slice_tower,
                              link_tower));
        else if (e.image[s] != link_tower) raw_kept++;
      end
      $display("target event: %0d towers as received where the corrected image differs", raw_kept);
      if (raw_kept == 0) bcp_error("target event: no tower that the subtraction changed");
      if (entry.seen.words[0][41:39] != 1 || entry.seen.words.size() < 6 + 70 + 10)
        bcp_error("target event: no result slice");
      else begin
        int first_result = entry.seen.words.size() - 11;
        for (int w = 0; w < 10; w++)
        if (entry.seen.words[first_result+w] != e.released.result[w])
          bcp_error($sformatf("target event: result slice word %0d %016h, the token frame %016h", w,
                              entry.seen.words[first_result+w], e.released.result[w]));
      end
    end
  endtask

  // PU_TABLE writes while a commit is pending, and in the cycles around its completion
  task pending_writes();
    bcp_axil_txn txn;
    bit landed;
    bit [17:0] addresses[6] = '{pu_addr(0, 0), pu_addr(0, 24), pu_addr(1, 0), pu_addr(1, 13),
                                pu_addr(1, 24), pu_addr(0, 7)};
    longint unsigned done;
    start(20);
    program_loose(40);
    env.links.towers.mode = TOWERS_CLUSTERED;
    foreach (addresses[i]) write(addresses[i], pu_value(100 + i, 10 + i, i));
    commit();
    settle(2);

    write(18'h00020, bcp_bunch_add(env.timing.last_bunch, 300));
    write(18'h00024, 1);
    foreach (addresses[i]) begin
      expect_write(addresses[i], pu_value(900, 200, 100), 2'b10);
      expect_read(addresses[i], pu_value(100 + i, 10 + i, i));
    end
    write(18'h00024, 2);
    expect_write(addresses[0], pu_value(1, 2, 3), 2'b00);
    expect_read(addresses[0], pu_value(1, 2, 3));

    // a commit of its own, a write landing in its completion cycle C and one in C + 1
    for (int after = 0; after < 2; after++) begin
      int unsigned target = bcp_bunch_add(env.timing.last_bunch, 4);
      bcp_tables old_shadow = env.rt_model.shadow.copy();
      write(18'h00020, target);
      write(18'h00024, 1);
      while (!env.rt_model.commit_done_due) env.wait_cycles(1);
      done = env.rt_model.commit_done_cycle;
      present_at(addresses[3], pu_value(77 + after, 5, 6), done + after, txn, landed);
      if (!landed) bcp_error($sformatf("write planned for C + %0d landed in cycle %0d, C %0d", after,
                                       txn.accept_cycle, done));
      else if (txn.resp != (after ? 2'b00 : 2'b10))
        bcp_error($sformatf("PU_TABLE write in C + %0d: resp %0d", after, txn.resp));
      expect_read(addresses[3], after ? pu_value(77 + after, 5, 6) :
                  pu_value(old_shadow.pu_ceil[1][13], old_shadow.pu_scale[1][13],
                           old_shadow.pu_offset[1][13]));
      settle(3);
    end
  endtask

  // every PU_TABLE address, the fields, the unlisted offsets, reset values and the first cycle
  // after reset
  task pu_registers();
    bit [17:0] unlisted[$] = '{18'h07064, 18'h07068, 18'h0707C, 18'h070E4, 18'h070FC, 18'h07100,
                               18'h07180, 18'h07200, 18'h07800, 18'h07FFC};
    bcp_axil_txn first_write, first_read, first_version;
    bit [31:0] values[2][25];
    start(0);

    expect_read(18'h00004, BCP_VERSION_VALUE);
    for (int layer = 0; layer < 2; layer++)
      for (int b = 0; b < 25; b++) expect_read(pu_addr(layer, b), 0);

    // each address holds its own value, and only the three fields
    for (int layer = 0; layer < 2; layer++)
    for (int b = 0; b < 25; b++) begin
      values[layer][b] = $urandom() | (32'h1 << (b % 26));
      expect_write(pu_addr(layer, b), values[layer][b], 2'b00);
    end
    for (int layer = 0; layer < 2; layer++)
      for (int b = 0; b < 25; b++) expect_read(pu_addr(layer, b), values[layer][b] & 32'h03FF_FFFF);
    expect_write(pu_addr(0, 4), 32'hFFFF_FFFF, 2'b00);
    expect_read(pu_addr(0, 4), 32'h03FF_FFFF);
    expect_write(pu_addr(1, 17), 32'hFC00_0000, 2'b00);
    expect_read(pu_addr(1, 17), 0);
    expect_write(pu_addr(1, 24), pu_value(1023, 0, 0), 2'b00);
    expect_read(pu_addr(1, 24), 32'h0000_03FF);
    expect_write(pu_addr(0, 0), pu_value(0, 255, 0), 2'b00);
    expect_read(pu_addr(0, 0), 32'h0003_FC00);
    expect_write(pu_addr(0, 12), pu_value(0, 0, 255), 2'b00);
    expect_read(pu_addr(0, 12), 32'h03FC_0000);
    expect_write(pu_addr(1, 1), pu_value(1, 1, 1), 2'b00);
    expect_read(pu_addr(1, 1), 32'h0004_0401);

    // offsets past bin 24 and past layer 1
    foreach (unlisted[i]) begin
      expect_read(unlisted[i], 0, 2'b10);
      expect_write(unlisted[i], 32'h0000_0001, 2'b10);
    end
    for (int layer = 0; layer < 2; layer++)
    for (int b = 25; b < 32; b++) begin
      expect_read(18'h07000 + 18'h80 * layer + 4 * b, 0, 2'b10);
      expect_write(18'h07000 + 18'h80 * layer + 4 * b, 32'h0000_0155, 2'b10);
    end
    if (env.unlisted_checked != 2 * unlisted.size() + 28)
      bcp_error($sformatf("testbench: %0d unlisted accesses checked", env.unlisted_checked));

    // reset returns the table to 0; accesses presented in the first cycle after it
    env.hard_reset(5);
    wait (env.in_reset);
    while (env.reset_cycles > 0) @(env.cycle_done);
    first_write = env.axil.write_nb(pu_addr(1, 9), pu_value(321, 45, 67));
    first_read = env.axil.read_nb(pu_addr(0, 4));
    wait (first_write.done && first_read.done);
    first_version = env.axil.read_nb(18'h00004);
    wait (first_version.done);
    $display("first cycle after reset %0d: write presented in %0d, read presented in %0d",
             env.reset_release_cycle, first_write.start_cycle, first_read.start_cycle);
    if (first_write.start_cycle != env.reset_release_cycle ||
        first_read.start_cycle != env.reset_release_cycle)
      bcp_error("testbench: the accesses were not presented in the first cycle after reset");
    if (first_write.resp != 2'b00)
      bcp_error($sformatf("PU_TABLE write in the first cycle after reset: resp %0d", first_write.resp));
    if (first_read.resp != 2'b00 || first_read.data != 0)
      bcp_error($sformatf("PU_TABLE read in the first cycle after reset: %08h resp %0d", first_read.data,
                          first_read.resp));
    if (first_version.resp != 2'b00 || first_version.data != BCP_VERSION_VALUE)
      bcp_error($sformatf("VERSION after reset: %08h resp %0d", first_version.data, first_version.resp));
    for (int layer = 0; layer < 2; layer++)
      for (int b = 0; b < 25; b++)
        expect_read(pu_addr(layer, b), layer == 1 && b == 9 ? pu_value(321, 45, 67) : 0);
    $display("%0d reads and %0d writes checked", reads_checked, writes_checked);
  endtask

  // reset in the middle of a crossing while the subtraction is on; the table returns to 0 and the
  // frames after it are the raw image's
  task reset_with_pileup();
    longint unsigned p0;
    int unsigned checked;
    start(40);
    program_loose(40);
    set_jet_thresholds(50, 60);
    set_trig_weights(1000);
    program_random_pu();
    commit();
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.links.towers.clusters = 12;
    settle(12);
    count_against_raw(8);
    require_against_raw(1);
    next_planned(p0);
    env.wait_until(p0 + 3);
    env.hard_reset(4);
    wait (env.in_reset);
    wait (!env.in_reset);
    checked = env.rt_scoreboard.checked;
    for (int layer = 0; layer < 2; layer++)
      for (int b = 0; b < 25; b += 6) expect_read(pu_addr(layer, b), 0);
    program_loose(40);
    commit();
    settle(12);
    if (env.rt_scoreboard.checked < checked + 10)
      bcp_error($sformatf("%0d result frames after the reset", env.rt_scoreboard.checked - checked));
    foreach (env.rt_scoreboard.compared_log[i])
    if (env.rt_scoreboard.compared_log[i].pu_info.changed)
      bcp_error($sformatf("seq %0d after the reset corrected with a table other than 0",
                          env.rt_scoreboard.compared_log[i].released.seq));
    program_random_pu();
    commit();
    settle(12);
    against_raw = 0;
    differs_from_raw = 0;
    count_against_raw(8);
    require_against_raw(1);
  endtask

  // C and H of the shape test from the corrected image: a window whose raw hadronic fraction of 25
  // fails a maximum of 10 that its corrected fraction of 0 passes, and one whose fraction rises
  // from 102 to 204 past a maximum of 150
  task shape_codes();
    bcp_expected e;
    bit [15:0] planned[2] = '{16'hFFFF, 16'hFF00};
    int window_p[2] = '{4, 10};
    int window_e[2] = '{3, 6};
    start(30);
    program_loose(20);
    for (int k = 0; k < 16; k++) begin
      set_thresholds(k, 3, 20, 1023, 1023, 1023);
      set_thresholds(k, 6, 5, 1023, 1023, 1023);
    end
    for (int k = 0; k < 8; k++) begin
      write(strip_tests.shape_enable_addr(k), 3'b100);
      strip_tests.set_shape(k, 3, 0, 255, k < 4 ? 10 : 30);
      strip_tests.set_shape(k, 6, 0, 255, 150);
    end
    for (int layer = 0; layer < 2; layer++) begin
      set_pu(layer, 3, 1023, 0, 5);
      set_pu(layer, 4, 1023, 0, 5);
      set_pu(layer, 6, 1023, 0, layer ? 0 : 25);
      set_pu(layer, 7, 1023, 0, layer ? 0 : 25);
    end
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    core_tower(0, 4, 3, 25);
    core_tower(0, 5, 3, 25);
    core_tower(0, 4, 4, 20);
    core_tower(0, 5, 4, 20);
    core_tower(1, 4, 3, 5);
    core_tower(1, 5, 3, 5);
    core_block(10, 6, 2, 2, 30);
    env.links.towers.add_block(1, 11, 7, 2, 2, 20);
    settle(14);
    e = compared_with(bcp_rt_model::env_pos(1, 11, 7), 20);
    if (e == null) bcp_error("no compared crossing with the shape windows");
    else begin
      foreach (planned[i]) begin
        bit [15:0] hits = 0;
        for (int w = 1; w <= 8; w++)
        if (e.released.result[w][0] && e.released.result[w][4:1] == window_p[i] &&
            e.released.result[w][7:5] == window_e[i])
          hits = e.released.result[w][23:8];
        if (hits != planned[i])
          bcp_error($sformatf("window (%0d, %0d): hits %04h, planned %04h from the corrected C and H",
                              window_p[i], window_e[i], hits, planned[i]));
      end
      if (!raw_frames_differ(e)) bcp_error("the shape windows give the raw image's frames");
    end
  endtask

  // energy sums of the corrected core towers against the noise cuts, with towers outside the core
  // that never count; the sums are worked out here from the planned towers and estimates
  task energy_sums();
    // layer, core phi, core eta, tower
    int towers[9][4] = '{
        '{0, 1, 1, 30},
        '{0, 2, 2, 29},
        '{0, 3, 7, 1023},
        '{0, 5, 0, 5},
        '{0, 9, 4, 200},
        '{0, 15, 6, 31},
        '{1, 1, 1, 13},
        '{1, 7, 3, 12},
        '{1, 12, 5, 400}
    };
    int estimate[2] = '{10, 5};
    int cut[2] = '{20, 8};
    int unsigned row[16];
    int unsigned et = 0;
    longint sum_x = 0, sum_y = 0;
    bcp_word_t expected = 0;
    bcp_expected e;

    start(40);
    program_loose(40);
    set_jet_thresholds(0, 100);
    set_trig_weights(1000, 3);
    for (int b = 0; b < 25; b++) set_noise(b, cut[0], cut[1]);
    for (int layer = 0; layer < 2; layer++) set_pu_layer(layer, 1023, 0, estimate[layer]);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    foreach (towers[i]) core_tower(towers[i][0], towers[i][1], towers[i][2], towers[i][3]);
    env.links.towers.set_tower(0, 0, 4, 500);
    env.links.towers.set_tower(0, 10, 9, 600);
    env.links.towers.set_tower(1, 18, 2, 300);
    settle(14);

    foreach (row[p]) row[p] = 0;
    foreach (towers[i]) begin
      int t = towers[i][3];
      int corrected = t == 1023 ? 1023 : t > estimate[towers[i][0]] ? t - estimate[towers[i][0]] : 0;
      if (corrected >= cut[towers[i][0]]) row[towers[i][1]] += corrected;
    end
    foreach (row[p]) begin
      et += row[p];
      sum_x += longint'(env.rt_model.active.weight_cos[p]) * row[p];
      sum_y += longint'(env.rt_model.active.weight_sin[p]) * row[p];
    end
    expected[17:0] = et;
    expected[37:18] = 20'(sum_x >>> 10);
    expected[57:38] = 20'(sum_y >>> 10);
    expected[58] = 1;
    e = compared_with(bcp_rt_model::env_pos(1, 18, 2), 300);
    if (e == null) bcp_error("no compared crossing with the energy image");
    else begin
      if (e.released.jet[1] != expected)
        bcp_error($sformatf("energy word: model %s, worked out %s",
                            bcp_jet_model::energy_text(e.released.jet[1]),
                            bcp_jet_model::energy_text(expected)));
      if (!raw_frames_differ(e)) bcp_error("the energy image gives the raw image's frames");
    end

    // random cuts, weights and estimates on random towers
    program_random_jets();
    program_random_pu();
    commit();
    env.links.towers.mode = TOWERS_RANDOM;
    env.links.towers.occupancy_per_mille = 600;
    env.links.towers.max_value = 120;
    settle(24);
    count_against_raw(16);
    require_against_raw(12);
  endtask

  // jets, energy sums and every shape test with the subtraction on: C and H come from the corrected
  // image, the strips stay as received
  task jets_and_shape();
    int crossings = 400;
    void'($value$plusargs("crossings=%d", crossings));
    start(crossings / 2);
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.links.towers.clusters = 16;
    env.strips.strips.mode = STRIPS_SHOWERS;
    env.strips.strips.max_value = 200;
    program_random();
    program_random_jets();
    strip_tests.random_shape();
    for (int k = 0; k < 16; k++) write(strip_tests.shape_enable_addr(k), 3'b100 | $urandom_range(3));
    program_random_pu();
    strip_tests.enable_strips(10'h3FF);
    env.timing.accept_per_mille = 80;
    env.timing.min_accept_spacing = 4;
    for (int phase = 0; phase < 4; phase++) begin
      env.links.towers.max_value = $urandom_range(400, 60);
      settle(crossings / 4);
      count_against_raw(40);
      program_random_pu();
      strip_tests.random_shape();
      if (phase == 1) program_random_jets();
      commit();
    end
    require_against_raw(40);
    require("partial_hits");
  endtask

  task random_pileup();
    int crossings = 1500;
    void'($value$plusargs("crossings=%d", crossings));
    start(crossings / 2);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_random();
    program_random_jets();
    program_random_pu();
    commit();
    env.timing.accept_per_mille = 100;
    env.timing.min_accept_spacing = 4;
    for (int phase = 0; phase < 6; phase++) begin
      case (phase % 3)
        0: env.links.towers.mode = TOWERS_CLUSTERED;
        1: env.links.towers.mode = TOWERS_RANDOM;
        default: env.links.towers.mode = TOWERS_SATURATED;
      endcase
      env.links.towers.occupancy_per_mille = $urandom_range(700, 100);
      env.links.towers.max_value = $urandom_range(600, 30);
      env.links.towers.saturated_per_mille = $urandom_range(10, 1);
      if (phase == 4) faults(crossings / 6, 15);
      else settle(crossings / 6);
      count_against_raw(48);
      program_random_pu();
      if (phase == 2) begin
        program_random();
        for (int k = 0; k < 14; k++) write(bcp_mask_addr(k), $urandom() & $urandom() & $urandom());
        program_random_map();
      end
      if (phase == 3) program_random_jets();
      commit();
    end
    require_against_raw(100);
  endtask

  // word 0 at R + 40 on every crossing and 35 cycles after the latest link's word 8, with the
  // subtraction on
  task latency_with_pileup();
    start(60);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    program_random_pu();
    commit();
    for (int n = 0; n < 4; n++) begin
      int latest = 0;
      for (int link = 0; link < 12; link++) begin
        int skew = n == 0 ? 5 : n == 1 ? 64 : n == 2 ? 6 * link : $urandom_range(60);
        env.links.set_skew(link, skew);
        if (skew > latest) latest = skew;
      end
      set_latency(latest + 3 < 8 ? 8 : latest + 3);
      program_random_pu();
      commit();
      settle(6);
      env.rt_scoreboard.latency_min = 1 << 30;
      env.rt_scoreboard.latency_max = -1;
      env.rt_scoreboard.latency_samples = 0;
      settle(16);
      count_against_raw(12);
      $display("skew pattern %0d (latest link %0d): word 8 to word 0 %0d..%0d cycles", n, latest,
               env.rt_scoreboard.latency_min, env.rt_scoreboard.latency_max);
      if (env.rt_scoreboard.latency_samples < 12)
        bcp_error($sformatf("skew pattern %0d: only %0d crossings with every link intact", n,
                            env.rt_scoreboard.latency_samples));
      if (env.rt_scoreboard.latency_min != BCP_WORD0_AFTER_WORD8 ||
          env.rt_scoreboard.latency_max != BCP_WORD0_AFTER_WORD8)
        bcp_error($sformatf("skew pattern %0d: word 8 to word 0 %0d..%0d cycles, specified %0d", n,
                            env.rt_scoreboard.latency_min, env.rt_scoreboard.latency_max,
                            BCP_WORD0_AFTER_WORD8));
    end
    require_against_raw(20);
  endtask
endclass
