class bcp_tests_jet extends bcp_tests_rt;
  int unsigned commit_pairs;
  int unsigned reads_checked, writes_checked;

  function new(bcp_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "jet_plateau": plateau_jets();
      "jet_saturation": saturation_jets();
      "jet_energy_weights": energy_weights();
      "jet_noise_cut": noise_cut();
      "jet_energy_commit": energy_commit();
      "jet_commit_cancel": commit_cancel();
      "jet_registers": jet_registers();
      "jet_reset": jet_reset();
      "jet_random": jet_random();
      default: bcp_error($sformatf("unknown test %s", name));
    endcase
  endtask

  // a case the test is built around must have been reached in a compared jet frame
  function void require(string name, int unsigned at_least = 1);
    int unsigned n = env.jet_scoreboard.count_of(name);
    $display("case %s: %0d", name, n);
    if (n < at_least)
      bcp_error($sformatf("case %s reached %0d times, test needs %0d", name, n, at_least));
  endfunction

  // table writes

  task set_jet_thr(int set, int bin, int value);
    write(bcp_jet_thr_addr(set, bin), value);
  endtask

  task set_jet_size(bit [7:0] size);
    write(18'h0C400, size);
  endtask

  task set_noise(int bin, int em, int had);
    write(bcp_noise_cut_addr(bin), {6'd0, had[9:0], 6'd0, em[9:0]});
  endtask

  task set_weight(int row, int cos_weight, int sin_weight);
    write(bcp_weight_cos_addr(row), cos_weight & 32'hFFF);
    write(bcp_weight_sin_addr(row), sin_weight & 32'hFFF);
  endtask

  task set_all_weights(int cos_weight, int sin_weight);
    for (int p = 0; p < 16; p++) set_weight(p, cos_weight, sin_weight);
  endtask

  // every set of the bins the shadow columns use, set j at base + step * j
  task set_jet_thresholds(int base, int step);
    bit used[25];
    foreach (env.rt_model.shadow.col_bin[c]) used[env.rt_model.shadow.col_bin[c]] = 1;
    for (int b = 0; b < 25; b++)
      if (used[b]) for (int j = 0; j < 8; j++) set_jet_thr(j, b, base + step * j);
  endtask

  // rows of weights that look like a cosine and a sine of the phi rows
  task set_trig_weights(int scale = 1000, int turn = 0);
    for (int p = 0; p < 16; p++) begin
      real angle = 2.0 * 3.14159265 * (p + turn) / 16.0;
      set_weight(p, $rtoi(scale * $cos(angle)), $rtoi(scale * $sin(angle)));
    end
  endtask

  // a uniform block of towers in core coordinates, both layers when layers is 2
  function void core_block(int p, int e, int height, int width, int value, int layers = 1);
    for (int layer = 0; layer < layers; layer++)
    env.links.towers.add_block(layer, p + 1, e + 1, height, width, value);
  endfunction

  function void core_tower(int layer, int p, int e, int value);
    env.links.towers.set_tower(layer, p + 1, e + 1, value);
  endfunction

  // plateaus: equal sums across window and group boundaries, along both diagonals, and jets two
  // windows apart in neighboring groups
  task plateau_jets();
    start(60);
    program_loose(60);
    set_jet_thresholds(0, 40);
    set_jet_size(8'hA0);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;

    // one tower: four windows tie, on both diagonals
    env.links.towers.clear_image();
    core_tower(0, 6, 3, 50);
    core_tower(1, 11, 6, 70);
    settle(6);

    // a 4x4 block across the group boundary at p = 3 | 4 and e = 1 | 2
    env.links.towers.clear_image();
    core_block(3, 1, 4, 4, 30);
    core_block(10, 5, 3, 3, 25, 2);
    settle(6);

    // towers on an anti-diagonal and on a diagonal line
    env.links.towers.clear_image();
    for (int k = 0; k < 3; k++) core_tower(0, 2 + k, 6 - k, 40);
    for (int k = 0; k < 3; k++) core_tower(0, 9 + k, 1 + k, 60);
    settle(6);

    // jets two windows apart in neighboring groups, larger, equal and smaller first tower
    for (int n = 0; n < 3; n++) begin
      int first[3] = '{90, 60, 30};
      env.links.towers.clear_image();
      core_tower(0, 1, 1, first[n]);
      core_tower(0, 3, 1, 60);
      core_tower(0, 5, 4, first[n]);
      core_tower(0, 5, 6, 60);
      core_tower(1, 9, 5, first[n]);
      core_tower(1, 11, 7, 60);
      core_tower(0, 13, 2, 60);
      core_tower(0, 15, 0, 60);
      settle(6);
    end

    // plateaus of 5000 whose maximum is the neighbor window past the core edge, (16, 3) and (5, 8),
    // so that no jet is reported for them
    env.links.towers.clear_image();
    env.links.towers.add_block(0, 17, 4, 1, 2, 1000);
    env.links.towers.add_block(1, 17, 4, 1, 2, 1000);
    env.links.towers.set_tower(0, 16, 4, 1000);
    env.links.towers.set_tower(0, 18, 4, 1000);
    env.links.towers.add_block(0, 6, 9, 2, 1, 1000);
    env.links.towers.add_block(1, 6, 9, 2, 1, 1000);
    env.links.towers.set_tower(0, 6, 8, 1000);
    env.links.towers.set_tower(0, 6, 10, 1000);
    settle(6);

    // ties with windows of the environment around the core
    env.links.towers.clear_image();
    env.links.towers.add_block(0, 0, 3, 2, 2, 45);
    env.links.towers.add_block(1, 17, 8, 2, 3, 35);
    env.links.towers.add_block(0, 7, 0, 2, 2, 55);
    env.links.towers.add_block(0, 11, 9, 3, 2, 55);
    settle(6);

    env.links.towers.mode = TOWERS_PLATEAU;
    env.links.towers.clusters = 10;
    settle(40);

    // thresholds on either side of a jet ET of 50: one above passes, an equal one does not
    set_jet_thresholds(48, 1);
    set_jet_size(8'h00);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    core_tower(0, 6, 3, 50);
    core_tower(1, 12, 5, 30);
    core_tower(0, 12, 6, 20);
    settle(14);
    require("tie_across_groups");
    require("tie_in_group");
    require("tie_diagonal");
    require("tie_anti_diagonal");
    require("tie_outside_core");
    require("plateau_max_outside", 2);
    require("jets_two_apart");
    require("key_tie");
    require("threshold_equal");
    require("threshold_edge");
  endtask

  // towers at 1023 in the jet core and only in its ring, with the reset thresholds that pass no
  // window by comparison, then with thresholds that let unsaturated jets in beside them
  task saturation_jets();
    start(40);
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    core_tower(0, 4, 3, 1023);
    core_block(8, 4, 2, 2, 600);
    core_tower(0, 7, 3, 1023);
    core_tower(1, 13, 6, 1023);
    settle(6);

    // a window of 32 towers at 1000 and 1022 whose core is the largest, just short of the
    // saturated key
    env.links.towers.clear_image();
    for (int layer = 0; layer < 2; layer++) begin
      env.links.towers.add_block(layer, 1, 1, 4, 4, 1000);
      env.links.towers.add_block(layer, 2, 2, 2, 2, 1022);
    end
    core_tower(0, 10, 5, 1023);
    set_jet_thresholds(30000, 200);
    commit();
    settle(6);

    // 1023 outside the core only, in the ring of a window at the core edge whose roi beats the
    // environment window over it: a saturated jet and no energy saturation
    env.links.towers.clear_image();
    env.links.towers.set_tower(0, 0, 4, 1023);
    env.links.towers.add_block(0, 1, 4, 2, 2, 600);
    env.links.towers.set_tower(1, 9, 0, 1023);
    env.links.towers.add_block(1, 8, 1, 2, 2, 700);
    settle(6);

    env.links.towers.mode = TOWERS_SATURATED;
    env.links.towers.occupancy_per_mille = 300;
    env.links.towers.max_value = 900;
    env.links.towers.saturated_per_mille = 8;
    set_jet_thresholds(500, 300);
    set_jet_size(8'h0F);
    commit();
    settle(30);
    require("sat_core");
    require("sat_ring_only");
    require("reported_saturated");
    require("reported_above_32000");
    require("saturated_without_energy_sat");
    require("energy_sat");
  endtask

  // every core tower at 1023 under the extreme weights, and floor below zero on large rows
  task energy_weights();
    start(40);
    program_loose(60);
    set_jet_thresholds(2000, 500);
    set_all_weights(-2048, -2048);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    core_block(0, 0, 16, 8, 1023, 2);
    settle(6);
    set_all_weights(2047, 2047);
    commit();
    settle(6);
    set_all_weights(-2048, 2047);
    commit();
    settle(6);

    // rows of 8,192 and 8,193 with negative weights, so floor and truncation differ, and a row of
    // 10,000 under -1024
    env.links.towers.clear_image();
    core_block(2, 0, 1, 8, 1022);
    core_tower(1, 2, 0, 16);
    core_block(5, 0, 1, 8, 1022);
    core_tower(1, 5, 0, 17);
    core_block(9, 0, 1, 8, 1000);
    core_block(9, 3, 1, 2, 1000, 2);
    core_block(13, 2, 1, 3, 7);
    set_all_weights(0, 0);
    set_weight(2, -1, -3);
    set_weight(5, -1, -2047);
    set_weight(9, -1024, 5);
    set_weight(13, 1, -1);
    commit();
    settle(6);
    check_hand_sums(26406, -10016, -16354);

    env.links.towers.mode = TOWERS_RANDOM;
    env.links.towers.occupancy_per_mille = 900;
    env.links.towers.max_value = 1022;
    set_all_weights(-2048, -2048);
    commit();
    settle(10);
    set_trig_weights(2047);
    commit();
    settle(20);
    require("sum_most_negative");
    require("sum_most_positive");
    require("negative_weight_big_row");
    require("floor_below_zero");
    require("energy_sat");
  endtask

  // the compared frames with this ET from the last token crossing on must carry the sums worked out
  // by hand
  function void check_hand_sums(int et, int ex, int ey);
    int found = 0;
    int token = -1;
    foreach (env.jet_scoreboard.compared_log[i])
    if (env.jet_scoreboard.compared_log[i].token) token = i;
    foreach (env.jet_scoreboard.compared_log[i]) begin
      bcp_word_t word = env.jet_scoreboard.compared_log[i].released.jet[1];
      if (token < 0 || i < token || word[17:0] != et) continue;
      found++;
      if (int'(signed'(word[37:18])) != ex || int'(signed'(word[57:38])) != ey)
        bcp_error($sformatf(
                  "ET %0d: expected Ex %0d and Ey %0d, the model has %s",
                  et,
                  ex,
                  ey,
                  bcp_jet_model::energy_text(
                      word
                  )
                  ));
    end
    if (found < 3) bcp_error($sformatf("only %0d compared frames with ET %0d", found, et));
  endfunction

  // noise cuts of 0, 1, 1023 and between, a different bin for every column and both layers, with
  // towers on either side of every cut
  task noise_cut();
    int column_bin[8] = '{3, 17, 0, 24, 9, 12, 5, 20};
    int em_cut[8] = '{0, 1, 1023, 37, 500, 1, 0, 1023};
    int had_cut[8] = '{1, 1023, 0, 500, 37, 0, 1023, 1};
    start(40);
    foreach (column_bin[c]) begin
      write(bcp_col_bin_addr(c), column_bin[c]);
      set_noise(column_bin[c], em_cut[c], had_cut[c]);
    end
    // the other bins keep a cut the columns never use, so a wrong bin shows
    for (int b = 0; b < 25; b++) begin
      bit used = 0;
      foreach (column_bin[c]) if (column_bin[c] == b) used = 1;
      if (!used) set_noise(b, 600, 600);
    end
    set_trig_weights(1500);
    set_jet_thresholds(100, 100);
    commit();
    for (int round = 0; round < 3; round++) begin
      env.links.towers.mode = TOWERS_IMAGE;
      env.links.towers.clear_image();
      for (int c = 0; c < 8; c++)
      for (int p = 0; p < 16; p++)
      for (int layer = 0; layer < 2; layer++) begin
        int cut = layer ? had_cut[c] : em_cut[c];
        int value;
        case ((p + round + 3 * layer) % 8)
          0: value = cut - 1;
          1: value = cut;
          2: value = cut + 1;
          3: value = 0;
          4: value = 1;
          5: value = 1022;
          6: value = 1023;
          default: value = $urandom_range(1023);
        endcase
        if (value < 0) value = 0;
        if (value > 1023) value = 1023;
        core_tower(layer, p, c, value);
      end
      settle(4);
    end
    env.links.towers.mode = TOWERS_RANDOM;
    env.links.towers.occupancy_per_mille = 700;
    env.links.towers.max_value = 600;
    settle(20);
    require("em_at_cut");
    require("had_at_cut");
    require("em_below_cut");
    require("had_below_cut");
    require("cut_1023_counted");
    require("cut_1_counted");
    require("cut_0");
  endtask

  // full sets of jet and energy tables and column bins, far enough apart that every sum of a
  // crossing differs from one set to the next; set 2 has no weights and set 3 weighs every row 1024
  task write_table_set(int variant);
    int first_bin[4] = '{0, 10, 3, 17};
    for (int c = 0; c < 8; c++) write(bcp_col_bin_addr(c), first_bin[variant] + c);
    for (int b = first_bin[variant]; b < first_bin[variant] + 8; b++) begin
      for (int j = 0; j < 8; j++)
      case (variant)
        0: set_jet_thr(j, b, 100 + 10 * j);
        1: set_jet_thr(j, b, j < 4 ? 3000 + 500 * j + b : 1600 + 150 * (j - 4) + b);
        2: set_jet_thr(j, b, 1500 + 400 * j);
        default: set_jet_thr(j, b, j < 2 ? 900 * j : j < 6 ? 1000 + 300 * (j - 2) : 800 + 100 * j);
      endcase
      case (variant)
        0: set_noise(b, 0, 0);
        1: set_noise(b, 40 + b, 25);
        2: set_noise(b, 80, 0);
        default: set_noise(b, 0, 120);
      endcase
    end
    set_jet_size(variant == 1 ? 8'hF0 : variant == 3 ? 8'h3C : 8'h00);
    case (variant)
      0: set_trig_weights(900);
      1: set_trig_weights(1800, 5);
      2: set_all_weights(0, 0);
      default: set_all_weights(1024, 1024);
    endcase
  endtask

  // the token crossing and the one released before it, each computed under both table sets: every
  // sum and the jets must tell the two apart, or the commit case was not reached
  task check_commit_pair(bit token_has_towers = 1);
    int token = -1;
    bcp_expected pair[2];
    foreach (env.jet_scoreboard.compared_log[i])
      if (env.jet_scoreboard.compared_log[i].token) token = i;
    if (token < 1) begin
      bcp_error("no compared jet frame of a token crossing and of the crossing before it");
      return;
    end
    pair[0] = env.jet_scoreboard.compared_log[token-1];
    pair[1] = env.jet_scoreboard.compared_log[token];
    foreach (pair[n]) begin
      bcp_word_t old_frame[10], new_frame[10];
      bit [9:0] old_image[418], new_image[418];
      bcp_jet_info old_info, new_info;
      bit distinct;
      bcp_rt_model::pileup(env.rt_model.previous, pair[n].raw, pair[n].live, old_image);
      bcp_rt_model::pileup(env.rt_model.active, pair[n].raw, pair[n].live, new_image);
      old_info = env.rt_model.jet_model.compute(
          env.rt_model.previous,
          pair[n].released.bunch,
          pair[n].released.seq,
          old_image,
          pair[n].raw,
          pair[n].fed_by_zeroed,
          pair[n].zeroed,
          old_frame
      );
      new_info = env.rt_model.jet_model.compute(
          env.rt_model.active,
          pair[n].released.bunch,
          pair[n].released.seq,
          new_image,
          pair[n].raw,
          pair[n].fed_by_zeroed,
          pair[n].zeroed,
          new_frame
      );
      if ((n && new_frame != pair[n].released.jet) || (!n && old_frame != pair[n].released.jet))
        bcp_error($sformatf(
                  "testbench: %s crossing (seq %0d) was not expected with its tables",
                  n ? "token" : "previous",
                  pair[n].released.seq
                  ));
      distinct = old_frame[1][17:0] != new_frame[1][17:0] && old_frame[1][37:18] != new_frame[1][37:18]
          && old_frame[1][57:38] != new_frame[1][57:38] && old_frame[0][35:12] != new_frame[0][35:12];
      $display(
          "%s crossing seq %0d: old tables %s mult %06h, new tables %s mult %06h, rows with towers %0d",
          n ? "token" : "previous", pair[n].released.seq, bcp_jet_model::energy_text(old_frame[1]),
          old_frame[0][35:12], bcp_jet_model::energy_text(new_frame[1]), new_frame[0][35:12],
          new_info.rows_with_towers);
      // after a skipped target every link restarts, so the token crossing is zeroed throughout
      if (n && !token_has_towers) continue;
      if (!distinct || new_info.rows_with_towers != 16)
        bcp_error($sformatf(
                  "%s crossing: ET, Ex, Ey and multiplicities do not all differ between the tables",
                  n ? "token" : "previous"
                  ));
      else commit_pairs++;
    end
  endtask

  task energy_commit();
    start(60);
    program_loose(80);
    write_table_set(0);
    commit();
    env.links.towers.mode = TOWERS_RANDOM;
    env.links.towers.occupancy_per_mille = 800;
    env.links.towers.max_value = 300;
    settle(6);
    for (int n = 1; n <= 4; n++) begin
      write_table_set(n % 4);
      if (n == 1) for (int k = 0; k < 16; k++) set_thresholds(k, 10 + k % 8, 40, 1023, 1023, 1023);
      commit();
      check_commit_pair();
      settle(4);
    end

    // a target skipped by a timing resync: the token rides the first crossing released after it
    begin
      int unsigned target;
      write_table_set(1);
      target = bcp_bunch_add(env.timing.last_bunch, 6);
      write(18'h00020, target);
      write(18'h00024, 1);
      while (env.timing.source_bunch != bcp_bunch_add(target, -1)) env.wait_cycles(1);
      env.timing.shift_schedule(25, 2);
      while (env.timing.last_bunch != target) env.wait_cycles(1);
      write(18'h00008, 1);
      while (env.rt_model.commit_pending) env.wait_cycles(1);
      env.wait_cycles(4);
      check_commit_status();
      check_commit_pair(0);
      foreach (env.jet_scoreboard.compared_log[i])
      if (env.jet_scoreboard.compared_log[i].token && env.jet_scoreboard.compared_log[i].released.bunch == target)
        bcp_error($sformatf("the target bunch %0d was released with the token, not skipped", target
                  ));
      settle(4);
    end
    if (commit_pairs != 9)
      bcp_error($sformatf("%0d of 9 crossings around a commit told the tables apart", commit_pairs
                ));
  endtask

  // a write presented so that its handshake lands in cycle when; the response is not judged here
  task present_at(bit [17:0] addr, bit [31:0] data, longint unsigned when, output bcp_axil_txn txn,
                  output bit landed);
    bcp_axil_txn sent;
    if (handshake_delay < 0) measure_handshake();
    txn = null;
    landed = 0;
    if (env.cycle + 1 + handshake_delay > when) begin
      bcp_error($sformatf(
                "testbench: handshake planned for cycle %0d, already cycle %0d", when, env.cycle));
      return;
    end
    env.wait_until(when - handshake_delay - 1);
    sent = env.axil.write_nb(addr, data);
    wait (sent.done);
    txn = sent;
    landed = sent.accept_cycle == when;
  endtask

  // CANCEL with its handshake in every cycle from twelve before to twelve after the target's phase
  // 0: up to phase 5 the commit goes away, from the record in phase 6 CANCEL is refused and the
  // commit proceeds
  task commit_cancel();
    int unsigned cancelled = 0, refused = 0;
    start(100);
    program_loose(80);
    write_table_set(0);
    commit();
    env.links.towers.mode = TOWERS_RANDOM;
    env.links.towers.occupancy_per_mille = 700;
    env.links.towers.max_value = 300;
    settle(4);
    for (int offset = -12; offset <= 12; offset++) begin
      bcp_axil_txn txn;
      bcp_nominal  last;
      int unsigned target, done_before;
      longint unsigned target_p0;
      bit [31:0] status;
      bit [1:0] resp;
      bit landed;

      write_table_set((offset + 13) % 2);
      write(bcp_weight_cos_addr(offset + 12 < 16 ? offset + 12 : offset - 4), 16 * offset + 7);
      done_before = env.rt_model.commits_done;
      target = bcp_bunch_add(env.timing.last_bunch, 5);
      write(18'h00020, target);
      env.axil.write(18'h00024, 1, resp);
      if (resp != 2'b00) begin
        bcp_error($sformatf("ARM for bunch %0d refused", target));
        continue;
      end
      last = env.timing.nominal_q[env.timing.nominal_q.size()-1];
      target_p0 = last.p0_cycle + 10 * ((target + 3564 - last.bunch) % 3564);
      present_at(18'h00024, 2, target_p0 + longint'(offset), txn, landed);
      if (!landed) begin
        bcp_error($sformatf(
                  "CANCEL planned for P0(T) %0d landed in cycle %0d, P0(T) %0d",
                  offset,
                  txn.accept_cycle,
                  target_p0
                  ));
      end
      while (env.rt_model.commit_pending) env.wait_cycles(1);
      env.wait_cycles(4);
      read(18'h00028, status);
      $display("CANCEL at P0(T) %0d: resp %0d, commits completed %0d to %0d", offset, txn.resp,
               done_before, status[15:8]);
      if (offset <= 5) begin
        if (txn.resp != 2'b00 || env.rt_model.commits_done != done_before || status[15:8] != done_before)
          bcp_error($sformatf(
                    "CANCEL at P0(T) %0d: resp %0d, %0d commits completed, expected OKAY and none",
                    offset,
                    txn.resp,
                    status[15:8] - done_before
                    ));
        else cancelled++;
      end else begin
        if (txn.resp != 2'b10 || status[15:8] != (done_before + 1) % 256 || env.target_p0 != target_p0)
          bcp_error($sformatf(
                    "CANCEL at P0(T) %0d: resp %0d, %0d commits completed, target at %0d, expected SLVERR and the commit at %0d",
                    offset,
                    txn.resp,
                    status[15:8] - done_before,
                    env.target_p0,
                    target_p0
                    ));
        else refused++;
      end
      check_commit_status();
      settle(3);
    end
    if (cancelled != 18 || refused != 7)
      bcp_error($sformatf(
                "%0d CANCELs removed their commit and %0d were refused, planned 18 and 7",
                cancelled,
                refused
                ));
  endtask

  // register reads with their expected value; the environment checks every known read as well
  task expect_read(bit [17:0] addr, bit [31:0] expected, bit [1:0] expected_resp = 2'b00);
    bit [31:0] data;
    bit [ 1:0] resp;
    env.axil.read(addr, data, resp);
    reads_checked++;
    if (resp != expected_resp || (resp == 2'b00 && data != expected))
      bcp_error($sformatf(
                "read 0x%05h: %08h resp %0d, expected %08h resp %0d",
                addr,
                data,
                resp,
                expected,
                expected_resp
                ));
  endtask

  task expect_write(bit [17:0] addr, bit [31:0] data, bit [1:0] expected_resp);
    bit [1:0] resp;
    env.axil.write(addr, data, resp);
    writes_checked++;
    if (resp != expected_resp)
      bcp_error($sformatf(
                "write 0x%05h = %08h: resp %0d, expected %0d", addr, data, resp, expected_resp));
  endtask

  task jet_registers();
    bit [17:0] unlisted[$] = '{
        18'h0C064,
        18'h0C07C,
        18'h0C0E4,
        18'h0C3E4,
        18'h0C3FC,
        18'h0C404,
        18'h0C408,
        18'h0C800,
        18'h0D000,
        18'h0DFFC,
        18'h0E064,
        18'h0E0FC,
        18'h0E180,
        18'h0E1FC,
        18'h0E200,
        18'h0F000,
        18'h0FFFC
    };
    bit [31:0] refused_slices[5] = '{6, 7, 8, 32'h100, 32'h8000_0002};
    bit [17:0] pending_addr[6] = '{
        bcp_jet_thr_addr(2, 5),
        18'h0C400,
        bcp_noise_cut_addr(7),
        bcp_weight_cos_addr(3),
        bcp_weight_sin_addr(12),
        18'h0A014
    };
    bcp_axil_txn first_write, first_read;
    int unsigned refused_pending = 0;
    bit [31:0] data;
    start(0);

    // reset values
    expect_read(18'h00004, BCP_VERSION_VALUE);
    expect_read(18'h0A010, 32'h00110000);
    expect_read(18'h0A014, 0);
    expect_read(18'h0C400, 0);
    for (int j = 0; j < 8; j++)
      for (int b = 0; b < 25; b++) expect_read(bcp_jet_thr_addr(j, b), 32'h7FFF);
    for (int b = 0; b < 25; b++) expect_read(bcp_noise_cut_addr(b), 0);
    for (int p = 0; p < 16; p++) begin
      expect_read(bcp_weight_cos_addr(p), 0);
      expect_read(bcp_weight_sin_addr(p), 0);
    end

    // read back, with the bits outside the fields ignored
    expect_write(bcp_jet_thr_addr(3, 24), 32'hFFFF_8123, 2'b00);
    expect_read(bcp_jet_thr_addr(3, 24), 32'h0000_0123);
    expect_write(bcp_jet_thr_addr(7, 0), 32'h0001_7FFE, 2'b00);
    expect_read(bcp_jet_thr_addr(7, 0), 32'h0000_7FFE);
    expect_write(18'h0C400, 32'hFFFF_FF5A, 2'b00);
    expect_read(18'h0C400, 32'h0000_005A);
    expect_write(bcp_noise_cut_addr(24), 32'hFFFF_FFFF, 2'b00);
    expect_read(bcp_noise_cut_addr(24), 32'h03FF_03FF);
    expect_write(bcp_noise_cut_addr(0), 32'hFC01_FC01, 2'b00);
    expect_read(bcp_noise_cut_addr(0), 32'h0001_0001);
    expect_write(bcp_weight_cos_addr(15), 32'hFFFF_F800, 2'b00);
    expect_read(bcp_weight_cos_addr(15), 32'h0000_0800);
    expect_write(bcp_weight_sin_addr(0), 32'h1234_57FF, 2'b00);
    expect_read(bcp_weight_sin_addr(0), 32'h0000_07FF);
    for (int n = 0; n < 40; n++) begin
      bit [17:0] addr;
      case ($urandom_range(
          3
      ))
        0: addr = bcp_jet_thr_addr($urandom_range(7), $urandom_range(24));
        1: addr = bcp_noise_cut_addr($urandom_range(24));
        2: addr = bcp_weight_cos_addr($urandom_range(15));
        default: addr = bcp_weight_sin_addr($urandom_range(15));
      endcase
      expect_write(addr, $urandom(), 2'b00);
      read(addr, data);
    end

    // JET_SLICES takes 0 to 5 only, and PIPE_STATUS is read-only
    for (int n = 0; n <= 5; n++) begin
      expect_write(18'h0A014, n, 2'b00);
      expect_read(18'h0A014, n);
    end
    foreach (refused_slices[i]) expect_write(18'h0A014, refused_slices[i], 2'b10);
    expect_read(18'h0A014, 5);
    expect_write(18'h0A010, 32'h0011_0000, 2'b10);
    expect_read(18'h0A010, 32'h0011_0000);

    // unlisted offsets of both regions
    foreach (unlisted[i]) begin
      expect_read(unlisted[i], 0, 2'b10);
      expect_write(unlisted[i], 32'h0000_0001, 2'b10);
    end
    if (env.unlisted_checked != 2 * unlisted.size())
      bcp_error($sformatf("testbench: %0d unlisted accesses checked", env.unlisted_checked));

    // refused while a commit is pending, and the shadow unchanged
    settle(4);
    write(18'h00020, bcp_bunch_add(env.timing.last_bunch, 300));
    write(18'h00024, 1);
    foreach (pending_addr[i]) begin
      bit [31:0] old_value;
      read(pending_addr[i], old_value);
      expect_write(pending_addr[i], ~old_value & 32'h0000_0003, 2'b10);
      expect_read(pending_addr[i], old_value);
      refused_pending++;
    end
    write(18'h00024, 2);
    expect_write(18'h0A014, 2, 2'b00);
    expect_write(bcp_jet_thr_addr(2, 5), 77, 2'b00);
    expect_read(bcp_jet_thr_addr(2, 5), 77);

    // a write and a read presented in the first cycle after reset
    env.hard_reset(6);
    wait (env.in_reset);
    while (env.reset_cycles > 0) @(env.cycle_done);
    first_write = env.axil.write_nb(bcp_jet_thr_addr(5, 9), 32'h0000_1234);
    first_read  = env.axil.read_nb(bcp_noise_cut_addr(11));
    wait (first_write.done && first_read.done);
    $display(
        "first cycle after reset %0d: write presented in %0d, handshake %0d; read presented in %0d, handshake %0d",
        env.reset_release_cycle, first_write.start_cycle, first_write.accept_cycle,
        first_read.start_cycle, first_read.accept_cycle);
    if (first_write.start_cycle != env.reset_release_cycle || first_read.start_cycle != env.reset_release_cycle)
      bcp_error("testbench: the accesses were not presented in the first cycle after reset");
    if (first_write.resp != 2'b00)
      bcp_error($sformatf("write in the first cycle after reset: resp %0d", first_write.resp));
    if (first_read.resp != 2'b00 || first_read.data != 0)
      bcp_error($sformatf(
                "read in the first cycle after reset: %08h resp %0d, expected 0 OKAY",
                first_read.data,
                first_read.resp
                ));
    expect_read(bcp_jet_thr_addr(5, 9), 32'h0000_1234);
    expect_read(bcp_jet_thr_addr(2, 5), 32'h7FFF);
    expect_read(18'h0A014, 0);
    expect_read(18'h0A010, 32'h0011_0000);
    if (refused_pending != 6) bcp_error("testbench: pending refusals not all tried");
    $display("%0d reads and %0d writes checked", reads_checked, writes_checked);
  endtask

  // reset inside a jet frame, at a word that moves from run to run, and inside a crossing
  task jet_reset();
    int words[3] = '{1, 5, 9};
    int unsigned mid_frame = 0;
    start(20);
    foreach (words[n]) begin
      int unsigned checked;
      program_loose(40);
      set_jet_thresholds(200, 100);
      set_trig_weights(1000);
      commit();
      env.links.towers.mode = TOWERS_CLUSTERED;
      env.links.towers.clusters = 12;
      settle(6);
      while (env.jet_monitor.words_in_frame() != words[n]) env.wait_cycles(1);
      if (env.vif.m_jet_valid === 1'b1) mid_frame++;
      env.hard_reset(3 + n);
      wait (env.in_reset);
      wait (!env.in_reset);
      checked = env.jet_scoreboard.checked;
      program_loose(40);
      set_jet_thresholds(200, 100);
      commit();
      settle(10);
      if (env.jet_scoreboard.checked < checked + 10)
        bcp_error($sformatf(
                  "reset at jet word %0d: %0d jet frames after it",
                  words[n],
                  env.jet_scoreboard.checked - checked
                  ));
    end

    // in phase 3 of a crossing whose frames are under way
    begin
      longint unsigned p0;
      int unsigned checked;
      next_planned(p0);
      env.wait_until(p0 + 2);
      env.hard_reset(4);
      wait (!env.in_reset);
      checked = env.jet_scoreboard.checked;
      settle(20);
      if (env.jet_scoreboard.checked < checked + 8)
        bcp_error(
            $sformatf(
            "reset in mid-crossing: %0d jet frames after it", env.jet_scoreboard.checked - checked
            ));
    end
    if (mid_frame != 3) bcp_error($sformatf("%0d of 3 resets began inside a jet frame", mid_frame));
  endtask

  // random tables for jets and energy sums with the cluster tables, on random images with many
  // objects and jets
  task program_random_jets();
    bit used[25];
    foreach (env.rt_model.shadow.col_bin[c]) used[env.rt_model.shadow.col_bin[c]] = 1;
    for (int b = 0; b < 25; b++)
      if (used[b]) begin
        for (int j = 0; j < 8; j++)
        set_jet_thr(j, b, $urandom_range(99) < 70 ? $urandom_range(1500) : $urandom_range(32767));
        set_noise(b, $urandom_range(99) < 50 ? 0 : $urandom_range(40), $urandom_range(99
                  ) < 50 ? 0 : $urandom_range(40));
      end
    set_jet_size($urandom());
    for (int p = 0; p < 16; p++)
      set_weight(p, $urandom_range(4095) - 2048, $urandom_range(4095) - 2048);
  endtask

  task jet_random();
    int crossings = 600;
    void'($value$plusargs("crossings=%d", crossings));
    start(crossings / 2);
    program_random();
    program_random_jets();
    commit();
    for (int phase = 0; phase < 4; phase++) begin
      case (phase)
        0: begin
          env.links.towers.mode = TOWERS_CLUSTERED;
          env.links.towers.clusters = 24;
        end
        1: env.links.towers.mode = TOWERS_RANDOM;
        2: env.links.towers.mode = TOWERS_SATURATED;
        default: env.links.towers.mode = TOWERS_PLATEAU;
      endcase
      env.links.towers.occupancy_per_mille = $urandom_range(600, 150);
      env.links.towers.max_value = $urandom_range(500, 30);
      env.timing.accept_per_mille = 100;
      env.timing.min_accept_spacing = 4;
      if (phase == 3) faults(crossings / 4, 15);
      else settle(crossings / 4);
      if (phase == 1) begin
        program_random();
        program_random_jets();
        for (int k = 0; k < 14; k++) write(bcp_mask_addr(k), $urandom() & $urandom() & $urandom());
        set_latency($urandom_range(70, 30));
        commit();
      end
    end
    begin
      int unsigned object_overflow = 0;
      foreach (env.rt_scoreboard.seen_log[i])
      object_overflow += env.rt_scoreboard.seen_log[i].words[9][32];
      $display("result frames with more than eight objects: %0d", object_overflow);
      if (object_overflow == 0) bcp_error("no result frame with more than eight objects");
    end
    require("overflow");
    require("eight_or_more");
    require("link_error");
    require("partial_hits");
    require("reported_saturated");
  endtask
endclass
