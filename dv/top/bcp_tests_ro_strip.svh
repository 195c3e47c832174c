class bcp_tests_ro_strip extends bcp_tests_ro;
  bcp_tests_strip strip_tables;
  bit [9:0] all_strips = 10'h3FF;

  localparam bit [17:0] AddrStripEnable = 18'h02010;
  localparam int unsigned StatusPresent = 0;
  localparam int unsigned StatusCrcOk = 1;
  localparam int unsigned StatusMissing = 4;
  localparam int unsigned StatusRestart = 6;
  localparam int unsigned StatusZeroed = 7;

  function new(bcp_env env);
    super.new(env);
    strip_tables = new(env);
  endfunction

  task run(string name);
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 0;
    case (name)
      "ro_strip_crc": strip_crc();
      "ro_strip_lock": strip_lock();
      "ro_strip_arm_margin": strip_arm_margin();
      "ro_strip_wrap": strip_wrap();
      "ro_strip_commit_accept": strip_commit_accept();
      "ro_strip_every": strip_every();
      "ro_strip_disabled": strip_disabled();
      "ro_strip_random": strip_random();
      "ro_strip_reset": strip_reset();
      "ro_acceptance_strips": acceptance_strips();
      default: bcp_error($sformatf("unknown readout test %s", name));
    endcase
  endtask

  // settings and strip sources

  task write_strip_slices(int unsigned count);
    write(AddrFineSlices, count);
    strip_shadow = count;
  endtask

  task commit_strip_settings(int unsigned tower_offset, int unsigned tower_slices,
                             int unsigned result_offset, int unsigned result_slices,
                             int unsigned strips, int jets = -1);
    int unsigned target;
    write_settings(tower_offset, tower_slices, result_offset, result_slices);
    write_strip_slices(strips);
    if (jets >= 0) write_jet_slices(jets);
    arm(target);
    wait_commit_done();
    check_pipe_status(tower_offset, tower_slices, result_offset, result_slices, jet_shadow);
  endtask

  // random strips on the given links, enabled in the shadow for the next commit
  task strip_sources(bit [9:0] links, int skew = 4);
    env.strips.strips.mode = STRIPS_RANDOM;
    env.strips.set_active(links | env.strips.active_mask());
    for (int j = 0; j < 10; j++) if (links[j]) env.strips.set_skew(j, skew);
    write(AddrStripEnable, links);
  endtask

  // enabled groups of enabled links in a table, and the group words they pack into
  static function int unsigned group_words(bcp_tables tables);
    int unsigned groups = 0;
    for (int g = 0; g < 160; g++) if (tables.group_enable[g] && tables.strip_enable[g/16]) groups++;
    return (groups + 1) / 2;
  endfunction

  // seen events

  function int unsigned strip_slice_index(bcp_word_t words[$], int unsigned k);
    int unsigned index = 1;
    for (int t = 0; t < words[0][38:36] && index < words.size(); t++)
    index += 5 + words[index][38:32];
    for (int t = 0; t < k && index < words.size(); t++) index += 5 + words[index][38:32];
    return index;
  endfunction

  function bit [19:0] strip_field(bcp_word_t words[$], int unsigned k, int unsigned link);
    int unsigned index = strip_slice_index(words, k);
    if (index + 4 >= words.size()) return 0;
    return words[index+1+link/3][20*(link%3)+:20];
  endfunction

  function bcp_word_t strip_result_word9(bcp_word_t words[$], int unsigned k);
    int unsigned index = strip_slice_index(words, words[0][50:48]);
    if (index + 10 * k + 9 >= words.size()) return 0;
    return words[index+10*k+9];
  endfunction

  // the event of a crossing, not truncated and with the planned strip slices
  function bcp_ro_log strip_event(int unsigned seq, int unsigned strips);
    bcp_ro_log entry = find_event(seq);
    if (entry == null) begin
      bcp_error($sformatf("no event for crossing %0d", seq));
      return null;
    end
    if (entry.seen.words[0][42] || entry.seen.words[0][50:48] != strips) begin
      bcp_error($sformatf(
                "event of crossing %0d: header %h, expected %0d strip slices and no truncation",
                seq,
                entry.seen.words[0],
                strips
                ));
      return null;
    end
    return entry;
  endfunction

  // a crc error on an enabled strip link: zeroed in its own crossing only, words kept as received
  task strip_crc();
    int unsigned links[3] = '{2, 9, 0};
    int unsigned seqs[3];
    start(3);
    strip_sources(all_strips);
    commit_strip_settings(1, 3, 1, 3, 3);
    env.wait_crossings(10);
    foreach (links[i]) begin
      seqs[i] = env.timing.next_seq + 12;
      wait_seq(seqs[i] - 1);
      env.strips.inject(links[i], FAULT_CRC, 3 + 13 * i);
      env.timing.request_accept(1);
      env.wait_crossings(6);
    end
    finish();

    foreach (links[i]) begin
      bcp_ro_log entry = strip_event(seqs[i], 3);
      int unsigned j = links[i];
      if (entry == null) continue;
      for (int k = 0; k < 3; k++) begin
        bit [19:0] field = strip_field(entry.seen.words, k, j);
        bit [7:0] status = field[19:12];
        bcp_word_t result9 = strip_result_word9(entry.seen.words, k);
        bit good = k == 1 ? status[StatusPresent] && !status[StatusCrcOk] && status[6:3] == 0 &&
            status[StatusZeroed] : status == 8'h07;
        if (!good)
          bcp_error($sformatf(
                    "crossing %0d, strip slice %0d, strip link %0d: status %08b, expected %s",
                    seqs[i],
                    k,
                    j,
                    status,
                    k == 1 ? "PRESENT and ZEROED without CRC_OK" : "a clean frame in use"
                    ));
        if (field[11:0] != bcp_bunch_add(entry.expected.bunch, k - 1))
          bcp_error($sformatf(
                    "crossing %0d, strip slice %0d, strip link %0d: received bunch %0d",
                    seqs[i],
                    k,
                    j,
                    field[11:0]
                    ));
        if (result9[45+j] != (k == 1))
          bcp_error($sformatf(
                    "crossing %0d, result slice %0d: word 9 %h, strip link %0d zeroed bit %0d",
                    seqs[i],
                    k,
                    result9,
                    j,
                    result9[45+j]
                    ));
      end

      // the zeroed link's groups are packed as received, eight words a link with the reset table
      begin
        int unsigned index = strip_slice_index(entry.seen.words, 1);
        int unsigned words = j == 9 ? 5 : 8;
        bit any = 0;
        for (int w = 0; w < words; w++) if (entry.seen.words[index+5+8*j+w] != 0) any = 1;
        if (!any)
          bcp_error($sformatf(
                    "crossing %0d: the groups of zeroed strip link %0d are all zero in its slice",
                    seqs[i],
                    j
                    ));
      end
    end
  endtask

  // a framing error on an enabled strip link in an accepted crossing A. Lock loss empties the
  // buffer, so the frames of A - 3 to A are lost or cut, and the relock passes on the frame of A + 2
  // first. The accept of A + 4 shows the probation that follows.
  task strip_lock();
    int unsigned links[2] = '{4, 9};
    bcp_fault_e faults[2] = '{FAULT_SOF_MISPLACED, FAULT_SOF_MISSING};
    int values[2] = '{5, 0};
    int unsigned seqs[2];
    start(4);
    strip_sources(all_strips);
    commit_strip_settings(4, 1, 4, 1, 5);
    env.wait_crossings(10);
    env.timing.min_accept_spacing = 1;
    foreach (links[i]) begin
      seqs[i] = env.timing.next_seq + 12;
      wait_seq(seqs[i] - 1);
      env.strips.inject(links[i], faults[i], values[i]);
      env.timing.request_accept(1);
      accept_at_seq(seqs[i] + 4);
      env.wait_crossings(10);
    end
    finish();

    foreach (links[i]) begin
      bcp_ro_log at_fault = strip_event(seqs[i], 5);
      bcp_ro_log after = strip_event(seqs[i] + 4, 5);
      int unsigned j = links[i];
      bit restart = 0;
      string statuses = "";
      if (at_fault == null || after == null) continue;
      for (int k = 0; k < 9; k++) begin
        bit [7:0] status = k < 5 ? strip_field(at_fault.seen.words, k, j) >> 12 :
            strip_field(after.seen.words, k - 4, j) >> 12;
        statuses = {statuses, $sformatf(" %08b", status)};
        if (k >= 1 && k <= 6 && !status[StatusZeroed])
          bcp_error($sformatf(
                    "crossing %0d, strip link %0d: status %08b, not zeroed",
                    seqs[i] - 4 + k,
                    j,
                    status
                    ));
        if (k == 4 && status[StatusPresent] && status[StatusCrcOk] && !status[3])
          bcp_error($sformatf(
                    "crossing %0d, strip link %0d: the frame cut by the framing error is released whole",
                    seqs[i],
                    j
                    ));
        if (k >= 6 && k <= 7 && status != 8'h87)
          bcp_error($sformatf(
                    "crossing %0d, strip link %0d: status %08b, expected a clean frame on probation",
                    seqs[i] - 4 + k,
                    j,
                    status
                    ));
        if (k == 8 && status != 8'h07)
          bcp_error($sformatf(
                    "crossing %0d, strip link %0d: status %08b, expected the link in use again",
                    seqs[i] - 4 + k,
                    j,
                    status
                    ));
        if (k <= 4 && status[StatusRestart]) restart = 1;
      end
      if (!restart)
        bcp_error($sformatf("crossing %0d, strip link %0d: no slice up to it shows RESTART", seqs[i],
                            j));
      $display("lock loss on strip link %0d in crossing %0d: statuses from crossing %0d on%s", j,
               seqs[i], seqs[i] - 4, statuses);
    end
  endtask

  // FINE_SLICES 0 active and 5 in the shadow with Nt = 3: ARM needs 3 * 8 free tower entries, and
  // busy counts 8 entries an accept while armed
  task strip_arm_margin();
    int unsigned target;
    bcp_ro_log entry;
    start(16);
    strip_sources(all_strips);
    commit_strip_settings(1, 3, 0, 1, 0);
    env.wait_crossings(4);
    write_strip_slices(5);

    // 14 events of three entries leave 22 free, two short of the margin
    monitor.hold_off = 1;
    env.timing.min_accept_spacing = 1;
    env.timing.request_accept(14);
    env.wait_crossings(20);
    if (model.queued.size() != 14 || model.tower_free != 22)
      bcp_error($sformatf(
                "testbench: %0d events queued and %0d tower entries free, 14 and 22 planned",
                model.queued.size(),
                model.tower_free
                ));
    if (env.vif.readout_busy !== 1'b0) bcp_error("readout_busy high before the commit is armed");
    check_stores("with 14 events held", 14, 22, 256 - 14, 0);
    arm_expect(target, 6, 0);
    release_one_event();

    // 25 free hold the margin; one more accept leaves 22, busy on the larger counts only
    arm_expect(target, 30, 1);
    env.wait_cycles(4);
    if (env.vif.readout_busy !== 1'b0)
      bcp_error("readout_busy high while armed with the stores holding the margin");
    env.timing.request_accept(1);
    env.wait_crossings(3);
    if (env.vif.readout_busy !== 1'b1)
      bcp_error("readout_busy low with 22 tower entries free while armed for eight an accept");
    write(AddrCommitCtrl, 2);
    env.wait_cycles(4);
    if (env.vif.readout_busy !== 1'b0) bcp_error("readout_busy still high after CANCEL");
    arm_expect(target, 6, 0);
    release_one_event();
    arm_expect(target, 6, 1);

    // the accept of the target crossing takes the new counts
    while (env.timing.source_bunch != bcp_bunch_add(target, -1)) env.wait_cycles(1);
    env.timing.request_accept(1);
    wait_commit_done();
    env.wait_crossings(4);
    monitor.hold_off = 0;
    finish();

    entry = find_event_bunch(target);
    if (entry == null) bcp_error($sformatf("no event for the target crossing, bunch %0d", target));
    else if (entry.seen.words[0][42]) bcp_error("the accept in the target crossing was truncated");
    else if (entry.seen.words[0][50:48] != 5 || entry.seen.words[0][38:36] != 3)
      bcp_error($sformatf(
                "target accept has %0d tower and %0d strip slices, committed 3 and 5",
                entry.seen.words[0][38:36],
                entry.seen.words[0][50:48]
                ));
    if (scoreboard.arm_refused_short != 2 || scoreboard.arm_accepted_near != 2 ||
        scoreboard.cancel_changes != 1)
      bcp_error($sformatf(
                "ARM refused short %0d times, accepted near the margin %0d times, %0d CANCELs; 2, 2 and 1 planned",
                scoreboard.arm_refused_short,
                scoreboard.arm_accepted_near,
                scoreboard.cancel_changes
                ));
  endtask

  // strip slices across row 255 to row 0, and before the first crossing
  task strip_wrap();
    // tower offset, tower slices, strip slices, result offset, result slices
    int unsigned settings[4][5] = '{
        '{255, 1, 5, 0, 1},
        '{0, 1, 5, 255, 1},
        '{254, 2, 4, 1, 2},
        '{1, 5, 5, 1, 5}
    };
    int unsigned straddling[4];
    int unsigned before_first = 0;
    start(20);
    strip_sources(all_strips);
    for (int i = 0; i < 4; i++) begin
      int unsigned base = 512 * (i + 1);
      // five strip slices take about fifty crossings at the port, so ARM waits for the drain
      if (i > 0) quiesce();
      commit_strip_settings(settings[i][0], settings[i][1], settings[i][3], settings[i][4],
                            settings[i][2]);
      if (i == 0) begin
        accept_at_seq(env.timing.next_seq + 3);
        wait_seq(env.timing.next_seq + 3);
      end
      for (int k = 0; k < 6; k++) begin
        accept_at_seq(base - 6 + 2 * k);
        wait_seq(base - 6 + 2 * k);
      end
    end
    finish();

    foreach (scoreboard.log[i]) begin
      bcp_ro_event e = scoreboard.log[i].expected;
      bit last_row = 0, first_row = 0;
      if (e.truncated || e.strip_slices == 0) continue;
      if (longint'(e.seq) < e.tower_offset) before_first++;
      for (int k = 0; k < e.strip_slices; k++) begin
        longint seq = longint'(e.seq) - e.tower_offset + k;
        if (seq >= 0 && seq % 256 == 255) last_row = 1;
        if (seq >= 0 && seq % 256 == 0) first_row = 1;
      end
      if (!(last_row && first_row)) continue;
      for (int s = 0; s < 4; s++)
      if (e.tower_offset == settings[s][0] && e.strip_slices == settings[s][2]) straddling[s]++;
    end
    foreach (straddling[s])
      if (straddling[s] == 0)
        bcp_error($sformatf(
                  "no event with tower offset %0d has strip slices of rows 255 and 0", settings[s][0]
                  ));
    if (before_first == 0) bcp_error("no event has strip slices before the first crossing");
    if (scoreboard.strip_empty_slices == 0) bcp_error("no empty strip slice seen");
  endtask

  // FINE_SLICES, STRIP_ENABLE, the group table and the shape tests committed on the crossing of an
  // accept: the two slices before the token crossing are packed with the old tables
  task strip_commit_accept();
    int unsigned target;
    bcp_ro_log entry;
    bcp_tables old_tables, new_tables;
    start(6);
    strip_sources(10'h01F);
    commit_strip_settings(2, 5, 2, 1, 1);
    env.wait_crossings(6);
    old_tables = env.rt_model.active.copy();

    // five events of six entries leave 34 free, four above the margin for ten an accept
    monitor.hold_off = 1;
    env.timing.min_accept_spacing = 1;
    env.timing.request_accept(5);
    env.wait_crossings(10);
    if (model.queued.size() != 5 || model.tower_free != 34)
      bcp_error($sformatf(
                "testbench: %0d events queued and %0d tower entries free, 5 and 34 planned",
                model.queued.size(),
                model.tower_free
                ));
    check_stores("with five events held", 5, 34, 256 - 5, 0);

    // links 2 to 4 off and 5 to 9 on, group 3 off, group 150 moved to position 5, group 155 on
    strip_sources(10'h3E3);
    write(bcp_tests_strip::group_addr(3), 0);
    write(bcp_tests_strip::group_addr(5), 0);
    write(bcp_tests_strip::group_addr(150), bcp_tests_strip::group_value(1, 0, 5));
    write(bcp_tests_strip::group_addr(155), bcp_tests_strip::group_value(1, 16, 6));
    for (int b = 0; b < 8; b++) begin
      write(bcp_tests_strip::thr_c_addr(0, b), 32'h00C8_C80A);
      write(bcp_tests_strip::thr_c_addr(2, b), 32'h0040_2060);
    end
    write(bcp_tests_strip::shape_enable_addr(0), 7);
    write(bcp_tests_strip::shape_enable_addr(2), 5);
    write_strip_slices(5);
    env.wait_cycles(4);
    new_tables = env.rt_model.shadow.copy();
    arm_expect(target, 6, 1);
    if (group_words(old_tables) == group_words(new_tables))
      bcp_error("testbench: the old and new tables pack the same number of group words");

    while (env.timing.source_bunch != bcp_bunch_add(target, -1)) env.wait_cycles(1);
    env.timing.request_accept(1);
    wait_commit_done();
    env.wait_crossings(4);
    monitor.hold_off = 0;
    finish();

    entry = find_event_bunch(target);
    if (entry == null) bcp_error($sformatf("no event for the target crossing, bunch %0d", target));
    else if (entry.seen.words[0][42]) bcp_error("the accept in the target crossing was truncated");
    else if (entry.seen.words[0][50:48] != 5)
      bcp_error($sformatf(
                "target accept has %0d strip slices, committed 5", entry.seen.words[0][50:48]));
    else begin
      for (int k = 0; k < 5; k++) begin
        int unsigned index = strip_slice_index(entry.seen.words, k);
        bcp_tables tables = k < 2 ? old_tables : new_tables;
        int unsigned expected = group_words(tables);
        if (entry.seen.words[index][38:32] != expected)
          bcp_error($sformatf(
                    "strip slice %0d of the target accept has %0d group words, its crossing's tables give %0d",
                    k,
                    entry.seen.words[index][38:32],
                    expected
                    ));
        for (int j = 0; j < 10; j++) begin
          bit [7:0] status = strip_field(entry.seen.words, k, j) >> 12;
          if (!tables.strip_enable[j] && status != 0)
            bcp_error($sformatf(
                      "strip slice %0d, disabled strip link %0d: status %08b", k, j, status));
          if (k == 2 && tables.strip_enable[j] && !old_tables.strip_enable[j] &&
              !(status[StatusMissing] && status[StatusRestart]))
            bcp_error($sformatf(
                      "token crossing, newly enabled strip link %0d: status %08b, expected MISSING and RESTART",
                      j,
                      status
                      ));
        end
      end
    end
  endtask

  // an accept on every crossing with ten tower entries each, then three each so that accepts fall
  // short by the strip entries alone
  task strip_every();
    start(60);
    strip_sources(all_strips);
    commit_strip_settings(255, 5, 0, 1, 5);
    wait_seq(300);
    random_accepts(1000, 1, crossings == 0 ? 100 : crossings);
    drain();
    commit_strip_settings(3, 1, 0, 1, 2);
    random_accepts(1000, 1, crossings == 0 ? 100 : crossings);
    drain();
    finish();
    if (scoreboard.total_truncated() == 0) bcp_error("no accept was truncated");
    if (scoreboard.total_lost() == 0) bcp_error("no accept was lost");
    if (scoreboard.truncated_by_strips == 0)
      bcp_error("no accept was truncated by its strip entries alone");
    $display("every crossing: %0d accepts, %0d truncated (%0d short by the strip entries), %0d lost",
             model.accepts, scoreboard.total_truncated(), scoreboard.truncated_by_strips,
             scoreboard.total_lost());
  endtask

  // strip slices of disabled links: five words with every link off, and only the enabled links'
  // status and groups with a mix
  task strip_disabled();
    bit [9:0] mixed = 10'h2A5;
    int unsigned target, first_mixed;
    int unsigned slices_off = 0, slices_mixed = 0;
    bcp_tables mixed_tables;
    start(16);
    env.strips.strips.mode = STRIPS_RANDOM;
    env.strips.set_active(all_strips);
    for (int j = 0; j < 10; j++) env.strips.set_skew(j, 3 * j);
    commit_strip_settings(1, 2, 0, 1, 3);
    env.timing.min_accept_spacing = 3;
    env.timing.request_accept(8);
    env.wait_crossings(40);

    write(AddrStripEnable, mixed);
    arm_expect(target, 5, 1);
    wait_commit_done();
    mixed_tables = env.rt_model.active.copy();
    first_mixed = env.timing.next_seq;
    env.wait_crossings(4);
    env.timing.request_accept(8);
    env.wait_crossings(40);
    finish();

    foreach (scoreboard.log[i]) begin
      bcp_ro_event e = scoreboard.log[i].expected;
      bcp_word_t words[$] = scoreboard.log[i].seen.words;
      bit is_mixed = e.seq >= first_mixed;
      if (e.truncated) continue;
      for (int k = 0; k < e.strip_slices; k++) begin
        int unsigned index = strip_slice_index(words, k);
        longint seq = longint'(e.seq) - e.tower_offset + k;
        if (model.row_state(seq) != 1) continue;
        if (!is_mixed) begin
          slices_off++;
          if (words[index][38:32] != 0 || words[index+1] != 0 || words[index+2] != 0 ||
              words[index+3] != 0 || words[index+4] != 0)
            bcp_error($sformatf(
                      "crossing %0d, strip slice %0d with every strip link off: %h %h %h %h %h",
                      e.seq,
                      k,
                      words[index],
                      words[index+1],
                      words[index+2],
                      words[index+3],
                      words[index+4]
                      ));
          continue;
        end
        slices_mixed++;
        if (words[index][38:32] != group_words(mixed_tables))
          bcp_error($sformatf(
                    "crossing %0d, strip slice %0d: %0d group words with links %03h on, expected %0d",
                    e.seq,
                    k,
                    words[index][38:32],
                    mixed,
                    group_words(mixed_tables)
                    ));
        for (int j = 0; j < 10; j++) begin
          bit [19:0] field = strip_field(words, k, j);
          if (!mixed[j] && field != 0)
            bcp_error($sformatf(
                      "crossing %0d, strip slice %0d, disabled strip link %0d: field %05h",
                      e.seq,
                      k,
                      j,
                      field
                      ));
          if (mixed[j] && field[19:12] != 8'h07)
            bcp_error($sformatf(
                      "crossing %0d, strip slice %0d, enabled strip link %0d: status %08b",
                      e.seq,
                      k,
                      j,
                      field[19:12]
                      ));
        end
      end
    end
    if (slices_off < 10 || slices_mixed < 10)
      bcp_error($sformatf(
                "%0d strip slices with every link off and %0d with links %03h on, 10 of each needed",
                slices_off,
                slices_mixed,
                mixed
                ));
  endtask

  // stop accepts and wait until the port has sent every event, keeping the backpressure
  task quiesce(int unsigned limit = 40000);
    longint unsigned start_cycle = env.cycle;
    env.timing.accept_per_mille = 0;
    env.wait_crossings(4);
    while ((model.undecided.size() > 0 || model.queued.size() > 0) &&
           env.cycle < start_cycle + limit)
      env.wait_cycles(1);
    if (model.queued.size() > 0) bcp_error("testbench: the readout did not drain");
  endtask

  // random strip traffic, tables and slice counts, every FINE_SLICES value in turn
  task strip_random();
    int unsigned counts[6] = '{3, 0, 5, 1, 4, 2};
    int unsigned per_count[6];
    int unsigned total = crossings == 0 ? 1200 : crossings;
    start(total / 40);
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.strips.strips.mode = STRIPS_SHOWERS;
    env.strips.strips.max_value = 255;
    strip_tables.program_random();
    strip_tables.random_shape();
    env.strips.set_active(all_strips);
    for (int j = 0; j < 10; j++) env.strips.set_skew(j, env.strips.rng.range(25), 30, 20);
    monitor.set_backpressure(30, 3, 10, 60);
    foreach (counts[phase]) begin
      int unsigned jets = $urandom_range(5);
      if (phase > 0) begin
        strip_tables.program_random();
        strip_tables.random_shape();
        strip_tables.random_groups();
      end
      write(AddrStripEnable, phase == 0 ? all_strips : env.strips.rng.range(1023));
      commit_strip_settings($urandom_range(255), $urandom_range(5, 1), $urandom_range(255),
                            $urandom_range(5, 1), counts[phase], jets);
      env.strips.strips.mode = phase % 2 ? STRIPS_RANDOM : STRIPS_SHOWERS;
      env.strips.strips.saturated_per_mille = phase == 4 ? 5 : 0;
      env.timing.min_accept_spacing = 3;
      env.timing.accept_per_mille = 80;
      for (int n = 0; n < total / 60; n++) begin
        int j = env.strips.rng.range(9);
        case (env.strips.rng.range(7))
          0: env.strips.inject(j, FAULT_CRC, env.strips.rng.range(31));
          1: env.strips.inject(j, FAULT_WRONG_BUNCH, env.strips.rng.range(20, 1));
          2: env.strips.inject(j, FAULT_SOF_MISPLACED, env.strips.rng.range(9, 1));
          3: env.strips.inject(j, FAULT_STOP, env.strips.rng.range(3, 1));
          default: ;
        endcase
        env.wait_crossings(10);
      end
      quiesce();
    end
    finish();

    foreach (scoreboard.log[i])
      if (!scoreboard.log[i].expected.truncated)
        per_count[scoreboard.log[i].seen.words[0][50:48]]++;
    foreach (per_count[c])
      if (per_count[c] < 3) bcp_error($sformatf("only %0d events with %0d strip slices", per_count[c], c));
    $display("strip readout: events with 0 to 5 strip slices %0d/%0d/%0d/%0d/%0d/%0d", per_count[0],
             per_count[1], per_count[2], per_count[3], per_count[4], per_count[5]);
  endtask

  // reset inside the strip slices of an event, then a write and a read in the first cycle after it
  task strip_reset();
    bcp_axil_txn first_write, first_read;
    bit [31:0] value;
    start(8);
    strip_sources(all_strips);
    commit_strip_settings(0, 5, 0, 5, 5);
    env.wait_crossings(4);
    monitor.set_backpressure(50);
    env.timing.min_accept_spacing = 2;
    env.timing.request_accept(6);
    env.wait_crossings(14);

    // five tower slices take about 380 words, so word 420 lies in the strip slices
    while (monitor.current.size() < 420) env.wait_cycles(1);
    env.hard_reset(6);
    wait (env.in_reset);
    while (env.reset_cycles > 0) @(env.cycle_done);
    first_write = env.axil.write_nb(AddrFineSlices, 4);
    first_read  = env.axil.read_nb(AddrPipeStatus);
    env.timing.request_accept(1);
    wait (first_write.done && first_read.done);
    $display(
        "first cycle after reset %0d: write presented in %0d, handshake %0d; read presented in %0d, handshake %0d",
        env.reset_release_cycle, first_write.start_cycle, first_write.accept_cycle,
        first_read.start_cycle, first_read.accept_cycle);
    if (first_write.start_cycle != env.reset_release_cycle ||
        first_read.start_cycle != env.reset_release_cycle)
      bcp_error("testbench: the accesses were not presented in the first cycle after reset");
    if (first_write.resp != 2'b00)
      bcp_error($sformatf("FINE_SLICES write in the first cycle after reset: resp %0d",
                          first_write.resp));
    else strip_shadow = 4;
    if (first_read.resp != 2'b00 || first_read.data != 32'h0011_0000)
      bcp_error($sformatf(
                "PIPE_STATUS read in the first cycle after reset: %08h resp %0d, expected 00110000 OKAY",
                first_read.data,
                first_read.resp
                ));
    read(AddrFineSlices, value);
    if (value != 4) bcp_error($sformatf("FINE_SLICES reads %0d after the write, expected 4", value));
    read(AddrStripEnable, value);
    if (value != 0) bcp_error($sformatf("STRIP_ENABLE reads %03h after reset, expected 0", value));
    if (monitor.cut_events == 0) bcp_error("testbench: reset did not cut an event");

    // four strip slices of disabled links, then of enabled ones
    env.wait_crossings(20);
    commit_strip_settings(1, 2, 0, 1, 4);
    env.timing.request_accept(4);
    env.wait_crossings(20);
    strip_sources(all_strips);
    commit_strip_settings(1, 2, 0, 1, 4);
    env.wait_crossings(4);
    env.timing.request_accept(4);
    env.wait_crossings(40);
    finish();
  endtask

  // the acceptance load of ro_acceptance with one strip slice
  task acceptance_strips();
    int unsigned with_strips = 0;
    start(20);
    strip_sources(all_strips);
    commit_strip_settings(1, 3, 2, 5, 1);
    monitor.set_backpressure(20);
    acceptance_load(crossings == 0 ? 100000 : crossings);
    finish();
    if (scoreboard.total_lost() != 0)
      bcp_error($sformatf("%0d accepts lost under the acceptance load", scoreboard.total_lost()));
    check_acceptance_spacing();
    foreach (scoreboard.log[i]) begin
      bit [23:0] number = scoreboard.log[i].seen.words[0][23:0];
      if (scoreboard.log[i].seen.words[0][50:48] == 1) with_strips++;
      if (i > 0 && number != scoreboard.log[i-1].seen.words[0][23:0] + 24'd1)
        bcp_error($sformatf("event %0d follows event %0d at the port", number,
                            scoreboard.log[i-1].seen.words[0][23:0]));
    end
    if (scoreboard.log.size() != model.accepts)
      bcp_error($sformatf("%0d events left the port for %0d accepts", scoreboard.log.size(),
                          model.accepts));
    if (with_strips < min_events)
      bcp_error($sformatf("only %0d events carried a strip slice", with_strips));
    $display("acceptance: port utilization %0.4f, truncated fraction %0.6f",
             scoreboard.utilization(), scoreboard.truncated_fraction());
    $display(
        "acceptance with strip slices: %0d events with a strip slice, %0d truncated of %0d queued, %0d accepts met busy",
        with_strips, scoreboard.total_truncated(), scoreboard.total_queued(),
        scoreboard.accepts_while_busy);
  endtask
endclass
