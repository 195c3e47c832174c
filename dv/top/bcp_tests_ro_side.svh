class bcp_tests_ro_side extends bcp_tests_ro;
  int unsigned side_shadow;
  int unsigned side_delay;
  bit [1:0] side_inputs;
  int side_slack = 4;

  localparam bit [17:0] AddrSideEnable = 18'h03000;
  localparam bit [17:0] AddrSideDelay = 18'h03004;
  localparam bit [17:0] AddrChipId = 18'h03008;
  localparam bit [17:0] AddrSideSlices = 18'h0A01C;
  localparam bit [17:0] AddrSidePipeStatus = 18'h0A020;
  localparam int unsigned SideSliceWords = 9;

  function new(bcp_env env);
    super.new(env);
  endfunction

  task run(string name);
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 0;
    case (name)
      "ro_side_slices": side_slices();
      "ro_side_wrap": side_wrap();
      "ro_side_delay_change": side_delay_change();
      "ro_side_acceptance": side_acceptance();
      "ro_side_arm": side_arm();
      "ro_side_reset": side_reset();
      default: bcp_error($sformatf("unknown readout test %s", name));
    endcase
  endtask

  // settings and side sources

  task write_side_slices(int unsigned count);
    write(AddrSideSlices, count);
    side_shadow = count;
  endtask

  // side release latency of the crossings after the next commit
  function int unsigned side_latency();
    return env.rt_model.shadow.latency + 39 + side_delay;
  endfunction

  // random side lists on the given inputs, enabled in the shadow for the next commit, each input
  // with its frames side_slack cycles ahead of the latest arrival the side release allows
  task side_sources(bit [1:0] inputs, int unsigned chip_id = 7);
    side_inputs = inputs;
    env.side_driver.set_active(inputs);
    for (int k = 0; k < 2; k++)
      if (inputs[k]) env.side_driver.set_slack(k, side_latency(), side_slack);
    write(AddrSideEnable, inputs);
    write(AddrChipId, chip_id);
  endtask

  // a new SIDE_DELAY for the next commit; the sending chips move with it from the target crossing
  task write_side_delay(int unsigned value, int unsigned target_bunch = 0, bit follow = 0);
    write(AddrSideDelay, value);
    side_delay = value;
    if (follow)
      for (int k = 0; k < 2; k++)
        if (side_inputs[k])
          env.side_driver.switch_skew(k, target_bunch, side_latency() - 3 - side_slack);
  endtask

  task check_side_pipe_status(int unsigned count);
    bit [31:0] value;
    read(AddrSidePipeStatus, value);
    if (value != count)
      bcp_error($sformatf(
                "SIDE_PIPE_STATUS %08h after committing %0d side slices, expected %08h",
                value,
                count,
                count
                ));
  endtask

  // a new SIDE_DELAY, when given, moves the sending chips from the target crossing on
  task commit_side_settings(int unsigned tower_offset, int unsigned tower_slices,
                            int unsigned result_offset, int unsigned result_slices,
                            int unsigned sides, int jets = -1, int delay = -1);
    int unsigned target;
    bit [1:0] resp;
    write_settings(tower_offset, tower_slices, result_offset, result_slices);
    write_side_slices(sides);
    if (jets >= 0) write_jet_slices(jets);
    if (delay < 0) arm(target);
    else begin
      target = bcp_bunch_add(env.timing.last_bunch, 5);
      write_side_delay(delay, target, 1);
      write(AddrCommitTarget, target);
      env.axil.write(AddrCommitCtrl, 1, resp);
      if (resp != 2'b00)
        bcp_error($sformatf("ARM for bunch %0d refused at bunch %0d", target, env.timing.last_bunch
                  ));
    end
    wait_commit_done();
    check_pipe_status(tower_offset, tower_slices, result_offset, result_slices, jet_shadow);
    check_side_pipe_status(sides);
  endtask

  // stop accepts and wait until the port has sent every event, keeping the backpressure
  task quiesce(int unsigned limit = 60000);
    longint unsigned start_cycle = env.cycle;
    env.timing.accept_per_mille = 0;
    env.wait_crossings(4);
    while ((model.undecided.size() > 0 || model.queued.size() > 0) &&
           env.cycle < start_cycle + limit)
      env.wait_cycles(1);
    if (model.queued.size() > 0) bcp_error("testbench: the readout did not drain");
  endtask

  // seen events

  function int unsigned side_slice_index(bcp_word_t words[$], int unsigned k);
    int unsigned index = 1;
    for (int t = 0; t < words[0][38:36] + words[0][50:48] && index < words.size(); t++)
    index += 5 + words[index][38:32];
    return index + 10 * words[0][41:39] + 6 * words[0][47:45] + SideSliceWords * k;
  endfunction

  // events in accept order, each once, and as many as were accepted
  function void check_event_order();
    foreach (scoreboard.log[i]) begin
      bit [23:0] number = scoreboard.log[i].seen.words[0][23:0];
      if (i > 0 && number != scoreboard.log[i-1].seen.words[0][23:0] + 24'd1)
        bcp_error($sformatf(
                  "event %0d follows event %0d at the port",
                  number,
                  scoreboard.log[i-1].seen.words[0][23:0]
                  ));
    end
    if (scoreboard.log.size() != model.accepts - model.lost)
      bcp_error($sformatf(
                "%0d events left the port for %0d accepts, %0d of them lost",
                scoreboard.log.size(),
                model.accepts,
                model.lost
                ));
  endfunction

  function int unsigned events_with_sides(int unsigned count);
    int unsigned n = 0;
    foreach (scoreboard.log[i])
    if (!scoreboard.log[i].expected.truncated && scoreboard.log[i].seen.words[0][53:51] == count)
      n++;
    return n;
  endfunction

  // ro_side_slices

  // every side slice count with side inputs on, at a side delay that holds each event for several
  // crossings while its side rows are written
  task side_slices();
    // result offset, result slices, side slices
    int unsigned settings [5] [3] = '{'{2, 5, 1}, '{0, 2, 2}, '{4, 5, 3}, '{3, 4, 4}, '{1, 5, 5}};
    int unsigned per_count[6];
    start(60);
    write_side_delay(130);
    side_sources(2'b11);
    monitor.set_backpressure(20);
    foreach (settings[i]) begin
      if (i > 0) quiesce();
      commit_side_settings(1, 1, settings[i][0], settings[i][1], settings[i][2]);
      random_accepts(60, 3, crossings == 0 ? 300 : crossings);
    end
    finish();
    check_event_order();

    foreach (settings[i]) begin
      per_count[i] = events_with_sides(settings[i][2]);
      if (per_count[i] < 5)
        bcp_error($sformatf("only %0d events with %0d side slices", per_count[i], settings[i][2]));
    end
    if (scoreboard.side_written_slices == 0) bcp_error("no side slice of a written side row");
    if (env.side_scoreboard.used_frames[0] == 0 || env.side_scoreboard.used_frames[1] == 0)
      bcp_error("testbench: a side input was never used in the merge");
    $display("side slices: events with 1 to 5 side slices %0d/%0d/%0d/%0d/%0d", per_count[0],
             per_count[1], per_count[2], per_count[3], per_count[4]);
  endtask

  // ro_side_wrap

  // side slices across row 255 to row 0 and before the first crossing, with the side rows written
  // 315 cycles after the result rows
  task side_wrap();
    // tower offset, tower slices, result offset, result slices, side slices
    int unsigned settings[4][5] = '{
        '{0, 1, 255, 5, 5},
        '{255, 1, 0, 5, 5},
        '{1, 1, 254, 5, 3},
        '{254, 1, 1, 2, 2}
    };
    int unsigned straddling[4];
    int unsigned before_first = 0;
    start(20);
    write_side_delay(300);
    side_sources(2'b11);
    for (int i = 0; i < 4; i++) begin
      int unsigned base = 256 * (i + 2);
      if (i > 0) quiesce();
      commit_side_settings(settings[i][0], settings[i][1], settings[i][2], settings[i][3],
                           settings[i][4]);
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
    check_event_order();

    foreach (scoreboard.log[i]) begin
      bcp_ro_event e = scoreboard.log[i].expected;
      bit last_row = 0, first_row = 0;
      if (e.truncated || e.side_slices == 0) continue;
      if (longint'(e.seq) < e.result_offset) before_first++;
      for (int k = 0; k < e.side_slices; k++) begin
        longint seq = longint'(e.seq) - e.result_offset + k;
        if (seq >= 0 && seq % 256 == 255 && model.side_row_state(seq) == 1) last_row = 1;
        if (seq >= 0 && seq % 256 == 0 && model.side_row_state(seq) == 1) first_row = 1;
      end
      if (!(last_row && first_row)) continue;
      for (int s = 0; s < 4; s++)
      if (e.result_offset == settings[s][2] && e.side_slices == settings[s][4]) straddling[s]++;
    end
    foreach (straddling[s])
      if (straddling[s] == 0)
        bcp_error($sformatf(
                  "no event with result offset %0d has side slices of written rows 255 and 0",
                  settings[s][2]
                  ));
    if (before_first == 0) bcp_error("no event has side slices before the first crossing");
  endtask

  // ro_side_delay_change

  // accepts whose side slices reach the crossings before and after the token crossing of a
  // SIDE_DELAY commit, here offsets from the token crossing
  int accept_offsets[$] = '{-58, -55, -53, -50, -40, -27, -14, -4, -2, 0, 2, 5, 9};

  // SIDE_DELAY from 511 to 0 and back to 511 while accepts come in; the sending chips follow the
  // change from the token crossing on
  task side_delay_change();
    int unsigned drops_before;
    start(20);
    write_side_delay(511);
    side_sources(2'b11);
    commit_side_settings(1, 1, 2, 5, 5);
    env.wait_crossings(60);

    drops_before = model.side_drops;
    delay_commit(0, 52);
    if (model.side_drops - drops_before != 52)
      bcp_error($sformatf(
                "SIDE_DELAY 511 to 0 dropped %0d side releases, 52 expected",
                model.side_drops - drops_before
                ));
    env.wait_crossings(20);

    drops_before = model.side_drops;
    delay_commit(511, 0);
    if (model.side_drops != drops_before)
      bcp_error($sformatf(
                "SIDE_DELAY 0 to 511 dropped %0d side releases, none expected",
                model.side_drops - drops_before
                ));
    finish();
    check_event_order();
    if (scoreboard.total_lost() != 0 || scoreboard.total_truncated() != 0)
      bcp_error($sformatf(
                "%0d accepts lost and %0d truncated across the SIDE_DELAY changes",
                scoreboard.total_lost(),
                scoreboard.total_truncated()
                ));
    if (scoreboard.side_dropped_slices == 0)
      bcp_error("no event holds the side slice of a dropped side release");
  endtask

  // one SIDE_DELAY commit with accepts around its token crossing T; the side frames of T and of
  // the last crossing kept on the old delay leave in the cycles of the examples of Side delay
  // changes, with the crossings in between dropped
  task delay_commit(int unsigned value, int unsigned dropped);
    int unsigned ahead = 70;
    int unsigned target, token_seq;
    int unsigned old_delay = side_delay;
    bit [1:0] resp;
    longint unsigned release_cycle;

    target = bcp_bunch_add(env.timing.last_bunch, ahead);
    token_seq = env.timing.next_seq - 1 + ahead;
    write_side_delay(value, target, 1);
    write(AddrCommitTarget, target);
    env.axil.write(AddrCommitCtrl, 1, resp);
    if (resp != 2'b00) bcp_error($sformatf("ARM of the SIDE_DELAY %0d commit refused", value));
    foreach (accept_offsets[i]) begin
      accept_at_seq(token_seq + accept_offsets[i]);
      wait_seq(token_seq + accept_offsets[i]);
    end
    wait_commit_done();
    env.wait_cycles(old_delay + value + 700);

    if (!model.rows.exists(token_seq)) begin
      bcp_error($sformatf("testbench: token crossing %0d has no row", token_seq));
      return;
    end
    release_cycle = model.rows[token_seq].release_cycle;
    check_side_word0(token_seq, release_cycle + 55 + value, "the token crossing");
    for (int j = 1; j <= 60; j++) begin
      int unsigned seq = token_seq - j;
      bit gone = j <= dropped;
      if (gone != model.side_dropped.exists(seq) || gone == model.side_rows.exists(seq))
        bcp_error($sformatf(
                  "crossing T - %0d of the SIDE_DELAY %0d to %0d commit: %s, expected %s",
                  j,
                  old_delay,
                  value,
                  model.side_rows.exists(
                      seq
                  ) ? "side row written" : "no side row",
                  gone ? "dropped" : "sent"
                  ));
    end
    check_side_word0(token_seq - dropped - 1,
                     longint'(release_cycle) - 10 * (dropped + 1) + 55 + old_delay,
                     "the last crossing on the old delay");
  endtask

  function void check_side_word0(int unsigned seq, longint unsigned expected, string what);
    if (!model.side_rows.exists(seq)) bcp_error($sformatf("%s (%0d) has no side row", what, seq));
    else if (model.side_rows[seq].written - 9 != expected)
      bcp_error($sformatf(
                "side frame of %s (%0d): word 0 in cycle %0d, expected %0d",
                what,
                seq,
                model.side_rows[seq].written - 9,
                expected
                ));
  endfunction

  // ro_side_acceptance

  // the load of ro_acceptance with three tower, five result and five side slices, at SIDE_DELAY 0
  // and then 511, then a source that stops on busy
  task side_acceptance();
    int unsigned with_sides = 0;
    int unsigned phase_crossings = crossings == 0 ? 50000 : crossings;
    int unsigned truncated_before, busy_before;
    start(20);
    side_sources(2'b11);
    commit_side_settings(1, 3, 2, 5, 5);
    monitor.set_backpressure(20);
    acceptance_load(phase_crossings);
    quiesce();
    commit_side_settings(1, 3, 2, 5, 5, -1, 511);
    acceptance_load(phase_crossings);

    // a source that accepts every crossing and stops while busy, so the side slices held for 53
    // crossings fill the result store; busy must rise before any accept is truncated or lost
    truncated_before = model.truncated;
    busy_before = scoreboard.busy_cycles;
    env.timing.min_accept_spacing = 1;
    busy_follower = 1;
    fork
      follow_busy();
    join_none
    env.wait_crossings(crossings == 0 ? 400 : crossings / 5);
    busy_follower = 0;
    env.wait_crossings(2);
    finish();
    if (scoreboard.busy_cycles == busy_before)
      bcp_error("readout_busy never rose for the busy source");
    if (model.truncated != truncated_before)
      bcp_error($sformatf(
                "%0d accepts truncated although the source stopped on busy",
                model.truncated - truncated_before
                ));
    check_event_order();
    if (scoreboard.total_lost() != 0)
      bcp_error($sformatf("%0d accepts lost under the acceptance load", scoreboard.total_lost()));
    check_acceptance_spacing();
    with_sides = events_with_sides(5);
    if (with_sides < min_events)
      bcp_error($sformatf("only %0d events carried five side slices", with_sides));
    $display("acceptance: port utilization %0.4f, truncated fraction %0.6f",
             scoreboard.utilization(), scoreboard.truncated_fraction());
    $display(
        "acceptance with side slices: %0d events with five side slices, %0d truncated of %0d queued, %0d accepts met busy, %0d of them truncated short only by the side entries",
        with_sides, scoreboard.total_truncated(), scoreboard.total_queued(),
        scoreboard.accepts_while_busy, scoreboard.truncated_by_sides);
  endtask

  // ro_side_arm

  // ARM refused while the shadow SIDE_SLICES is above the shadow RESULT_SLICES, then the margin
  // that the shadow side slices add with the stores nearly full, and an accept on the target
  task side_arm();
    int unsigned target;
    bcp_ro_log   entry;
    start(47);
    side_sources(2'b01);
    commit_side_settings(1, 1, 2, 5, 0);

    // side slices above result slices, in either order of the two writes
    write_side_slices(3);
    write(AddrResultSlices, 2);
    arm_expect(target, 6, 0);
    write(AddrResultSlices, 3);
    write_side_slices(4);
    arm_expect(target, 6, 0);
    write_side_slices(3);
    arm_expect(target, 6, 1);
    wait_commit_done();
    check_side_pipe_status(3);
    write(AddrResultSlices, 5);
    write_side_slices(0);
    arm_expect(target, 6, 1);
    wait_commit_done();
    check_side_pipe_status(0);
    quiesce();

    // 46 events of five result entries leave 26 free; the shadow counts take ten entries an
    // accept, so the margin of BUSY_EVENTS 2 is 30
    monitor.hold_off = 1;
    env.timing.min_accept_spacing = 1;
    env.timing.request_accept(46);
    env.wait_crossings(56);
    if (model.queued.size() != 46 || model.result_free != 26)
      bcp_error($sformatf(
                "testbench: %0d events queued and %0d result entries free, 46 and 26 planned",
                model.queued.size(),
                model.result_free
                ));
    if (env.vif.readout_busy !== 1'b0) bcp_error("readout_busy high before the commit is armed");
    write_side_slices(5);
    env.wait_cycles(4);
    arm_expect(target, 6, 0);
    release_one_event();
    arm_expect(target, 12, 1);
    env.wait_cycles(4);
    if (env.vif.readout_busy !== 1'b0)
      bcp_error("readout_busy high while the stores hold the margin for the larger counts");

    // one more accept while armed raises busy on the shadow side slices
    env.timing.request_accept(1);
    env.wait_crossings(4);
    if (model.result_free != 26)
      bcp_error(
          $sformatf(
          "testbench: %0d result entries free after the extra accept, 26 planned", model.result_free
          ));
    if (env.vif.readout_busy !== 1'b1)
      bcp_error("readout_busy low with the stores short of the margin of the shadow side slices");
    while (env.timing.source_bunch != bcp_bunch_add(target, -1)) env.wait_cycles(1);
    env.timing.request_accept(1);
    wait_commit_done();
    env.wait_crossings(4);
    monitor.hold_off = 0;
    finish();
    check_event_order();

    entry = find_event_bunch(target);
    if (entry == null) bcp_error($sformatf("no event for the target crossing, bunch %0d", target));
    else if (entry.seen.words[0][42]) bcp_error("the accept in the target crossing was truncated");
    else if (entry.seen.words[0][53:51] != 5)
      bcp_error($sformatf(
                "target accept has %0d side slices, committed 5", entry.seen.words[0][53:51]));
    if (scoreboard.arm_refused_short != 1 || scoreboard.arm_accepted_near != 1)
      bcp_error($sformatf(
                "ARM refused short %0d times and accepted near the margin %0d times, 1 and 1 planned",
                scoreboard.arm_refused_short,
                scoreboard.arm_accepted_near
                ));
  endtask

  // ro_side_reset

  // reset while events with side slices are in the port and side frames of released crossings are
  // still to come, then SIDE_SLICES and SIDE_PIPE_STATUS from reset and the side slices again
  task side_reset();
    bit [31:0] value;
    start(8);
    write_side_delay(200);
    side_sources(2'b11);
    commit_side_settings(0, 2, 0, 5, 5);
    monitor.set_backpressure(50);
    env.timing.min_accept_spacing = 2;
    env.timing.request_accept(6);
    env.wait_crossings(30);
    while (monitor.current.size() < 20) env.wait_cycles(1);
    if (model.side_due_seq.size() == 0)
      bcp_error("testbench: no side frame owed when the reset comes");

    env.hard_reset(6);
    wait (env.in_reset);
    while (env.in_reset) env.wait_cycles(1);
    side_shadow = 0;
    side_delay  = 0;
    side_inputs = 0;
    env.side_driver.set_active(0);
    if (monitor.cut_events == 0) bcp_error("testbench: reset did not cut an event");
    read(AddrSideSlices, value);
    if (value != 0) bcp_error($sformatf("SIDE_SLICES reads %0d after reset", value));
    check_side_pipe_status(0);
    read(AddrSideDelay, value);
    if (value != 0) bcp_error($sformatf("SIDE_DELAY reads %0d after reset", value));

    // events after reset: side slices of the own list alone, then of both inputs
    env.wait_crossings(20);
    commit_side_settings(1, 1, 1, 3, 3);
    env.timing.request_accept(4);
    env.wait_crossings(30);
    write_side_delay(60);
    side_sources(2'b11);
    commit_side_settings(1, 1, 1, 3, 3);
    env.timing.request_accept(6);
    env.wait_crossings(40);
    finish();
    check_event_order();
    if (events_with_sides(3) < 8)
      bcp_error($sformatf("only %0d events with three side slices after reset", events_with_sides(3)
                ));
  endtask
endclass
