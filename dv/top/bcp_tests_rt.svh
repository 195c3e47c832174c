class bcp_tests_rt;
  bcp_env env;

  function new(bcp_env env);
    this.env = env;
  endfunction

  // register access

  task write(bit [17:0] addr, bit [31:0] data, bit expect_ok = 1);
    bit [1:0] resp;
    env.axil.write(addr, data, resp);
    if (expect_ok && resp != 2'b00)
      bcp_error($sformatf("write 0x%05h = %08h: resp %0d, expected OKAY", addr, data, resp));
  endtask

  task read(bit [17:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    env.axil.read(addr, data, resp);
    if (resp != 2'b00) bcp_error($sformatf("read 0x%05h: resp %0d", addr, resp));
  endtask

  task set_thresholds(int set, int bin, int cluster, int em_iso, int had_iso, int had_core);
    write(bcp_thr_a_addr(set, bin), {6'd0, em_iso[9:0], 4'd0, cluster[11:0]});
    write(bcp_thr_b_addr(set, bin), {6'd0, had_core[9:0], 6'd0, had_iso[9:0]});
  endtask

  // commit the shadow tables at a crossing a few ahead and wait until it completes
  task commit(int ahead = 4);
    int unsigned target = bcp_bunch_add(env.timing.last_bunch, ahead);
    longint unsigned start = env.cycle;
    bit [1:0] resp;
    write(18'h00020, target);
    env.axil.write(18'h00024, 1, resp);
    if (resp != 2'b00) begin
      bcp_error($sformatf("ARM for bunch %0d refused at bunch %0d", target, env.timing.last_bunch));
      return;
    end
    if (env.rt_scoreboard.trace)
      $display(
          "commit: bunch %0d armed in cycle %0d at bunch %0d, latency %0d to %0d",
          target,
          env.cycle,
          env.timing.last_bunch,
          env.rt_model.active.latency,
          env.rt_model.shadow.latency
      );
    while (env.rt_model.commit_pending && env.cycle < start + 10 * (ahead + 50)) env.wait_cycles(1);
    if (env.rt_model.commit_pending) bcp_error("commit did not complete in the model");
    env.wait_cycles(4);
    check_commit_status();
  endtask

  task check_commit_status();
    bit [31:0] status, version, align;
    read(18'h00028, status);
    read(18'h05100, version);
    if (status[1:0] != 0 || status[15:8] != env.rt_model.commits_done) begin
      longint unsigned model_done = env.rt_model.commit_done_cycle;
      bcp_error($sformatf(
                "COMMIT_STATUS %08h, expected %0d commits done and none pending",
                status,
                env.rt_model.commits_done
                ));
      for (int n = 0; n < 400 && status[1]; n++) begin
        env.wait_cycles(10);
        read(18'h00028, status);
      end
      $display(
          "triage: commit pending until about cycle %0d, word 9 of the token frame left at %0d",
          env.cycle, model_done);
    end
    read(18'h02008, align);
    if (align[7:0] != env.rt_model.active.latency || align[14:8] != env.rt_model.active.skew_limit)
      bcp_error($sformatf(
                "ALIGN_STATUS %08h, expected latency %0d and skew limit %0d active",
                align,
                env.rt_model.active.latency,
                env.rt_model.active.skew_limit
                ));
    if (version[7:0] != env.rt_model.map_version)
      bcp_error($sformatf("MAP_VERSION %0d, expected %0d", version[7:0], env.rt_model.map_version));
  endtask

  // every set passes on a modest cluster and no isolation cut
  task program_loose(int cluster = 20);
    for (int k = 0; k < 16; k++)
      for (int c = 0; c < 8; c++) set_thresholds(k, c, cluster + 5 * k, 1023, 1023, 1023);
  endtask

  // column bins are random, or consecutive from first_bin so that a few runs together use every bin
  task program_random(int first_bin = -1);
    bit [15:0] mode = $urandom() & 16'hFF00;
    bit [4:0] column_bins[8];
    bit used[25];
    foreach (column_bins[c]) begin
      column_bins[c] = first_bin < 0 ? $urandom_range(24) : (first_bin + c) % 25;
      used[column_bins[c]] = 1;
      write(bcp_col_bin_addr(c), column_bins[c]);
    end
    write(18'h09000, mode);
    for (int b = 0; b < 25; b++)
      if (used[b])
        for (int k = 0; k < 16; k++)
          set_thresholds(k, b, $urandom_range(300, 5), $urandom_range(99
                         ) < 50 ? 1023 : $urandom_range(1023, 20), $urandom_range(99
                         ) < 50 ? 1023 : $urandom_range(1023, 20), $urandom_range(99
                         ) < 50 ? 1023 : $urandom_range(1023, 5));
  endtask

  // swap the positions of random slot pairs and disable a few slots, never feeding a position twice
  task program_random_map(int swaps = 20);
    bcp_tables t = env.rt_model.shadow;
    bit enable[576];
    int pos[576];
    for (int n = 0; n < swaps; n++) begin
      int a = $urandom_range(575);
      int b = $urandom_range(575);
      int pa = t.slot_pos[a];
      int pb = t.slot_pos[b];
      if (a == b || !t.slot_enable[a] || !t.slot_enable[b]) continue;
      write(bcp_slot_addr(a), 0);
      write(bcp_slot_addr(b), bcp_slot_value(1, (pa % 209) / 11, pa % 11, pa / 209));
      write(bcp_slot_addr(a), bcp_slot_value(1, (pb % 209) / 11, pb % 11, pb / 209));
    end
    for (int n = 0; n < 4; n++) begin
      int a = $urandom_range(575);
      int b = 418 + $urandom_range(157);
      int pa = t.slot_pos[a];
      if (!t.slot_enable[a] || t.slot_enable[b]) continue;
      write(bcp_slot_addr(a), 0);
      if (n % 2) write(bcp_slot_addr(b), bcp_slot_value(1, (pa % 209) / 11, pa % 11, pa / 209));
    end
    enable = t.slot_enable;
    pos = t.slot_pos;
    env.links.towers.set_map(enable, pos);
  endtask

  task set_latency(int latency);
    write(18'h02000, latency);
  endtask

  task start(int unsigned min_frames);
    env.min_frames = min_frames;
    env.start();
  endtask

  task settle(int crossings = 8);
    env.wait_crossings(crossings);
  endtask

  task run(string name);
    case (name)
      "rt_one_crossing": one_crossing();
      "rt_random", "rt_random_init": random_traffic();
      "rt_latency": latency();
      "rt_plateau": plateau();
      "rt_saturation": saturation();
      "rt_crc_error": crc_error();
      "rt_repeat_header": repeat_header();
      "rt_latency_commit": latency_commit();
      "rt_strobe": strobe();
      "rt_commit_edge": commit_edge();
      "rt_skipped_target": skipped_target();
      "rt_map_commit": map_commit();
      "rt_overflow": overflow();
      "rt_reset": reset_in_traffic();
      "rt_registers": registers();
      "rt_link_faults": link_faults();
      "rt_skew_limit": skew_limit();
      "rt_resync": resync();
      "rt_bcr_orbit": bcr_orbit();
      "rt_bcr_commit": bcr_commit();
      "rt_bcr_latency": bcr_latency();
      "rt_link_resync_mid": link_resync_mid();
      "rt_resync_edge": resync_edge();
      default: bcp_error($sformatf("unknown test %s", name));
    endcase
  endtask

  task one_crossing();
    start(6);
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    env.links.towers.set_tower(0, 6, 4, 40);
    env.links.towers.set_tower(0, 7, 4, 25);
    env.links.towers.set_tower(1, 6, 4, 3);
    program_loose();
    commit();
    settle(10);
  endtask

  task random_traffic();
    int crossings = 600;
    int base, top;
    int first_bin = -1;
    void'($value$plusargs("crossings=%d", crossings));
    void'($value$plusargs("bin_start=%d", first_bin));
    start(crossings / 2);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_random(first_bin);
    base = $urandom_range(20);
    top  = base + $urandom_range(44);
    set_latency(top + 3 + 6);
    commit();
    for (int link = 0; link < 12; link++) begin
      int s = $urandom_range(top, base);
      env.links.set_skew(link, s, s + $urandom_range(4), $urandom_range(99) < 50 ? 30 : 0);
    end
    for (int phase = 0; phase < 4; phase++) begin
      env.links.towers.mode = phase % 2 ? TOWERS_RANDOM : TOWERS_CLUSTERED;
      if (phase == 2) env.links.towers.mode = TOWERS_SATURATED;
      env.links.towers.max_value = $urandom_range(400, 30);
      env.timing.accept_per_mille = 100;
      env.timing.min_accept_spacing = 4;
      if (phase == 3) faults(crossings / 4, 15);
      else settle(crossings / 4);
      if (phase == 1) begin
        program_random();
        for (int k = 0; k < 14; k++) write(bcp_mask_addr(k), $urandom() & $urandom() & $urandom());
        program_random_map();
        set_latency($urandom_range(top + 20, top + 7));
        commit();
      end
    end
  endtask

  // one fault on a random link about every spacing crossings
  task faults(int crossings, int spacing);
    for (int n = 0; n < crossings / spacing; n++) begin
      int link = $urandom_range(11);
      case ($urandom_range(
          6
      ))
        0: env.links.inject(link, FAULT_CRC, $urandom_range(31));
        1: env.links.inject(link, FAULT_HEADER_CORRUPT, $urandom_range(4095, 1));
        2: env.links.inject(link, FAULT_WRONG_BUNCH, $urandom_range(50, 1));
        3: env.links.inject(link, FAULT_SOF_MISPLACED, $urandom_range(9, 1));
        4: env.links.inject(link, FAULT_SOF_MISSING);
        5: env.links.inject(link, FAULT_STOP, $urandom_range(3, 1));
        default: env.links.inject(link, FAULT_REPEAT_HEADER);
      endcase
      settle(spacing);
    end
  endtask

  task latency();
    int patterns[5][12];
    start(40);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    commit();
    for (int n = 0; n < 5; n++) begin
      int latest = 0;
      for (int link = 0; link < 12; link++) begin
        case (n)
          0: patterns[n][link] = 5;
          1: patterns[n][link] = 64;
          2: patterns[n][link] = link * 5;
          3: patterns[n][link] = link == 7 ? 40 : $urandom_range(30);
          default: patterns[n][link] = $urandom_range(64);
        endcase
        if (patterns[n][link] > latest) latest = patterns[n][link];
      end
      for (int link = 0; link < 12; link++) env.links.set_skew(link, patterns[n][link]);
      set_latency(latest + 3 < 8 ? 8 : latest + 3);
      commit();
      settle(6);
      env.rt_scoreboard.latency_min = 1 << 30;
      env.rt_scoreboard.latency_max = -1;
      env.rt_scoreboard.latency_samples = 0;
      settle(12);
      if (env.rt_scoreboard.latency_samples < 10)
        bcp_error($sformatf(
                  "skew pattern %0d: only %0d crossings with every link released intact",
                  n,
                  env.rt_scoreboard.latency_samples
                  ));
      $display("skew pattern %0d (latest link %0d, latency %0d): word 8 to word 0 %0d..%0d cycles",
               n, latest, latest + 3, env.rt_scoreboard.latency_min, env.rt_scoreboard.latency_max);
      if (env.rt_scoreboard.latency_min != BCP_WORD0_AFTER_WORD8 ||
          env.rt_scoreboard.latency_max != BCP_WORD0_AFTER_WORD8)
        bcp_error($sformatf(
                  "skew pattern %0d: word 8 to word 0 %0d..%0d cycles, specified %0d",
                  n,
                  env.rt_scoreboard.latency_min,
                  env.rt_scoreboard.latency_max,
                  BCP_WORD0_AFTER_WORD8
                  ));
    end
  endtask

  task plateau();
    start(30);
    program_loose(60);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    env.links.towers.set_tower(0, 6, 4, 50);
    env.links.towers.set_tower(0, 5, 5, 50);
    env.links.towers.set_tower(0, 7, 3, 50);
    settle(10);
    env.links.towers.clear_image();
    env.links.towers.add_block(0, 2, 2, 4, 4, 30);
    env.links.towers.add_block(1, 12, 5, 5, 3, 40);
    env.links.towers.add_block(0, 9, 0, 3, 11, 20);
    settle(10);
    env.links.towers.mode = TOWERS_PLATEAU;
    settle(40);
  endtask

  task saturation();
    start(30);
    program_loose(3000);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    env.links.towers.set_tower(0, 6, 4, 1023);
    env.links.towers.set_tower(1, 12, 2, 1023);
    env.links.towers.set_tower(0, 14, 7, 1023);
    env.links.towers.set_tower(0, 15, 8, 200);
    settle(10);
    env.links.towers.mode = TOWERS_SATURATED;
    env.links.towers.saturated_per_mille = 10;
    settle(30);
  endtask

  task crc_error();
    int unsigned first_fault, second_fault;
    start(30);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    for (int link = 0; link < 12; link++) env.links.set_skew(link, link == 9 ? 30 : 4);
    set_latency(36);
    commit();
    settle(10);
    env.links.inject(9, FAULT_HEADER_CORRUPT);
    first_fault = bcp_bunch_add(env.timing.source_bunch, 1);
    settle(12);
    env.links.inject(9, FAULT_CRC, 3);
    second_fault = bcp_bunch_add(env.timing.source_bunch, 1);
    settle(20);
    check_zeroed(9, first_fault - 5, second_fault + 8, 0, first_fault, second_fault);
  endtask

  // the zeroed-link bit of one link in the result frames the design sent for a range of bunches
  function void check_zeroed(int link, int unsigned from_bunch, int unsigned to_bunch, bit zeroed,
                             int unsigned except_a = 5000, int unsigned except_b = 5000);
    int seen = 0;
    foreach (env.rt_scoreboard.seen_log[i]) begin
      bcp_result_frame f = env.rt_scoreboard.seen_log[i];
      int unsigned bunch = f.words[0][11:0];
      bit expected = (bunch == except_a || bunch == except_b) ? !zeroed : zeroed;
      if (bunch < from_bunch || bunch > to_bunch) continue;
      seen++;
      if (f.words[9][33+link] != expected)
        bcp_error($sformatf(
                  "result frame of bunch %0d: link %0d zeroed %0d, expected %0d",
                  bunch,
                  link,
                  f.words[9][33+link],
                  expected
                  ));
    end
    if (seen < to_bunch - from_bunch + 1)
      bcp_error($sformatf(
                "only %0d result frames for bunches %0d to %0d", seen, from_bunch, to_bunch));
  endfunction

  // no commit first, so bunch 100 comes early: the link then sends headers 100, 100, 101, 102, 103
  task repeat_header();
    start(30);
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.links.set_skew(3, 10);
    while (env.timing.source_bunch < 100) env.wait_cycles(1);
    env.links.inject(3, FAULT_REPEAT_HEADER);
    settle(40);
    check_zeroed(3, 101, 104, 1);
    check_zeroed(3, 110, 125, 0);
  endtask

  task latency_commit();
    int unsigned skipped_before;
    start(60);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    for (int link = 0; link < 12; link++) env.links.set_skew(link, 2 * link);
    set_latency(60);
    commit();
    settle(8);
    for (int step = 0; step < 4; step++) begin
      int next = step == 0 ? 35 : step == 1 ? 70 : step == 2 ? 31 : 45;
      int previous = env.rt_model.active.latency;
      skipped_before = env.rt_model.skipped_count;
      set_latency(next);
      commit();
      settle(10);
      if (next < previous && env.rt_model.skipped_count - skipped_before != (previous - next + 9) / 10)
        bcp_error($sformatf(
                  "model: latency %0d to %0d skipped %0d crossings",
                  previous,
                  next,
                  env.rt_model.skipped_count - skipped_before
                  ));
    end
  endtask

  task strobe();
    bit [31:0] errors;
    start(40);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    commit();
    write(18'h00018, 0);
    settle(2);
    for (int offset = -4; offset <= 5; offset++) begin
      if (offset == 0) continue;
      env.timing.request_accept();
      if (offset == -3 || offset == 4) env.timing.request_ecr();
      env.timing.next_strobe_offset(offset);
      settle(3);
    end
    env.timing.next_strobe_missing();
    settle(4);
    // stray strobes without bits between the real ones
    env.timing.random_strobe_per_mille = 20;
    settle(20);
    env.timing.random_strobe_per_mille = 0;
    settle(2);
    read(18'h00018, errors);
    if (errors[15:0] != env.timing.timing_errors)
      bcp_error($sformatf("TIMING_ERRORS %0d, expected %0d", errors[15:0], env.timing.timing_errors
                ));
    settle(10);
  endtask

  task commit_edge();
    bcp_axil_txn txns[$];
    bit [31:0] status;
    start(60);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    commit();
    settle(4);
    // tighten set 0 at the commit; a second ARM and a late CANCEL are refused, and shadow writes
    // keep coming every cycle until well after the commit completes
    set_thresholds(0, 0, 100, 1023, 1023, 1023);
    write(18'h00020, bcp_bunch_add(env.timing.last_bunch, 8));
    write(18'h00024, 1);
    write(18'h00024, 1, 0);
    while (env.rt_model.commit_armed) env.wait_cycles(1);
    write(18'h00024, 2, 0);
    for (int i = 0; i < 120; i++)
      txns.push_back(env.axil.write_nb(bcp_thr_a_addr(1, 3), 32'h03FF0000 | (50 + i)));
    foreach (txns[i]) wait (txns[i].done);
    settle(4);
    // arm too late for this orbit: the target is a whole orbit away
    set_latency(60);
    commit();
    settle(4);
    while (env.timing.last_bunch != 1000) env.wait_cycles(1);
    // readout settings change with the same commit, so a split between them shows in the events
    set_thresholds(2, 0, 10, 1023, 1023, 1023);
    write(18'h0A00C, 3);
    write(18'h00020, 997);
    write(18'h00024, 1);
    env.timing.min_accept_spacing = 2;
    env.timing.request_accept(6);
    settle(15);
    read(18'h00028, status);
    if (status[1:0] != 2'b11)
      bcp_error($sformatf(
                "COMMIT_STATUS %08h: the commit for bunch 997 should still be armed", status));
    write(18'h00024, 2);
    settle(12);
  endtask

  task skipped_target();
    int unsigned target;
    bit [31:0] status;
    start(30);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    commit();
    settle(4);
    set_thresholds(0, 0, 200, 1023, 1023, 1023);
    target = bcp_bunch_add(env.timing.last_bunch, 6);
    write(18'h00020, target);
    write(18'h00024, 1);
    while (env.timing.source_bunch != bcp_bunch_add(target, -1)) env.wait_cycles(1);
    env.timing.shift_schedule(25, 2);
    while (env.timing.last_bunch != target) env.wait_cycles(1);
    write(18'h00008, 1);
    settle(30);
    if (env.rt_model.commit_pending) bcp_error("model: commit still pending after the resync");
    read(18'h00028, status);
    if (status[1:0] != 0 || status[15:8] != env.rt_model.commits_done)
      bcp_error($sformatf(
                "COMMIT_STATUS %08h, expected %0d commits done and none pending",
                status,
                env.rt_model.commits_done
                ));
  endtask

  task map_commit();
    start(30);
    program_loose(30);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    env.links.towers.set_tower(0, 6, 4, 80);
    env.links.towers.set_tower(0, 12, 6, 90);
    env.links.towers.set_tower(1, 3, 2, 70);
    settle(8);
    write(bcp_slot_addr(6 * 11 + 4), 0);
    write(bcp_slot_addr(209 + 3 * 11 + 2), 0);
    write(bcp_slot_addr(500), bcp_slot_value(1, 6, 4, 0), 0);
    commit();
    settle(8);
  endtask

  task overflow();
    start(20);
    program_loose(20);
    commit();
    env.links.towers.mode = TOWERS_IMAGE;
    env.links.towers.clear_image();
    for (int i = 0; i < 4; i++)
      for (int j = 0; j < 3; j++)
        env.links.towers.set_tower(0, 1 + 4 * i, 1 + 3 * j, i == 2 && j == 1 ? 90 : 60);
    settle(12);
  endtask

  task reset_in_traffic();
    bcp_axil_txn txn;
    bit [31:0] data;
    start(20);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(30);
    commit();
    settle(10);
    env.wait_cycles(3);
    env.hard_reset(6);
    wait (env.in_reset);
    txn = env.axil.write_nb(18'h0003C, 32'h5A5A1234);
    wait (txn.done);
    if (txn.resp != 0) bcp_error("SCRATCH write presented at the end of reset refused or lost");
    $display(
        "register write presented from reset on: handshake in cycle %0d, first cycle after reset %0d",
        txn.accept_cycle, env.reset_release_cycle);
    read(18'h0003C, data);
    program_loose(30);
    commit();
    settle(15);
  endtask

  // error summary from the model's counters: a bit is set when its counters moved since the last clear
  function bit [31:0] expected_error_status(int unsigned base[12][7], int unsigned timing_base);
    bit [31:0] status = 0;
    status[0] = env.timing.timing_errors != timing_base;
    for (int link = 0; link < 12; link++) begin
      bcp_link_state ls = env.rt_model.links[link];
      bit rx = ls.crc_errors != base[link][0] || ls.bcn_errors != base[link][1] || ls.lock_losses != base[link][2];
      bit align = ls.tag_errors != base[link][3] || ls.underflows != base[link][4] || ls.overflows != base[link][5] ||
          ls.aborts != base[link][6];
      status[1] |= rx;
      status[2] |= align;
      status[16+link] = rx || align;
    end
    return status;
  endfunction

  task check_error_status();
    int unsigned zero[12][7];
    int unsigned now [12][7];
    bit [31:0] data, expected;
    foreach (zero[i, j]) zero[i][j] = 0;
    expected = expected_error_status(zero, 0);
    read(18'h0002C, data);
    if ((data & 32'h0FFF0007) != expected)
      bcp_error($sformatf("ERROR_STATUS %08h, expected %08h in bits 27:16 and 2:0", data, expected
                ));
    write(18'h00030, 32'h0FFF0007);
    env.wait_cycles(4);
    if (env.vif.irq !== (expected != 0))
      bcp_error($sformatf("irq %b with ERROR_STATUS %08h enabled", env.vif.irq, data));
    for (int link = 0; link < 12; link++) begin
      bcp_link_state ls = env.rt_model.links[link];
      now[link] = '{
          ls.crc_errors,
          ls.bcn_errors,
          ls.lock_losses,
          ls.tag_errors,
          ls.underflows,
          ls.overflows,
          ls.aborts
      };
    end
    write(18'h0002C, 32'hFFFFFFFF);
    env.wait_cycles(4);
    read(18'h0002C, data);
    expected = expected_error_status(now, env.timing.timing_errors);
    if ((data & 32'h0FFF0007) != expected)
      bcp_error($sformatf("ERROR_STATUS %08h after clearing, expected %08h", data, expected));
    if (env.vif.irq !== (expected != 0)) bcp_error($sformatf("irq %b after clearing", env.vif.irq));
  endtask

  // every receiver and aligner counter against the model, read while the links are quiet
  task check_link_counters();
    bit [31:0] data;
    for (int link = 0; link < 12; link++) begin
      bcp_link_state ls = env.rt_model.links[link];
      read(bcp_rx_addr(link, 0), data);
      if (data[0] != ls.locked || data[1] != ls.expected_valid)
        bcp_error($sformatf(
                  "link %0d RX_STATUS %08h, expected locked %0d, expected number valid %0d",
                  link,
                  data,
                  ls.locked,
                  ls.expected_valid
                  ));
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

  task link_faults();
    start(100);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    for (int link = 0; link < 12; link++) env.links.set_skew(link, $urandom_range(20));
    set_latency(30);
    commit();
    settle(10);
    env.links.inject(0, FAULT_CRC, 7);
    settle(6);
    env.links.inject(1, FAULT_HEADER_CORRUPT);
    settle(6);
    env.links.inject(2, FAULT_WRONG_BUNCH, 5);
    settle(6);
    env.links.inject(3, FAULT_WRONG_BUNCH, 9);
    settle(1);
    env.links.inject(3, FAULT_WRONG_BUNCH, 9);
    settle(6);
    // accepts around the framing error put the link status bytes in front of the readout check
    env.timing.min_accept_spacing = 1;
    env.timing.request_accept(4);
    settle(1);
    env.links.inject(4, FAULT_SOF_MISPLACED, 4);
    settle(6);
    env.links.inject(5, FAULT_SOF_MISSING);
    settle(6);
    env.links.inject(6, FAULT_STOP, 3);
    settle(8);
    // resync only once the stopped link has nothing left to release, so the cycle it takes effect is moot
    env.links.inject(7, FAULT_STOP, 20);
    settle(8);
    write(18'h0001C, 1 << 7);
    settle(30);
    check_link_counters();
    check_error_status();
    settle(2);
  endtask

  // links far ahead of the release overflow a tight skew limit again and again
  task skew_limit();
    start(40);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    for (int link = 0; link < 12; link++) env.links.set_skew(link, link < 4 ? 2 * link : 12 + link);
    set_latency(60);
    write(18'h02004, 20);
    commit();
    settle(30);
    write(18'h02004, 64);
    commit();
    settle(20);
    check_link_counters();
  endtask

  // timing resyncs that move the phase by different amounts; the source skips the bunch numbers of
  // the local crossings recorded in the gap, floor((shift + 3) / 10) of them
  task resync();
    int shifts[5] = '{8, 14, 25, 47, 11};
    start(40);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    commit();
    foreach (shifts[i]) begin
      int unsigned bunch = env.timing.source_bunch;
      longint unsigned p0;
      while (env.timing.source_bunch == bunch) env.wait_cycles(1);
      env.timing.shift_schedule(shifts[i], (shifts[i] + 3) / 10);
      bunch = env.timing.source_bunch;
      while (env.timing.source_bunch == bunch) env.wait_cycles(1);
      p0 = env.timing.nominal_q[env.timing.nominal_q.size()-1].p0_cycle;
      env.wait_until(p0 + 1);
      write(18'h00008, 1);
      settle(24);
      // links and local crossings agree again, so nothing is zeroed
      for (int n = 1; n <= 3; n++) begin
        bcp_result_frame f = env.rt_scoreboard.seen_log[env.rt_scoreboard.seen_log.size()-n];
        if (f.words[9][44:33] != 0)
          bcp_error($sformatf(
                    "resync by %0d cycles: bunch %0d still zeroes links %03h",
                    shifts[i],
                    f.words[0][11:0],
                    f.words[9][44:33]
                    ));
      end
    end
  endtask

  task registers();
    bit [31:0] data;
    bit [ 1:0] resp;
    start(0);
    read(18'h00000, data);
    read(18'h00004, data);
    read(18'h02008, data);
    if (data != 32'h00004028)
      bcp_error($sformatf("ALIGN_STATUS %08h after reset, expected 00004028", data));
    read(18'h05104, data);
    if (data != 32'hFFF) bcp_error($sformatf("PROBATION %08h after reset", data));
    env.axil.read(18'h00038, data, resp);
    if (resp != 2'b10) bcp_error("unmapped 0x00038 read not refused");
    write(18'h02000, 7, 0);
    write(18'h02000, 256, 0);
    write(bcp_col_bin_addr(3), 25, 0);
    write(bcp_slot_addr(420), bcp_slot_value(1, 0, 0, 0), 0);
    write(bcp_slot_addr(420), bcp_slot_value(1, 19, 0, 0), 0);
    write(18'h0003C, 32'hCAFE0001);
    read(18'h0003C, data);
  endtask

  // receiver and lane counters of both side inputs against the side model

  static function bit [17:0] side_lane_addr(int k, int register);
    return 18'h03100 + 18'h20 * k + 4 * register;
  endfunction

  task check_side_counters();
    bit [31:0] data;
    for (int k = 0; k < 2; k++) begin
      bcp_link_state ls = env.side_model.lanes[k];
      int link = BCP_FIRST_SIDE_LINK + k;
      int unsigned expected[7] = '{
          ls.crc_errors,
          ls.bcn_errors,
          ls.lock_losses,
          ls.tag_errors,
          ls.underflows,
          ls.overflows,
          ls.aborts
      };
      string names[7] = '{
          "CRC_ERRORS",
          "BCN_ERRORS",
          "LOCK_LOSSES",
          "TAG_ERRORS",
          "UNDERFLOWS",
          "OVERFLOWS",
          "ABORTS"
      };
      read(bcp_rx_addr(link, 0), data);
      if (data[0] != ls.locked || data[1] != ls.expected_valid)
        bcp_error($sformatf(
                  "link %0d RX_STATUS %08h, expected locked %0d, expected number valid %0d",
                  link,
                  data,
                  ls.locked,
                  ls.expected_valid
                  ));
      for (int r = 0; r < 7; r++) begin
        read(r < 3 ? bcp_rx_addr(link, r + 1) : side_lane_addr(k, r - 3), data);
        if (data != expected[r])
          bcp_error($sformatf("side input %0d %s %0d, expected %0d", k, names[r], data, expected[r]
                    ));
      end
    end
  endtask

  // handshake delay of an idle register port, measured on a SCRATCH write
  int handshake_delay = -1;

  task measure_handshake();
    bcp_axil_txn txn;
    longint unsigned start = env.cycle + 1;
    txn = env.axil.write_nb(18'h0003C, 32'h600D0000);
    wait (txn.done);
    handshake_delay = int'(txn.accept_cycle - start);
    if (handshake_delay < 0 || handshake_delay > 4)
      bcp_error($sformatf("testbench: write handshake %0d cycles after it was presented",
                          handshake_delay));
  endtask

  // a write whose handshake is planned for cycle when; returns whether it landed there
  task write_at(bit [17:0] addr, bit [31:0] data, longint unsigned when, output bit landed);
    bcp_axil_txn txn;
    if (handshake_delay < 0) measure_handshake();
    if (env.cycle + 1 + handshake_delay > when) begin
      bcp_error($sformatf("testbench: handshake planned for cycle %0d, already cycle %0d", when,
                          env.cycle));
      landed = 0;
      return;
    end
    env.wait_until(when - handshake_delay - 1);
    txn = env.axil.write_nb(addr, data);
    wait (txn.done);
    if (txn.resp != 2'b00) bcp_error($sformatf("write 0x%05h = %08h refused", addr, data));
    landed = txn.accept_cycle == when;
    if (!landed)
      $display("write 0x%05h: handshake in cycle %0d, planned for %0d", addr, txn.accept_cycle, when);
  endtask

  // wait for the next planned crossing and return its phase-0 cycle
  task next_planned(output longint unsigned p0);
    int unsigned count = env.timing.nominal_index;
    while (env.timing.nominal_index == count) env.wait_cycles(1);
    p0 = env.timing.nominal_q[env.timing.nominal_q.size()-1].p0_cycle;
  endtask

  static function int ceil_tenth(int value);
    return value >= 0 ? (value + 9) / 10 : -((-value) / 10);
  endfunction

  // links present back to back with slack s: word 0 of crossing m in cycle R(m) - 3 - s
  int slack[12];

  task set_slack(int latency);
    for (int link = 0; link < 12; link++) env.links.set_skew(link, latency - 3 - slack[link]);
  endtask

  // bcr in the crossing n with sequence number seq: from n + J + 2 on every link is released intact,
  // clean and used, J from the link's slack. A commit in flight can leave D from a latency other than
  // the one the crossings around n are released with. A D below that latency's own gives a fresh
  // hunt that passes frames on early, and those that reach the buffer before the release of n - 1
  // are dropped there as older, so J is then that of the latency's own D.
  task check_bcr_bound(int unsigned seq, int latency, int crossings = 10, int rule_latency = 0);
    int delay = latency > 28 ? latency - 22 : 6;
    if (rule_latency > latency) delay = rule_latency > 28 ? rule_latency - 22 : 6;
    for (int link = 0; link < 12; link++) begin
      int j = ceil_tenth(delay + 3 + slack[link] - latency) + 1;
      for (int k = j + 2; k < j + 2 + crossings; k++) begin
        bcp_released r;
        bit found = 0;
        if (!env.ro_model.rows.exists(seq + k)) begin
          bcp_error($sformatf("bcr in crossing %0d: crossing %0d was not released", seq, seq + k));
          continue;
        end
        r = env.ro_model.rows[seq+k];
        if (r.bunch != k)
          bcp_error($sformatf("testbench: crossing %0d has bunch %0d, %0d after the bcr", seq + k,
                              r.bunch, k));
        if (r.status[link] != 8'h07)
          bcp_error($sformatf(
                    "bcr in crossing %0d, link %0d (slack %0d, J %0d): crossing n+%0d status %08b in the model, expected intact, clean and used",
                    seq,
                    link,
                    slack[link],
                    j,
                    k,
                    r.status[link]
                    ));
        for (int i = env.rt_scoreboard.seen_log.size() - 1; i >= 0 && !found; i--)
        if (env.rt_scoreboard.seen_log[i].words[0][11:0] == k) begin
          found = 1;
          if (env.rt_scoreboard.seen_log[i].words[9][33+link])
            bcp_error($sformatf("bcr in crossing %0d, link %0d (J %0d): bunch %0d zeroed", seq,
                                link, j, k));
        end
        if (!found) bcp_error($sformatf("bcr in crossing %0d: no result frame of bunch %0d", seq, k));
      end
    end
  endtask

  // bcr in the next count planned crossings; returns the sequence number of the last once it is
  // recorded
  task bcr_now(output int unsigned seq, input int count = 1);
    int unsigned moved = env.timing.bcr_moved_count;
    longint unsigned p0;
    for (int i = 0; i < count; i++) begin
      env.timing.request_bcr();
      while (env.timing.pending_bcr) env.wait_cycles(1);
      p0 = env.timing.nominal_q[env.timing.nominal_q.size()-1].p0_cycle;
    end
    env.wait_until(p0 + 6);
    seq = env.timing.next_seq - 1;
    // accepts on the crossings that follow, so that the readout rows show every link's status
    env.timing.min_accept_spacing = 1;
    env.timing.request_accept(12);
    if (env.ro_model.xing_bunch[seq] != 0)
      bcp_error($sformatf("testbench: crossing %0d with bcr has bunch %0d", seq,
                          env.ro_model.xing_bunch[seq]));
    if (env.timing.bcr_moved_count != moved + count)
      bcp_error($sformatf("testbench: %0d bcr moved the count %0d times", count,
                          env.timing.bcr_moved_count - moved));
  endtask

  task bcr_orbit();
    int latencies[3] = '{40, 60, 20};
    int unsigned seq, resyncs;
    bit [31:0] errors;
    bit landed;
    longint unsigned p0;

    // the first crossing after reset takes bcr and counts nothing
    env.timing.request_bcr();
    start(200);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    settle(4);
    if (env.timing.bcr_first_crossing != 1 || env.timing.timing_errors != 0 || env.rt_model.bcr_resyncs != 0)
      bcp_error($sformatf(
                "bcr in the first crossing: %0d seen, %0d timing errors, %0d resyncs in the model",
                env.timing.bcr_first_crossing,
                env.timing.timing_errors,
                env.rt_model.bcr_resyncs
                ));
    foreach (slack[link]) slack[link] = link < 4 ? link * 3 : link < 8 ? 10 + 2 * (link - 4) : 20 + link - 8;

    foreach (latencies[i]) begin
      // the first latency is the one after reset, the others come with a commit
      if (latencies[i] != 40) begin
        set_latency(latencies[i]);
        commit();
      end
      for (int link = 0; link < 12; link++)
        if (latencies[i] - 3 - slack[link] < 0) slack[link] = latencies[i] - 3;
      set_slack(latencies[i]);
      settle(12);

      // low half of the orbit
      while (env.timing.source_bunch < 300) env.wait_cycles(1);
      bcr_now(seq);
      settle(20);
      check_bcr_bound(seq, latencies[i]);

      // high half of the orbit, only once as it takes two thousand crossings
      if (i == 0) begin
        while (env.timing.source_bunch < 2000) env.wait_cycles(1);
        bcr_now(seq);
        settle(20);
        check_bcr_bound(seq, latencies[i]);
      end

      // two in a row: the second replaces the first resync unless the first has already happened
      resyncs = env.rt_model.bcr_resyncs;
      bcr_now(seq, 2);
      settle(20);
      check_bcr_bound(seq, latencies[i]);
      if (env.rt_model.bcr_resyncs - resyncs != (latencies[i] - 22 > 10 ? 1 : 2))
        bcp_error($sformatf("latency %0d: two bcr in a row made %0d resyncs in the model",
                            latencies[i], env.rt_model.bcr_resyncs - resyncs));
    end

    // bcr on the strobe that a timing resync makes phase 0: resync of the links, no timing error
    next_planned(p0);
    env.timing.shift_schedule(25, 2);
    next_planned(p0);
    env.timing.request_bcr();
    write_at(18'h00008, 1, p0 + 20, landed);
    settle(30);
    if (env.timing.bcr_moved_after_resync != 1)
      bcp_error($sformatf("bcr after the timing resync moved the count %0d times",
                          env.timing.bcr_moved_after_resync));
    for (int n = 1; n <= 3; n++) begin
      bcp_result_frame f = env.rt_scoreboard.seen_log[env.rt_scoreboard.seen_log.size()-n];
      if (f.words[9][44:33] != 0)
        bcp_error($sformatf("bcr after the timing resync: bunch %0d still zeroes links %03h",
                            f.words[0][11:0], f.words[9][44:33]));
    end

    read(18'h00018, errors);
    if (errors[15:0] != env.timing.timing_errors)
      bcp_error($sformatf("TIMING_ERRORS %0d, expected %0d", errors[15:0], env.timing.timing_errors));
    if (env.timing.bcr_from_low_half < 3 || env.timing.bcr_from_high_half < 1 || env.timing.bcr_in_a_row < 3
        || env.rt_model.bcr_short_delay == 0)
      bcp_error($sformatf(
                "testbench: bcr from the low half %0d, high half %0d, in a row %0d, shortest delay %0d",
                env.timing.bcr_from_low_half,
                env.timing.bcr_from_high_half,
                env.timing.bcr_in_a_row,
                env.rt_model.bcr_short_delay
                ));
    check_link_counters();
    drain_readout();
    if (env.ro_scoreboard.events_checked() < 80)
      bcp_error($sformatf("only %0d readout events checked after the bcr",
                          env.ro_scoreboard.events_checked()));
  endtask

  task wait_source(int unsigned bunch);
    while (env.timing.source_bunch != bunch) env.wait_cycles(1);
  endtask

  // The links of a latency cut drop the frames of the crossings that the aligner skips, so their
  // streams stay back to back at the new latency. They are the last frames queued, none started.
  task drop_skipped(int frames, int latency);
    for (int link = 0; link < 12; link++) begin
      for (int w = 0; w < 10 * frames; w++) begin
        bcp_link_word word = env.links.queue[link].pop_back();
        if (word.earliest <= env.cycle)
          bcp_error($sformatf("testbench: link %0d had started a frame it drops", link));
      end
      env.links.skew[link] = latency - 3 - slack[link];
      env.links.skew_cap[link] = env.links.skew[link];
    end
  endtask

  // A bcr inside the orbit while a latency commit is in flight. Each case puts P0(n) + 4 at a set
  // distance from R(x), x being the token crossing. At distance 0 the old latency is still active,
  // from 1 to 48 the new one is active and the commit has not completed, which it does with word 9
  // of the result frame of x in R(x) + 49. Crossing n - 2 comes after x in every case, so the resync
  // takes the new latency. The links follow the new latency with their slack, except at distance 0
  // upwards, where they keep their timing and gain twenty cycles of slack.
  task bcr_commit();
    // old latency, new latency, crossings from the token crossing to the bcr
    int cases[10][3] = '{
        '{43, 63, 4},
        '{42, 62, 8},
        '{44, 64, 4},
        '{41, 61, 8},
        '{40, 60, 5},
        '{63, 43, 6},
        '{62, 42, 10},
        '{64, 44, 6},
        '{61, 41, 10},
        '{60, 40, 7}
    };
    int base_slack[12];
    bit [31:0] errors;

    start(200);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    foreach (base_slack[link])
      base_slack[link] = link < 4 ? link * 3 : link < 8 ? 10 + 2 * (link - 4) : 20 + link - 8;

    foreach (cases[i]) begin
      int old_latency = cases[i][0];
      int new_latency = cases[i][1];
      int ahead = cases[i][2];
      int distance = 10 * ahead + 4 - old_latency;
      int rule_latency = new_latency;
      int delay = rule_latency > 28 ? rule_latency - 22 : 6;
      int unsigned target, seq;
      longint unsigned token_p0;
      bit [1:0] resp;

      // steady at the old latency
      slack = base_slack;
      set_latency(old_latency);
      commit();
      set_slack(old_latency);
      settle(16);

      // the commit, the links' move to the new latency, and the bcr
      set_latency(new_latency);
      target = bcp_bunch_add(env.timing.last_bunch, 4);
      write(18'h00020, target);
      env.axil.write(18'h00024, 1, resp);
      if (resp != 2'b00) begin
        bcp_error($sformatf(
                  "latency %0d to %0d: ARM for bunch %0d refused", old_latency, new_latency, target
                  ));
        continue;
      end
      wait_source(target);
      token_p0 = env.timing.nominal_q[env.timing.nominal_q.size()-1].p0_cycle;
      if (new_latency < old_latency) begin
        wait_source(bcp_bunch_add(target, 2));
        drop_skipped(2, new_latency);
      end else if (distance == 0) foreach (slack[link]) slack[link] += new_latency - old_latency;
      else set_slack(new_latency);
      wait_source(bcp_bunch_add(target, ahead - 1));
      bcr_now(seq);
      settle(30);
      while (env.rt_model.commit_pending) env.wait_cycles(1);

      // the plan against the model, then the bound
      if (env.rt_model.commit_done_cycle != token_p0 + old_latency + BCP_WORD9_AFTER_RELEASE)
        bcp_error($sformatf(
                  "latency %0d to %0d: token crossing's word 9 at %0d in the model, planned %0d",
                  old_latency,
                  new_latency,
                  env.rt_model.commit_done_cycle,
                  token_p0 + old_latency + BCP_WORD9_AFTER_RELEASE
                  ));
      if (env.rt_model.bcr_latency != rule_latency ||
          env.rt_model.bcr_resync_cycle != token_p0 + 10 * ahead + delay)
        bcp_error($sformatf(
                  "latency %0d to %0d, P0(n) + 4 at R(x) + %0d: model resyncs in %0d with L %0d, planned %0d with L %0d",
                  old_latency,
                  new_latency,
                  distance,
                  env.rt_model.bcr_resync_cycle,
                  env.rt_model.bcr_latency,
                  token_p0 + 10 * ahead + delay,
                  rule_latency
                  ));
      $display(
          "bcr %0d crossings after the token of latency %0d to %0d: P0(n) + 4 at R(x) + %0d, D %0d",
          ahead, old_latency, new_latency, distance, delay);
      check_bcr_bound(seq, new_latency, 10, rule_latency);
    end

    read(18'h00018, errors);
    if (errors[15:0] != env.timing.timing_errors)
      bcp_error($sformatf("TIMING_ERRORS %0d, expected %0d", errors[15:0], env.timing.timing_errors
                ));
    check_link_counters();
    drain_readout();
    if (env.ro_scoreboard.events_checked() < 100)
      bcp_error($sformatf(
                "only %0d readout events checked after the bcr", env.ro_scoreboard.events_checked()
                ));
  endtask

  task wait_planned(int unsigned index);
    while (env.timing.nominal_index < index) env.wait_cycles(1);
  endtask

  // from crossing n + first on, link by link, every crossing is released intact, clean and used in the
  // model and not zeroed in the design's result frame
  task check_used_from(int unsigned seq, int first[12], int crossings = 10);
    for (int link = 0; link < 12; link++)
      for (int k = first[link]; k < first[link] + crossings; k++) begin
        bcp_released r;
        bit found = 0;
        if (!env.ro_model.rows.exists(seq + k)) begin
          bcp_error($sformatf("bcr in crossing %0d: crossing n+%0d was not released", seq, k));
          continue;
        end
        r = env.ro_model.rows[seq+k];
        if (r.status[link] != 8'h07)
          bcp_error($sformatf(
                    "bcr in crossing %0d, link %0d (slack %0d): crossing n+%0d status %08b in the model, expected intact, clean and used",
                    seq,
                    link,
                    slack[link],
                    k,
                    r.status[link]
                    ));
        foreach (env.rt_scoreboard.seen_log[i]) begin
          bcp_result_frame f = env.rt_scoreboard.seen_log[i];
          if (f.words[0][11:0] != r.bunch || f.word0_cycle < r.release_cycle ||
              f.word0_cycle > r.release_cycle + 100)
            continue;
          found = 1;
          if (f.words[9][33+link])
            bcp_error($sformatf("bcr in crossing %0d, link %0d (slack %0d): crossing n+%0d zeroed",
                                seq, link, slack[link], k));
        end
        if (!found) bcp_error($sformatf("bcr in crossing %0d: no result frame of crossing n+%0d", seq, k));
      end
  endtask

  // A latency commit next to a bcr inside the orbit, in crossing n = x + k with x the token crossing.
  // The links follow the release schedule: crossings up to x at the old latency, later ones at the new
  // latency, and the crossings that a lowering skips are not sent. The resync takes the latency that
  // releases crossing n - 2, old for k up to 2 and new from 3 on, and a skipped n - 2 also puts it no
  // earlier than R(x) + 2. The recovery bound holds where n - 2 is released after x. The cases closer
  // to the token have no bound, so there the model decides every frame.
  task bcr_latency();
    // old latency, new latency, k. R(x) is in P0(n) + 4 for 10k + 4 from the old latency, and with
    // k = 2 from 24 and k = 1 from 14 crossing n - 2 or n - 1 is released there, so D is 6 while the
    // new latency is already active.
    int raised[8][3] = '{
        '{44, 84, 4},
        '{34, 84, 3},
        '{40, 80, 3},
        '{24, 84, 2},
        '{40, 80, 2},
        '{14, 84, 1},
        '{40, 80, 1},
        '{40, 80, 0}
    };
    int lowered[10][3] = '{
        '{84, 44, 8},
        '{74, 44, 7},
        '{80, 40, 7},
        '{80, 40, 6},
        '{80, 40, 3},
        '{74, 44, 4},
        '{44, 24, 4},
        '{80, 40, 2},
        '{80, 40, 1},
        '{80, 40, 0}
    };
    bit lower = $test$plusargs("lower");
    int cases[$];
    int base_slack[12];
    int unsigned bounded = 0;
    bit [31:0] errors;

    if (lower) foreach (lowered[i]) cases.push_back(i);
    else foreach (raised[i]) cases.push_back(i);
    start(200);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    foreach (base_slack[link]) base_slack[link] = link < 3 ? 3 * link : $urandom_range(29);

    foreach (cases[c]) begin
      int old_latency = lower ? lowered[cases[c]][0] : raised[cases[c]][0];
      int new_latency = lower ? lowered[cases[c]][1] : raised[cases[c]][1];
      int ahead = lower ? lowered[cases[c]][2] : raised[cases[c]][2];
      int skip = lower ? (old_latency - new_latency + 9) / 10 : 0;
      bit skipped = lower && ahead >= 3 && ahead - 2 <= skip;
      bit bound = ahead >= 3 && !skipped;
      int rule_latency = ahead >= 3 ? new_latency : old_latency;
      int delay = rule_latency > 28 ? rule_latency - 22 : 6;
      int first[12];
      int unsigned target, seq, x_index, n_index;
      longint unsigned token_p0, bcr_p0;
      bit [1:0] resp;
      if (skipped && old_latency + 2 - 10 * ahead > delay) delay = old_latency + 2 - 10 * ahead;

      // steady at the old latency
      slack = base_slack;
      foreach (slack[link])
        if (slack[link] > old_latency - 3 || slack[link] > new_latency - 3)
          slack[link] = (old_latency < new_latency ? old_latency : new_latency) - 3;
      set_latency(old_latency);
      commit();
      set_slack(old_latency);
      settle(16);

      // the arm: the token crossing is four ahead, or for k = 0 the bcr crossing, which takes bunch 0
      set_latency(new_latency);
      x_index = env.timing.nominal_index + bcp_bunch_add(env.timing.last_bunch, 4) -
          env.timing.source_bunch;
      n_index = x_index + ahead;
      target = ahead == 0 ? 0 : bcp_bunch_add(env.timing.last_bunch, 4);
      write(18'h00020, target);
      env.axil.write(18'h00024, 1, resp);
      if (resp != 2'b00) begin
        bcp_error($sformatf(
                  "latency %0d to %0d: ARM for bunch %0d refused", old_latency, new_latency, target
                  ));
        continue;
      end
      if (env.timing.nominal_index + 1 >= x_index)
        bcp_error($sformatf("testbench: armed at planned crossing %0d, token crossing %0d",
                            env.timing.nominal_index, x_index));

      // crossing by crossing as the source plans them: the bcr, the links' move, and the record of n,
      // which comes before n + 2 is planned
      seq = 0;
      for (int unsigned i = x_index - 1; i <= n_index || i <= x_index + skip; i++) begin
        wait_planned(i);
        if (env.timing.nominal_index != i)
          bcp_error($sformatf("testbench: planned crossing %0d passed by", i));
        if (i == x_index) token_p0 = env.timing.nominal_q[env.timing.nominal_q.size()-1].p0_cycle;
        if (i == n_index) bcr_p0 = env.timing.nominal_q[env.timing.nominal_q.size()-1].p0_cycle;
        if (i == n_index + 2) seq = env.timing.next_seq - 1;
        if (i == n_index - 1) env.timing.request_bcr();
        if (!lower && i == x_index) set_slack(new_latency);
        if (lower && i == x_index + skip) drop_skipped(skip, new_latency);
      end
      if (seq == 0) begin
        env.wait_until(bcr_p0 + 6);
        seq = env.timing.next_seq - 1;
      end
      env.timing.min_accept_spacing = 1;
      env.timing.request_accept(12);
      settle(30);
      while (env.rt_model.commit_pending) env.wait_cycles(1);

      // the plan against the model
      if (env.ro_model.xing_bunch[seq] != 0)
        bcp_error($sformatf("testbench: bcr crossing %0d has bunch %0d", seq,
                            env.ro_model.xing_bunch[seq]));
      if (env.rt_model.commit_done_cycle != token_p0 + old_latency + BCP_WORD9_AFTER_RELEASE)
        bcp_error($sformatf(
                  "latency %0d to %0d: token crossing's word 9 at %0d in the model, planned %0d",
                  old_latency,
                  new_latency,
                  env.rt_model.commit_done_cycle,
                  token_p0 + old_latency + BCP_WORD9_AFTER_RELEASE
                  ));
      if (env.rt_model.bcr_resync_cycle != bcr_p0 + delay)
        bcp_error($sformatf(
                  "latency %0d to %0d, bcr %0d crossings after the token: model resyncs in P0(n) + %0d, planned P0(n) + %0d",
                  old_latency,
                  new_latency,
                  ahead,
                  longint'(env.rt_model.bcr_resync_cycle) - longint'(bcr_p0),
                  delay
                  ));
      $display(
          "bcr %0d crossings after the token of latency %0d to %0d: R(x) at P0(n) + %0d, D %0d%s",
          ahead, old_latency, new_latency, old_latency - 10 * ahead, delay,
          bound ? ", bound checked" : "");

      // the bound, or where it does not hold, no link still zeroed ten crossings on
      foreach (first[link])
        first[link] = bound ? ceil_tenth(delay + 3 + slack[link] - new_latency) + 3 : 10;
      check_used_from(seq, first, bound ? 10 : 6);
      if (bound) bounded++;
    end

    read(18'h00018, errors);
    if (errors[15:0] != env.timing.timing_errors)
      bcp_error($sformatf("TIMING_ERRORS %0d, expected %0d", errors[15:0], env.timing.timing_errors
                ));
    check_link_counters();
    drain_readout();
    if (bounded < 3 || env.ro_scoreboard.events_checked() < 12 * cases.size())
      bcp_error($sformatf("%0d cases checked against the bound, %0d readout events checked", bounded,
                          env.ro_scoreboard.events_checked()));
  endtask

  // every accepted event out of the port and compared
  task drain_readout();
    longint unsigned limit = env.cycle + 20000;
    env.timing.accept_requests = 0;
    env.wait_crossings(4);
    while ((env.ro_model.undecided.size() > 0 || env.ro_model.queued.size() > 0 ||
            env.ro_scoreboard.seen.size() > 0) && env.cycle < limit)
      env.wait_cycles(1);
    env.ro_scoreboard.final_check();
  endtask

  // per-link resync with the handshake on every word of a frame, one link at a time, with accepts
  // around it so that the readout rows show every link's status
  task link_resync_mid();
    int latency = 40;
    int unsigned reached = 0;
    bit landed;
    longint unsigned p0;
    start(100);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    commit();
    foreach (slack[link]) slack[link] = 2 * link;
    set_slack(latency);
    settle(12);
    env.timing.min_accept_spacing = 1;
    for (int word = 0; word < 10; word++) begin
      int link = (word * 5) % 12;
      for (int attempt = 0; attempt < 3; attempt++) begin
        next_planned(p0);
        env.timing.request_accept(3);
        write_at(18'h0001C, 1 << link, p0 + latency - 3 - slack[link] + word, landed);
        if (landed) break;
      end
      if (!landed || env.rt_model.resync_word[link] != word)
        bcp_error($sformatf("link %0d: resync met word %0d, planned word %0d", link,
                            env.rt_model.resync_word[link], word));
      settle(10);
    end
    // a resync of a link that is hunting already, and of every link at once
    write(18'h0001C, 1 << 3);
    env.wait_cycles(4);
    write(18'h0001C, 1 << 3);
    if (env.rt_model.resync_word[3] != -1) bcp_error("testbench: link 3 was locked at its second resync");
    settle(12);
    next_planned(p0);
    env.timing.request_accept(3);
    write(18'h0001C, 12'hFFF);
    settle(12);
    foreach (env.rt_model.resync_word_count[w])
    if (env.rt_model.resync_word_count[w] == 0) bcp_error($sformatf("no resync met word %0d", w));
    check_link_counters();
    drain_readout();
    if (env.ro_scoreboard.events_checked() < 30)
      bcp_error($sformatf("only %0d readout events checked around the resyncs",
                          env.ro_scoreboard.events_checked()));
  endtask

  // timing resync whose restarting strobe comes in the handshake cycle, where it keeps the old phase,
  // or in the cycle after it
  task resync_edge();
    bit landed;
    longint unsigned p0;
    bit [31:0] errors;
    start(60);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    commit();
    for (int after = 0; after < 2; after++) begin
      longint unsigned strobe;
      for (int attempt = 0; attempt < 3; attempt++) begin
        next_planned(p0);
        env.timing.shift_schedule(25, 2);
        next_planned(p0);
        env.timing.min_accept_spacing = 1;
        env.timing.request_accept(2);
        strobe = p0 + 35;
        write_at(18'h00008, 1, strobe - after, landed);
        if (landed) break;
        // a resync that missed its cycle still restarts on a later strobe
        settle(24);
      end
      settle(24);
      if (!landed) bcp_error("testbench: the resync write never met its planned cycle");
      else if (env.timing.resync_cycle != (after ? strobe : strobe + 10))
        bcp_error($sformatf("model: restarting strobe in cycle %0d, strobe in cycle %0d, handshake in cycle %0d",
                            env.timing.resync_cycle, strobe, strobe - after));
      for (int n = 1; n <= 3; n++) begin
        bcp_result_frame f = env.rt_scoreboard.seen_log[env.rt_scoreboard.seen_log.size()-n];
        if (f.words[9][44:33] != 0)
          bcp_error($sformatf("resync with the strobe in cycle H + %0d: bunch %0d still zeroes links %03h",
                              after, f.words[0][11:0], f.words[9][44:33]));
      end
    end
    read(18'h00018, errors);
    if (errors[15:0] != env.timing.timing_errors)
      bcp_error($sformatf("TIMING_ERRORS %0d, expected %0d", errors[15:0], env.timing.timing_errors));
    drain_readout();
    if (env.timing.strobe_in_handshake == 0 || env.timing.strobe_after_handshake == 0)
      bcp_error($sformatf("strobe in the handshake cycle %0d times, in the cycle after %0d times",
                          env.timing.strobe_in_handshake, env.timing.strobe_after_handshake));
  endtask
endclass
