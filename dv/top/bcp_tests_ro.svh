class bcp_tests_ro;
  bcp_env env;
  bcp_ro_model model;
  bcp_ro_monitor monitor;
  bcp_ro_scoreboard scoreboard;
  int unsigned seed;
  int unsigned min_events;
  int unsigned crossings;
  bit busy_follower;
  int unsigned jet_shadow;
  int unsigned strip_shadow;

  localparam bit [17:0] AddrTowerOffset = 18'h0A000;
  localparam bit [17:0] AddrResultOffset = 18'h0A004;
  localparam bit [17:0] AddrTowerSlices = 18'h0A008;
  localparam bit [17:0] AddrResultSlices = 18'h0A00C;
  localparam bit [17:0] AddrPipeStatus = 18'h0A010;
  localparam bit [17:0] AddrJetSlices = 18'h0A014;
  localparam bit [17:0] AddrFineSlices = 18'h0A018;
  localparam bit [17:0] AddrLatency = 18'h02000;
  localparam bit [17:0] AddrJetSize = 18'h0C400;
  localparam bit [17:0] AddrBusyEvents = 18'h0A100;
  localparam bit [17:0] AddrRoStatus = 18'h0A104;
  localparam bit [17:0] AddrEvents = 18'h0A108;
  localparam bit [17:0] AddrTruncated = 18'h0A10C;
  localparam bit [17:0] AddrLost = 18'h0A110;
  localparam bit [17:0] AddrBusyCycles = 18'h0A114;
  localparam bit [17:0] AddrCommitTarget = 18'h00020;
  localparam bit [17:0] AddrCommitCtrl = 18'h00024;
  localparam bit [17:0] AddrCommitStatus = 18'h00028;
  localparam bit [17:0] AddrControl = 18'h00008;
  localparam bit [17:0] AddrScratch = 18'h0003C;
  localparam bit [17:0] AddrAcceptCount = 18'h00034;
  localparam bit [17:0] AddrId = 18'h00000;

  function new(bcp_env env);
    this.env = env;
    model = env.ro_model;
    monitor = env.ro_monitor;
    scoreboard = env.ro_scoreboard;
  endfunction

  // register access

  task write(bit [17:0] addr, bit [31:0] data);
    bit [1:0] resp;
    env.axil.write(addr, data, resp);
    if (resp != 2'b00)
      bcp_error($sformatf("write 0x%05h = %08h: resp %0d, expected OKAY", addr, data, resp));
  endtask

  task read(bit [17:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    env.axil.read(addr, data, resp);
    if (resp != 2'b00) bcp_error($sformatf("read 0x%05h: resp %0d", addr, resp));
  endtask

  task write_settings(int unsigned tower_offset, int unsigned tower_slices,
                      int unsigned result_offset, int unsigned result_slices);
    write(AddrTowerOffset, tower_offset);
    write(AddrTowerSlices, tower_slices);
    write(AddrResultOffset, result_offset);
    write(AddrResultSlices, result_slices);
  endtask

  // arm a commit a few crossings ahead; returns the target bunch
  task arm(output int unsigned target, input int ahead = 5);
    bit [1:0] resp;
    target = bcp_bunch_add(env.timing.last_bunch, ahead);
    write(AddrCommitTarget, target);
    env.axil.write(AddrCommitCtrl, 1, resp);
    if (resp != 2'b00)
      bcp_error($sformatf("ARM for bunch %0d refused at bunch %0d", target, env.timing.last_bunch));
  endtask

  task wait_commit_done();
    longint unsigned start = env.cycle;
    while (env.rt_model.commit_pending && env.cycle < start + 2000) env.wait_cycles(1);
    if (env.rt_model.commit_pending) bcp_error("commit did not complete in the model");
    env.wait_cycles(4);
    for (int i = 0; i < 20; i++) begin
      bit [31:0] status;
      read(AddrCommitStatus, status);
      if (!status[1]) return;
      env.wait_cycles(10);
    end
    bcp_error("COMMIT_STATUS still shows the commit pending");
  endtask

  // a negative jet count leaves JET_SLICES as it is
  task commit_settings(int unsigned tower_offset, int unsigned tower_slices,
                       int unsigned result_offset, int unsigned result_slices, int jets = -1);
    int unsigned target;
    write_settings(tower_offset, tower_slices, result_offset, result_slices);
    if (jets >= 0) write_jet_slices(jets);
    arm(target);
    wait_commit_done();
    check_pipe_status(tower_offset, tower_slices, result_offset, result_slices, jet_shadow);
  endtask

  task write_jet_slices(int unsigned count);
    write(AddrJetSlices, count);
    jet_shadow = count;
  endtask

  task check_pipe_status(int unsigned tower_offset, int unsigned tower_slices,
                         int unsigned result_offset, int unsigned result_slices,
                         int unsigned jet_slices);
    bit [31:0] value;
    read(AddrPipeStatus, value);
    if (value != {1'b0, strip_shadow[2:0], 1'b0, jet_slices[2:0], 1'b0, result_slices[2:0], 1'b0,
                  tower_slices[2:0], result_offset[7:0], tower_offset[7:0]})
      bcp_error($sformatf(
                "PIPE_STATUS %08h after committing offsets %0d/%0d, slices %0d/%0d/%0d, strip slices %0d",
                value,
                tower_offset,
                result_offset,
                tower_slices,
                result_slices,
                jet_slices,
                strip_shadow
                ));
  endtask

  // the crossing planned after the next one gets the accept
  task accept_at_seq(int unsigned seq);
    while (env.timing.next_seq + 1 < seq) env.wait_cycles(1);
    if (env.timing.next_seq + 1 != seq)
      bcp_error($sformatf("testbench: crossing %0d already planned", seq));
    env.timing.request_accept(1);
  endtask

  task wait_seq(int unsigned seq);
    while (env.timing.next_seq < seq) env.wait_cycles(1);
  endtask

  task random_accepts(int unsigned per_mille, int unsigned spacing, int unsigned count);
    env.timing.min_accept_spacing = spacing;
    env.timing.accept_per_mille   = per_mille;
    env.wait_crossings(count);
    env.timing.accept_per_mille = 0;
  endtask

  // acceptance load
  int unsigned load_accepts, spacing_sum, spacings, shortest_spacing = '1;

  // accepts drawn one in 37 from the fourth crossing after the last one on, with the spacing of
  // each accept from the one before it in the same call measured on the recorded crossings
  task acceptance_load(int unsigned count);
    int unsigned accepts = env.timing.accept_count;
    int unsigned last_seq;
    bit have_last = 0;
    env.max_cycles += 10 * count;
    env.timing.min_accept_spacing = 4;
    env.timing.accept_one_in = 37;
    repeat (10 * count) begin
      env.wait_cycles(1);
      if (env.timing.accept_count != accepts) begin
        int unsigned seq = env.timing.next_seq - 1;
        accepts = env.timing.accept_count;
        load_accepts++;
        if (have_last) begin
          spacing_sum += seq - last_seq;
          spacings++;
          if (seq - last_seq < shortest_spacing) shortest_spacing = seq - last_seq;
        end
        last_seq  = seq;
        have_last = 1;
      end
    end
    env.timing.accept_one_in = 0;
  endtask

  // The spacing of the load is 3 plus a geometric count of mean 37, so it has mean 40 and standard
  // deviation sqrt(36 * 37) = 36.5 crossings. A draw of 1 in 40 would have mean 43 and deviation
  // sqrt(39 * 40) = 39.5. Over the 100,000 crossings of a run, about 2,500 spacings, the measured
  // mean deviates by 0.73 for the load and by 0.82 for a 1-in-40 draw (2,330 spacings). The limits
  // 38.5 and 41.5 are 2.05 deviations from 40, which a correct run misses once in 25 seeds, and 1.83
  // below 43, which a 1-in-40 draw meets once in 30. Fewer than 2,200 spacings cannot tell the two
  // apart.
  function void check_acceptance_spacing();
    real mean = spacings == 0 ? 0.0 : real'(spacing_sum) / spacings;
    $display("acceptance: %0d accepts, %0d spacings of mean %0.3f crossings, shortest %0d",
             load_accepts, spacings, mean, shortest_spacing);
    if (spacings < 2200)
      bcp_error($sformatf("only %0d accept spacings measured, 2200 needed", spacings));
    else if (mean < 38.5 || mean > 41.5)
      bcp_error($sformatf("mean accept spacing %0.3f crossings, 40 +- 1.5 expected", mean));
    if (shortest_spacing < 4)
      bcp_error($sformatf("accepts %0d crossings apart, at least 4 expected", shortest_spacing));
  endfunction

  // accept source that stops while readout_busy is high
  task follow_busy();
    while (busy_follower) begin
      env.timing.accept_per_mille = env.vif.readout_busy === 1'b1 ? 0 : 1000;
      env.wait_cycles(1);
    end
    env.timing.accept_per_mille = 0;
  endtask

  // stop accepts, open the port and wait until every event has left
  task drain(int unsigned limit = 40000);
    longint unsigned start = env.cycle;
    env.timing.accept_per_mille = 0;
    env.timing.accept_requests = 0;
    monitor.hold_off = 0;
    monitor.set_backpressure(0);
    env.wait_crossings(4);
    while ((model.undecided.size() > 0 || model.queued.size() > 0 || scoreboard.seen.size() > 0)
           && env.cycle < start + limit)
      env.wait_cycles(1);
    env.wait_crossings(2);
    scoreboard.final_check();
  endtask

  // counters and idle status against the model
  task check_registers();
    bit [31:0] value;
    read(AddrEvents, value);
    if (value != model.freed)
      bcp_error($sformatf("EVENTS reads %0d, %0d events left the port", value, model.freed));
    read(AddrTruncated, value);
    if (value != model.truncated)
      bcp_error($sformatf("TRUNCATED reads %0d, expected %0d", value, model.truncated));
    read(AddrLost, value);
    if (value != model.lost)
      bcp_error($sformatf("LOST reads %0d, expected %0d", value, model.lost));
    read(AddrBusyCycles, value);
    if (value != scoreboard.busy_cycles_since_reset)
      bcp_error($sformatf(
                "BUSY_CYCLES reads %0d, readout_busy was high in %0d cycles",
                value,
                scoreboard.busy_cycles_since_reset
                ));
    read(AddrAcceptCount, value);
    if (value != model.accepts)
      bcp_error($sformatf("ACCEPT_COUNT reads %0d, expected %0d", value, model.accepts));
    read(AddrRoStatus, value);
    if (value != 32'h01004000)
      bcp_error($sformatf("RO_STATUS reads %08h when idle, expected 01004000", value));
  endtask

  task finish();
    drain();
    check_registers();
    if (scoreboard.events_checked() < min_events)
      bcp_error(
          $sformatf(
          "only %0d readout events checked, test needs %0d", scoreboard.events_checked(), min_events
          ));
  endtask

  task start(int unsigned events);
    min_events = events;
    void'($urandom(seed));
    model.rt = env.rt_model;
    env.start();
    env.wait_crossings(30);
  endtask

  // the last compared event of the crossing, or null
  function bcp_ro_log find_event(int unsigned seq);
    for (int i = scoreboard.log.size() - 1; i >= 0; i--)
    if (scoreboard.log[i].expected.seq == seq) return scoreboard.log[i];
    return null;
  endfunction

  function bcp_ro_log find_event_bunch(int unsigned bunch);
    for (int i = scoreboard.log.size() - 1; i >= 0; i--)
    if (scoreboard.log[i].expected.bunch == bunch) return scoreboard.log[i];
    return null;
  endfunction

  task run(string name);
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 0;
    case (name)
      "ro_acceptance": acceptance();
      "ro_wrap": wrap();
      "ro_every_crossing": every_crossing();
      "ro_burst": burst();
      "ro_commit_accept": commit_accept();
      "ro_crc_accept": crc_accept();
      "ro_release_gap": release_gap();
      "ro_map_version": map_version();
      "ro_reset": reset_in_event();
      "ro_backpressure": backpressure();
      "ro_bunch_wrap": bunch_wrap();
      "ro_arm_margin": arm_margin();
      "ro_acceptance_jets": acceptance_jets();
      "ro_jet_slices": jet_slices();
      "ro_jet_wrap": jet_wrap();
      "ro_jet_commit_accept": jet_commit_accept();
      "ro_jet_crc": jet_crc();
      "ro_jet_burst": jet_burst();
      "ro_queue_full": queue_full();
      default: bcp_error($sformatf("unknown readout test %s", name));
    endcase
  endtask

  task acceptance();
    start(20);
    commit_settings(1, 3, 2, 5);
    monitor.set_backpressure(20);
    acceptance_load(crossings == 0 ? 100000 : crossings);
    finish();
    if (scoreboard.total_lost() != 0)
      bcp_error($sformatf("%0d accepts lost under the acceptance load", scoreboard.total_lost()));
    check_acceptance_spacing();
    $display("acceptance: port utilization %0.4f, truncated fraction %0.6f",
             scoreboard.utilization(), scoreboard.truncated_fraction());
  endtask

  // The port held closed with an accept every fourth crossing and one tower and one result slice,
  // so the first 64 events fill the event queue and the tower store exactly. The 16 accepts after
  // them find the queue full and are lost, and the first event accepted once the port has drained
  // carries the flag.
  task queue_full();
    bit [31:0] value;
    bcp_ro_log first_after;
    int unsigned queued = 64;
    int unsigned extra = 16;
    start(65);
    commit_settings(0, 1, 0, 1);
    monitor.hold_off = 1;
    env.timing.min_accept_spacing = 4;
    env.timing.request_accept(queued + extra);
    while (model.decided < queued + extra) env.wait_cycles(1);
    env.wait_crossings(2);
    read(AddrLost, value);
    if (value != extra)
      bcp_error($sformatf("LOST reads %0d with the queue full, %0d expected", value, extra));
    read(AddrAcceptCount, value);
    if (value != queued + extra)
      bcp_error($sformatf("ACCEPT_COUNT reads %0d, %0d expected", value, queued + extra));
    if (scoreboard.log.size() != 0)
      bcp_error($sformatf("%0d events left the closed port", scoreboard.log.size()));

    // the queued events leave intact, then one more accept
    monitor.hold_off = 0;
    while (model.freed < queued) env.wait_cycles(1);
    env.wait_crossings(4);
    env.timing.request_accept(1);
    while (model.decided < queued + extra + 1) env.wait_cycles(1);
    finish();
    if (scoreboard.log.size() != queued + 1) begin
      bcp_error($sformatf(
                "%0d events left the port, %0d expected", scoreboard.log.size(), queued + 1));
      return;
    end
    for (int i = 0; i < queued; i++) begin
      bcp_word_t head = scoreboard.log[i].seen.words[0];
      if (head[23:0] != i || head[42] || head[43] || head[38:36] != 1 || head[41:39] != 1)
        bcp_error($sformatf(
                  "event %0d at the port has header %016h, event %0d with one tower and one result slice expected",
                  i,
                  head,
                  i
                  ));
    end
    first_after = scoreboard.log[queued];
    if (first_after.seen.words[0][23:0] != queued + extra || !first_after.seen.words[0][43] ||
        first_after.seen.words[0][42])
      bcp_error($sformatf(
                "event after the lost accepts has header %016h, event %0d with the lost flag expected",
                first_after.seen.words[0],
                queued + extra
                ));
    if (scoreboard.total_lost() != extra)
      bcp_error($sformatf("model: %0d accepts lost, %0d expected", scoreboard.total_lost(), extra));
  endtask

  // slices that cross row 255 to row 0, and offsets reaching before the first crossing
  task wrap();
    int unsigned settings[4][4] = '{
        '{0, 1, 255, 5},
        '{255, 5, 0, 1},
        '{255, 1, 0, 5},
        '{0, 5, 255, 1}
    };
    start(20);
    for (int i = 0; i < 4; i++) begin
      int unsigned base = 256 * (i + 2);
      commit_settings(settings[i][0], settings[i][1], settings[i][2], settings[i][3]);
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
  endtask

  // an accept on every crossing, far beyond what the port can carry
  task every_crossing();
    int unsigned settings[3][4] = '{'{0, 1, 0, 1}, '{3, 2, 7, 1}, '{200, 1, 100, 2}};
    start(60);
    for (int i = 0; i < 3; i++) begin
      commit_settings(settings[i][0], settings[i][1], settings[i][2], settings[i][3]);
      random_accepts(1000, 1, crossings == 0 ? 100 : crossings);
      drain();
    end
    finish();
    if (scoreboard.total_truncated() == 0) bcp_error("no accept was truncated");
    if (scoreboard.total_lost() == 0) bcp_error("no accept was lost");
  endtask

  // the source accepts every crossing and stops while busy, as the specification allows
  task burst();
    int unsigned events[3] = '{2, 1, 4};
    start(20);
    commit_settings(1, 3, 1, 2);
    monitor.set_backpressure(30, 5, 20, 100);
    foreach (events[i]) begin
      write(AddrBusyEvents, events[i]);
      busy_follower = 1;
      fork
        follow_busy();
      join_none
      env.wait_crossings(crossings == 0 ? 200 : crossings);
      busy_follower = 0;
      env.wait_crossings(2);
    end
    finish();
    if (scoreboard.busy_cycles == 0) bcp_error("readout_busy never rose");
    if (scoreboard.total_truncated() != 0 || scoreboard.total_lost() != 0)
      bcp_error($sformatf(
                "%0d truncated and %0d lost although the source stopped on busy",
                scoreboard.total_truncated(),
                scoreboard.total_lost()
                ));
  endtask

  // commit of thresholds and readout settings on the crossing of an accept, with the stores holding
  // exactly the margin for the larger counts
  task commit_accept();
    int unsigned target;
    bcp_ro_log   entry;
    start(50);
    monitor.hold_off = 1;
    env.timing.min_accept_spacing = 1;
    env.timing.request_accept(49);
    env.wait_crossings(60);
    if (model.queued.size() != 49 || model.tower_free != 15)
      bcp_error($sformatf(
                "testbench: %0d events queued and %0d tower entries free, 49 and 15 planned",
                model.queued.size(),
                model.tower_free
                ));
    if (env.vif.readout_busy !== 1'b0) bcp_error("readout_busy high before the commit is armed");

    // three more events of margin at five slices is 20 entries, so ARM is refused
    write(bcp_thr_a_addr(0, 0), 32'h03FF0010);
    write(bcp_thr_a_addr(3, 2), 32'h03FF0040);
    write_settings(2, 5, 3, 4);
    write(AddrBusyEvents, 3);
    env.wait_cycles(4);
    arm_expect(target, 6, 0);
    write(AddrBusyEvents, 2);
    env.wait_cycles(4);
    arm_expect(target, 6, 1);
    env.wait_cycles(4);
    if (env.vif.readout_busy !== 1'b0)
      bcp_error("readout_busy high while the stores hold the margin for the larger counts");

    // accept in the target crossing
    while (env.timing.source_bunch != bcp_bunch_add(target, -1)) env.wait_cycles(1);
    env.timing.request_accept(1);
    wait_commit_done();
    env.wait_crossings(4);
    monitor.hold_off = 0;
    finish();

    entry = find_event_bunch(target);
    if (entry == null) bcp_error($sformatf("no event for the target crossing, bunch %0d", target));
    else begin
      if (entry.seen.words[0][42]) bcp_error("the accept in the target crossing was truncated");
      if (entry.seen.words[0][38:36] != 5 || entry.seen.words[0][41:39] != 4)
        bcp_error($sformatf(
                  "target accept used %0d/%0d slices, committed 5/4",
                  entry.seen.words[0][38:36],
                  entry.seen.words[0][41:39]
                  ));
    end
    if (scoreboard.arm_refused_short != 1 || scoreboard.arm_accepted_near != 1)
      bcp_error($sformatf(
                "ARM refused short %0d times and accepted near the margin %0d times, 1 and 1 planned",
                scoreboard.arm_refused_short,
                scoreboard.arm_accepted_near
                ));
  endtask

  // ARM with the response the test plans for; a refused ARM leaves nothing pending
  task arm_expect(output int unsigned target, input int ahead, input bit expect_ok);
    bit [ 1:0] resp;
    bit [31:0] status;
    target = bcp_bunch_add(env.timing.last_bunch, ahead);
    write(AddrCommitTarget, target);
    env.axil.write(AddrCommitCtrl, 1, resp);
    if ((resp == 2'b00) != expect_ok)
      bcp_error($sformatf(
                "ARM for bunch %0d with %0d tower, %0d result and %0d queue entries free: resp %0d, expected %s",
                target,
                model.tower_free,
                model.result_free,
                model.queue_free,
                resp,
                expect_ok ? "OKAY" : "SLVERR"
                ));
    if (!expect_ok) begin
      read(AddrCommitStatus, status);
      if (status[1:0] != 0) bcp_error($sformatf("COMMIT_STATUS %08h after a refused ARM", status));
    end
  endtask

  // open the port until exactly one more event has left
  task release_one_event();
    int unsigned freed = model.freed;
    monitor.hold_off = 0;
    while (model.freed == freed) env.wait_cycles(1);
    monitor.hold_off = 1;
    env.wait_cycles(2);
    if (model.freed != freed + 1) bcp_error("testbench: more than one event left the port");
  endtask

  // accepts on every crossing; once busy is seen high the source plans at most events - 1 more,
  // and one planned before busy rose can still arrive, so at most events accepts meet busy high
  task margin_source(int unsigned events, int unsigned crossings);
    int unsigned planned_while_busy = 0;
    env.timing.accept_per_mille   = 0;
    env.timing.min_accept_spacing = 1;
    repeat (crossings) begin
      env.wait_until(env.timing.next_p0 - 6);
      if (env.vif.readout_busy !== 1'b1) begin
        planned_while_busy = 0;
        env.timing.request_accept(1);
      end else if (planned_while_busy + 1 < events) begin
        planned_while_busy++;
        env.timing.request_accept(1);
      end
      env.wait_cycles(2);
    end
  endtask

  // the accepts met by busy in each busy episode, counted from the compared events in accept order
  function void check_episodes(int unsigned events);
    int unsigned run = 0, longest = 0;
    foreach (scoreboard.log[i]) begin
      if (!scoreboard.log[i].expected.busy_at_strobe) run = 0;
      else run++;
      if (run > longest) longest = run;
    end
    if (longest > events)
      bcp_error($sformatf(
                "testbench: the source sent %0d accepts into one busy episode, BUSY_EVENTS is %0d",
                longest,
                events
                ));
    if (longest == 0) bcp_error("no accept met readout_busy high");
  endfunction

  // a crc error in an accepted crossing shows in its slice and its result
  task crc_accept();
    int unsigned links[3] = '{5, 0, 11};
    int unsigned seqs [3];
    start(3);
    commit_settings(1, 3, 0, 1);
    env.wait_crossings(10);
    foreach (links[i]) begin
      seqs[i] = env.timing.next_seq + 12;
      wait_seq(seqs[i] - 1);
      env.links.inject(links[i], FAULT_CRC, 3 + i);
      env.timing.request_accept(1);
      env.wait_crossings(6);
    end
    finish();
    foreach (links[i]) begin
      bcp_ro_log entry = find_event(seqs[i]);
      if (entry == null) begin
        bcp_error($sformatf("no event for crossing %0d", seqs[i]));
        continue;
      end
      check_crc_slice(entry, links[i]);
    end
  endtask

  function void check_crc_slice(bcp_ro_log entry, int unsigned link);
    int unsigned index = 1;
    bcp_word_t words[$] = entry.seen.words;
    bit [7:0] status;
    // the middle tower slice is the accepted crossing
    index += 5 + words[index][38:32];
    status = words[index+1+link/3][20*(link%3)+12+:8];
    if (status[1] || !status[0] || !status[7])
      bcp_error($sformatf(
                "crossing %0d, link %0d: status %08b, expected PRESENT, no CRC_OK, ZEROED",
                entry.expected.seq,
                link,
                status
                ));
    index += 5 + words[index][38:32];
    index += 5 + words[index][38:32];
    if (!words[index+9][33+link])
      bcp_error($sformatf(
                "crossing %0d: result word 9 %h does not mark link %0d zeroed",
                entry.expected.seq,
                words[index+9],
                link
                ));
  endfunction

  // a timing resync and a latency change that skip crossings, with slices reaching across
  task release_gap();
    longint unsigned strobe;
    int unsigned skipped_seq;
    int unsigned target;
    start(8);
    commit_settings(3, 5, 4, 5);

    // the crossing after the next one comes seven cycles late, and the resync is written in between
    strobe = env.last_strobe_cycle;
    while (env.last_strobe_cycle == strobe) env.wait_cycles(1);
    env.timing.shift_schedule(7);
    strobe = env.last_strobe_cycle;
    while (env.last_strobe_cycle == strobe) env.wait_cycles(1);
    skipped_seq = env.timing.next_seq + 1;
    begin
      bcp_axil_txn txn = env.axil.write_nb(AddrControl, 1);
      env.timing.min_accept_spacing = 1;
      env.timing.request_accept(4);
      wait (txn.done);
      if (txn.resp != 2'b00) bcp_error("timing resync write refused");
    end
    env.wait_crossings(3);
    env.timing.request_bcr();
    env.wait_crossings(40);

    write(18'h02000, 20);
    arm(target);
    while (env.timing.source_bunch != bcp_bunch_add(target, 1)) env.wait_cycles(1);
    env.timing.request_accept(4);
    wait_commit_done();
    env.wait_crossings(20);
    finish();

    if (!model.skipped.exists(skipped_seq))
      bcp_error($sformatf("testbench: crossing %0d was expected to be skipped", skipped_seq));
    if (scoreboard.empty_events < 4)
      bcp_error($sformatf(
                "only %0d events with empty slices across the gaps", scoreboard.empty_events));
  endtask

  // one position moves to another slot: slices each carry their own map
  task map_version();
    int unsigned target;
    int unsigned versions_seen;
    start(5);
    commit_settings(2, 5, 0, 1);
    write(bcp_slot_addr(10), 0);
    write(bcp_slot_addr(420), bcp_slot_value(1, 0, 10, 0));
    arm(target, 8);
    while (env.timing.source_bunch != bcp_bunch_add(target, -3)) env.wait_cycles(1);
    env.timing.min_accept_spacing = 1;
    env.timing.request_accept(5);
    wait_commit_done();
    env.wait_crossings(10);
    finish();

    foreach (scoreboard.log[i]) begin
      bcp_word_t words[$] = scoreboard.log[i].seen.words;
      int unsigned index = 1;
      int versions[$];
      for (int k = 0; k < words[0][38:36] && index < words.size(); k++) begin
        if (!words[index][20]) versions.push_back(words[index][19:12]);
        index += 5 + words[index][38:32];
      end
      if (versions.size() > 1 && versions.min() != versions.max()) versions_seen++;
    end
    if (versions_seen == 0) bcp_error("no event holds slices of two map versions");
  endtask

  // reset in the middle of an event, then an accept and a register access at once
  task reset_in_event();
    bit [31:0] value;
    bit [1:0] resp;
    bcp_axil_txn scratch;
    start(8);
    commit_settings(0, 5, 0, 5);
    monitor.set_backpressure(50);
    env.timing.min_accept_spacing = 2;
    env.timing.request_accept(6);
    env.wait_crossings(14);
    while (monitor.current.size() < 20) env.wait_cycles(1);

    env.hard_reset(6);
    env.wait_cycles(4);
    scratch = env.axil.write_nb(AddrScratch, 32'h5A5A0001);
    env.timing.request_accept(1);
    wait (!env.in_reset);
    wait (scratch.done);
    if (scratch.resp != 2'b00) bcp_error("SCRATCH write right after reset refused");
    read(AddrScratch, value);
    if (value != 32'h5A5A0001) bcp_error($sformatf("SCRATCH reads %08h after reset", value));
    if (monitor.cut_events == 0) bcp_error("testbench: reset did not cut an event");

    env.wait_crossings(20);
    env.timing.request_accept(8);
    env.wait_crossings(40);
    finish();
  endtask

  // long stalls and random tready
  task backpressure();
    start(30);
    commit_settings(2, 4, 1, 3);
    env.timing.min_accept_spacing = 2;
    env.timing.accept_per_mille = 60;
    monitor.hold_off = 1;
    env.wait_cycles(3000);
    monitor.hold_off = 0;
    monitor.set_backpressure(60, 5, 20, 200);
    env.wait_crossings(crossings == 0 ? 600 : crossings);
    monitor.set_backpressure(10, 2, 100, 400);
    env.wait_crossings(300);
    env.timing.accept_per_mille = 0;
    finish();
  endtask

  // slices on both sides of the bunch counter wrap from 3563 to 0
  task bunch_wrap();
    int unsigned straddling;
    start(8);
    commit_settings(2, 5, 2, 5);
    env.timing.min_accept_spacing = 40;
    env.timing.accept_per_mille   = 5;
    wait_seq(3540);
    env.timing.accept_per_mille   = 0;
    env.timing.min_accept_spacing = 1;
    env.wait_crossings(6);
    for (int k = 0; k < 6; k++) begin
      accept_at_seq(3558 + 2 * k);
      wait_seq(3558 + 2 * k);
    end
    finish();

    foreach (scoreboard.log[i]) begin
      bcp_word_t words[$] = scoreboard.log[i].seen.words;
      int unsigned index = 1;
      bit old_side = 0, new_side = 0;
      for (int k = 0; k < words[0][38:36] && index < words.size(); k++) begin
        if (words[index][11:0] == 3563) old_side = 1;
        if (words[index][11:0] == 0 && !words[index][20]) new_side = 1;
        index += 5 + words[index][38:32];
      end
      if (old_side && new_side) straddling++;
    end
    if (straddling == 0) bcp_error("no event holds slices of bunches 3563 and 0");
  endtask

  // ARM against the margin with the stores nearly full, then accepts through the commit up to the
  // promise: BUSY_EVENTS accepts once busy has risen
  task arm_margin();
    int unsigned events = 1;
    int unsigned shadow_tower, queued, target;
    void'($value$plusargs("busy_events=%d", events));
    // (events + 1) times the larger tower count must fit the 64 entries
    shadow_tower = 64 / (events + 1) > 5 ? 5 : 64 / (events + 1) - 1;
    queued = 64 - (events + 1) * shadow_tower + 1;
    start(queued + 2);
    write(AddrBusyEvents, events);

    // margin larger than the store: refused with the stores empty
    if ((events + 1) * 5 > 64) begin
      write_settings(0, 5, 0, 1);
      arm_expect(target, 6, 0);
    end
    write_settings(1, shadow_tower, 2, 5);

    // one entry short of the margin, then exactly at it
    monitor.hold_off = 1;
    env.timing.min_accept_spacing = 1;
    env.timing.request_accept(queued);
    env.wait_crossings(queued + 4);
    if (model.tower_free + 1 != (events + 1) * shadow_tower)
      bcp_error($sformatf(
                "testbench: %0d tower entries free, %0d planned",
                model.tower_free,
                (events + 1) * shadow_tower - 1
                ));
    arm_expect(target, 6, 0);
    release_one_event();

    // armed at the margin, one accept raises busy on the larger counts and CANCEL lowers it again;
    // the stores are then one entry short once more
    arm_expect(target, 30, 1);
    env.timing.request_accept(1);
    env.wait_crossings(3);
    if (env.vif.readout_busy !== 1'b1)
      bcp_error("readout_busy low with the stores one entry short of the margin while armed");
    write(AddrCommitCtrl, 2);
    env.wait_cycles(4);
    if (env.vif.readout_busy !== 1'b0) bcp_error("readout_busy still high after CANCEL");
    arm_expect(target, 6, 0);
    release_one_event();
    arm_expect(target, 4, 1);

    // the first accept comes in the crossing before the target, so the accepts that meet busy take
    // the new counts
    while (env.timing.source_bunch != bcp_bunch_add(target, -2)) env.wait_cycles(1);
    margin_source(events, 4 + events);
    wait_commit_done();
    env.wait_crossings(4);
    monitor.hold_off = 0;
    finish();

    check_episodes(events);
    if (scoreboard.total_truncated() != 0 || scoreboard.total_lost() != 0)
      bcp_error($sformatf(
                "%0d truncated and %0d lost although the source kept to BUSY_EVENTS",
                scoreboard.total_truncated(),
                scoreboard.total_lost()
                ));
    if (scoreboard.arm_refused_short < 2 || scoreboard.arm_accepted_near < 2 || scoreboard.cancel_changes != 1)
      bcp_error($sformatf(
                "ARM refused short %0d times and accepted near the margin %0d times",
                scoreboard.arm_refused_short,
                scoreboard.arm_accepted_near
                ));
    begin
      int unsigned old_counts = 0, new_counts = 0;
      foreach (scoreboard.log[i])
      if (scoreboard.log[i].expected.busy_at_strobe) begin
        if (scoreboard.log[i].expected.tower_slices == shadow_tower) new_counts++;
        else old_counts++;
      end
      $display("margin: %0d accepts met busy before the target crossing and %0d from it on",
               old_counts, new_counts);
      if (new_counts == 0) bcp_error("no accept with the new slice counts met readout_busy high");
    end
  endtask

  // jet slices

  function bit [17:0] jet_thr_addr(int unsigned set, int unsigned bin);
    return 18'h0C000 + 18'h80 * set + 4 * bin;
  endfunction

  function bit [17:0] weight_cos_addr(int unsigned row);
    return 18'h0E100 + 4 * row;
  endfunction

  // first word of jet slice k in a seen event
  function int unsigned jet_slice_index(bcp_word_t words[$], int unsigned k);
    int unsigned index = 1;
    for (int t = 0; t < words[0][38:36] && index < words.size(); t++)
    index += 5 + words[index][38:32];
    return index + 10 * words[0][41:39] + 6 * k;
  endfunction

  function bit [63:0] result_slice_word9(bcp_word_t words[$], int unsigned k);
    int unsigned index = 1;
    for (int t = 0; t < words[0][38:36] && index < words.size(); t++)
    index += 5 + words[index][38:32];
    return words[index+10*k+9];
  endfunction

  task write_expect(bit [17:0] addr, bit [31:0] data, bit expect_ok);
    bit [1:0] resp;
    env.axil.write(addr, data, resp);
    if ((resp == 2'b00) != expect_ok)
      bcp_error($sformatf(
                "write 0x%05h = %08h: resp %0d, expected %s",
                addr,
                data,
                resp,
                expect_ok ? "OKAY" : "SLVERR"
                ));
  endtask

  // accepts as in ro_acceptance, with five jet slices
  task acceptance_jets();
    int unsigned with_jets = 0;
    start(20);
    commit_settings(1, 3, 2, 5, 5);
    monitor.set_backpressure(20);
    acceptance_load(crossings == 0 ? 100000 : crossings);
    finish();
    if (scoreboard.total_lost() != 0)
      bcp_error($sformatf("%0d accepts lost under the acceptance load", scoreboard.total_lost()));
    check_acceptance_spacing();
    foreach (scoreboard.log[i]) if (scoreboard.log[i].seen.words[0][47:45] == 5) with_jets++;
    if (with_jets < min_events)
      bcp_error($sformatf("only %0d events carried five jet slices", with_jets));
    $display("acceptance: port utilization %0.4f, truncated fraction %0.6f",
             scoreboard.utilization(), scoreboard.truncated_fraction());
    $display(
        "acceptance with jet slices: %0d events with five jet slices, %0d truncated of %0d queued, %0d accepts met busy",
        with_jets, scoreboard.total_truncated(), scoreboard.total_queued(),
        scoreboard.accepts_while_busy);
  endtask

  // JET_SLICES writes back to back across the completion cycle C of the pending commit. A write is
  // refused with its handshake in C or earlier and accepted from C + 1.
  task probe_completion(int unsigned lead, int unsigned value, inout bit covered[7],
                        output int unsigned shadow);
    longint unsigned done_cycle;
    longint unsigned start = env.cycle;
    longint unsigned latest = 0;
    bcp_axil_txn txns[$];
    string offsets;
    while (!env.rt_model.commit_done_due && env.cycle < start + 2000) env.wait_cycles(1);
    if (!env.rt_model.commit_done_due) begin
      bcp_error("testbench: the commit token was never released");
      return;
    end
    done_cycle = env.rt_model.commit_done_cycle;
    if (env.cycle + lead >= done_cycle)
      bcp_error($sformatf("testbench: completion cycle %0d is too close to probe", done_cycle));
    env.wait_until(done_cycle - lead);
    while (latest < done_cycle + 4) begin
      if (env.axil.write_q.size() == 0) txns.push_back(env.axil.write_nb(AddrJetSlices, value));
      if (env.cycle > done_cycle + 200) begin
        bcp_error("testbench: JET_SLICES writes stopped around the completion cycle");
        break;
      end
      env.wait_cycles(1);
      foreach (txns[i]) if (txns[i].accept_cycle > latest) latest = txns[i].accept_cycle;
    end
    foreach (txns[i]) wait (txns[i].done);

    shadow  = jet_shadow;
    offsets = "";
    foreach (txns[i]) begin
      longint offset = longint'(txns[i].accept_cycle) - longint'(done_cycle);
      bit ok = txns[i].resp == 2'b00;
      if (ok != (offset >= 1))
        bcp_error($sformatf(
                  "JET_SLICES write with handshake in cycle C%s%0d (C = %0d): resp %0d, expected %s",
                  offset < 0 ? "" : "+",
                  offset,
                  done_cycle,
                  txns[i].resp,
                  offset >= 1 ? "OKAY" : "SLVERR"
                  ));
      if (offset >= -3 && offset <= 3) covered[offset+3] = 1;
      if (ok) shadow = value;
      offsets = {offsets, $sformatf(" %0d%s", offset, ok ? "" : "r")};
    end
    jet_shadow = shadow;
    $display("completion in cycle %0d: JET_SLICES handshakes at offsets%s (r refused)", done_cycle,
             offsets);
  endtask

  // accept in the first crossing skipped by a latency commit from 40 to 20 cycles
  task skipped_accept(int unsigned jets, output int unsigned bunch);
    int unsigned target;
    write(AddrLatency, 40);
    commit_settings(1, 1, 1, 1, jets);
    write(AddrLatency, 20);
    arm(target);
    while (env.timing.source_bunch != target) env.wait_cycles(1);
    env.timing.request_accept(1);
    bunch = bcp_bunch_add(target, 1);
    wait_commit_done();
    env.wait_crossings(8);
  endtask

  // an event whose jet slices read empty rows next to written ones, and whose empty flag is set by
  // jet slices alone
  function void check_skipped_event(int unsigned bunch, int unsigned jets);
    bcp_ro_log   entry = find_event_bunch(bunch);
    bcp_ro_event e;
    bit beside = 0, flag_by_jets = 1;
    int state[5];
    if (entry == null) begin
      bcp_error($sformatf("no event for bunch %0d", bunch));
      return;
    end
    e = entry.expected;
    if (!model.skipped.exists(e.seq))
      bcp_error($sformatf("testbench: accepted crossing %0d was not skipped", e.seq));
    if (e.truncated || e.jet_slices != jets) begin
      bcp_error($sformatf("event of crossing %0d: truncated or not %0d jet slices", e.seq, jets));
      return;
    end
    for (int k = 0; k < e.tower_slices; k++)
    if (model.row_state(longint'(e.seq) - e.tower_offset + k) != 1) flag_by_jets = 0;
    for (int k = 0; k < e.result_slices; k++)
    if (model.row_state(longint'(e.seq) - e.result_offset + k) != 1) flag_by_jets = 0;
    for (int k = 0; k < jets; k++)
    state[k] = model.row_state(longint'(e.seq) - e.result_offset + k);
    for (int k = 0; k + 1 < jets; k++) if (state[k] != state[k+1]) beside = 1;
    if (!beside)
      bcp_error($sformatf("event of crossing %0d: no empty jet slice next to a written one", e.seq
                ));
    if (!flag_by_jets)
      bcp_error($sformatf("event of crossing %0d: a tower or result slice is empty as well", e.seq
                ));
    if (!entry.seen.words[0][44])
      bcp_error(
          $sformatf(
          "event of crossing %0d: header %h without the empty flag", e.seq, entry.seen.words[0]));
  endfunction

  // JET_SLICES at 0, 1 and 5, empty jet slices, the frame marker, and shadow writes around completion
  task jet_slices();
    int unsigned counts[3] = '{1, 5, 0};
    int unsigned per_count[8];
    bit covered[7];
    bit all_covered = 0;
    int unsigned commits = 0;
    int unsigned shadow;
    int unsigned skipped_bunch[2];
    int unsigned skipped_jets[2] = '{2, 4};
    bcp_ro_log quiet;
    start(15);
    write_settings(1, 1, 2, 2);
    write_expect(AddrJetSlices, 6, 0);
    write_expect(AddrJetSlices, 8, 0);

    // each count committed in turn, with four accepts after it, until writes have met every cycle
    // from C - 3 to C + 3
    while ((commits < 3 || !all_covered) && commits < 12) begin
      int unsigned target;
      int unsigned count = counts[commits%3];
      bit [31:0] value;
      write_jet_slices(count);
      arm(target);
      probe_completion(8 + commits % 4, (count + 2) % 6, covered, shadow);
      wait_commit_done();
      check_pipe_status(1, 1, 2, 2, count);
      read(AddrJetSlices, value);
      if (value != shadow)
        bcp_error(
            $sformatf(
            "JET_SLICES reads %0d after the writes around completion, expected %0d", value, shadow
            ));
      env.timing.min_accept_spacing = 2;
      env.timing.request_accept(4);
      env.wait_crossings(12);
      commits++;
      all_covered = 1;
      foreach (covered[i]) if (!covered[i]) all_covered = 0;
    end
    if (!all_covered) begin
      string missing = "";
      foreach (covered[i])
      if (!covered[i])
        missing = {missing, $sformatf(" C%s%0d", i < 3 ? "-" : "+", i < 3 ? 3 - i : i - 3)};
      bcp_error($sformatf("no JET_SLICES write met%s in %0d commits", missing, commits));
    end

    // crossings skipped by a latency commit inside the jet slices
    foreach (skipped_jets[i]) skipped_accept(skipped_jets[i], skipped_bunch[i]);

    // a quiet crossing of bunch 0, whose jet slice is zero but for the marker
    write(AddrLatency, 40);
    commit_settings(1, 1, 1, 1, 2);
    wait_seq(3550);
    env.links.towers.mode = TOWERS_ZERO;
    accept_at_seq(3564);
    wait_seq(3570);
    env.links.towers.mode = TOWERS_RANDOM;
    finish();

    foreach (scoreboard.log[i])
      if (!scoreboard.log[i].expected.truncated)
        per_count[scoreboard.log[i].seen.words[0][47:45]]++;
    foreach (counts[i])
      if (per_count[counts[i]] < 4)
        bcp_error($sformatf("only %0d events with %0d jet slices", per_count[counts[i]], counts[i]
                  ));
    foreach (skipped_jets[i]) check_skipped_event(skipped_bunch[i], skipped_jets[i]);

    quiet = find_event(3564);
    if (quiet == null) bcp_error("no event for crossing 3564");
    else if (quiet.expected.bunch != 0 || quiet.seen.words[0][47:45] != 2)
      bcp_error($sformatf(
                "crossing 3564: bunch %0d and %0d jet slices, expected 0 and 2",
                quiet.expected.bunch,
                quiet.seen.words[0][47:45]
                ));
    else begin
      int unsigned index = jet_slice_index(quiet.seen.words, 1);
      if (quiet.seen.words[index] != 64'h1E00_0000_0000_0000)
        bcp_error($sformatf(
                  "jet slice of the quiet crossing of bunch 0: word 0 %h", quiet.seen.words[index]
                  ));
      for (int w = 1; w < 6; w++)
      if (quiet.seen.words[index+w] != 0)
        bcp_error(
            $sformatf(
            "jet slice of the quiet crossing of bunch 0: word %0d %h", w, quiet.seen.words[index+w]
            ));
    end
    if (scoreboard.jet_marker_slices == 0 || scoreboard.jet_empty_slices == 0)
      bcp_error($sformatf(
                "%0d jet slices with the marker and %0d empty ones seen",
                scoreboard.jet_marker_slices,
                scoreboard.jet_empty_slices
                ));
    $display("jet slices: %0d commits, events with 0/1/5 jet slices %0d/%0d/%0d", commits,
             per_count[0], per_count[1], per_count[5]);
  endtask

  // jet slices across row 255 to row 0, with result offsets near 255 and 0
  task jet_wrap();
    int unsigned settings[4][5] = '{
        '{0, 1, 255, 1, 5},
        '{255, 2, 0, 1, 5},
        '{1, 1, 254, 2, 5},
        '{254, 1, 1, 1, 5}
    };
    int unsigned straddling[4];
    int unsigned before_first = 0;
    start(20);
    for (int i = 0; i < 4; i++) begin
      int unsigned base = 256 * (i + 2);
      commit_settings(settings[i][0], settings[i][1], settings[i][2], settings[i][3],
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

    foreach (scoreboard.log[i]) begin
      bcp_ro_event e = scoreboard.log[i].expected;
      bit last_row = 0, first_row = 0;
      if (e.truncated || e.jet_slices == 0) continue;
      if (longint'(e.seq) < e.result_offset) before_first++;
      for (int k = 0; k < e.jet_slices; k++) begin
        longint seq = longint'(e.seq) - e.result_offset + k;
        if (seq >= 0 && seq % 256 == 255) last_row = 1;
        if (seq >= 0 && seq % 256 == 0) first_row = 1;
      end
      if (!(last_row && first_row)) continue;
      for (int s = 0; s < 4; s++)
      if (e.result_offset == settings[s][2] && e.tower_offset == settings[s][0]) straddling[s]++;
    end
    foreach (straddling[s])
      if (straddling[s] == 0)
        bcp_error($sformatf(
                  "no event with result offset %0d has jet slices of rows 255 and 0", settings[s][2]
                  ));
    if (before_first == 0) bcp_error("no event has jet slices before the first crossing");
  endtask

  // JET_SLICES and jet tables committed on the crossing of an accept, with the stores holding exactly
  // the margin that the shadow jet slices add
  task jet_commit_accept();
    int unsigned target;
    bcp_ro_log   entry;
    start(47);
    commit_settings(1, 1, 2, 5, 0);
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

    // jet set 0 passes every window above 0, and the x weights are one
    for (int b = 0; b < 8; b++) write(jet_thr_addr(0, b), 0);
    for (int p = 0; p < 16; p++) write(weight_cos_addr(p), 1024);
    write_jet_slices(5);

    // an accept takes ten result entries with its jet slices, so 26 free are short of 30 and 31 not
    env.wait_cycles(4);
    arm_expect(target, 6, 0);
    release_one_event();
    arm_expect(target, 6, 1);
    env.wait_cycles(4);
    if (env.vif.readout_busy !== 1'b0)
      bcp_error("readout_busy high while the stores hold the margin for the larger counts");

    while (env.timing.source_bunch != bcp_bunch_add(target, -1)) env.wait_cycles(1);
    env.timing.request_accept(1);
    wait_commit_done();
    env.wait_crossings(4);
    monitor.hold_off = 0;
    finish();

    entry = find_event_bunch(target);
    if (entry == null) bcp_error($sformatf("no event for the target crossing, bunch %0d", target));
    else if (entry.seen.words[0][42]) bcp_error("the accept in the target crossing was truncated");
    else if (entry.seen.words[0][47:45] != 5)
      bcp_error($sformatf(
                "target accept has %0d jet slices, committed 5", entry.seen.words[0][47:45]));
    else begin
      // slices 0 and 1 are the two crossings before the token, produced with the old tables
      bit new_jets = 0;
      for (int k = 0; k < 5; k++) begin
        int unsigned index = jet_slice_index(entry.seen.words, k);
        bcp_word_t   word0 = entry.seen.words[index];
        if (k < 2 && word0[35:12] != 0)
          bcp_error(
              $sformatf(
              "jet slice %0d, before the token crossing, has multiplicities %h", k, word0[35:12]));
        if (k >= 2 && word0[35:12] != 0) new_jets = 1;
      end
      if (!new_jets) bcp_error("no jet slice from the token crossing on has a jet");
    end
    if (scoreboard.arm_refused_short != 1 || scoreboard.arm_accepted_near != 1)
      bcp_error($sformatf(
                "ARM refused short %0d times and accepted near the margin %0d times, 1 and 1 planned",
                scoreboard.arm_refused_short,
                scoreboard.arm_accepted_near
                ));
  endtask

  // a crc error in an accepted crossing marks its link zeroed in the middle slices only
  task jet_crc();
    int unsigned links[3] = '{5, 0, 11};
    int unsigned seqs [3];
    start(3);
    commit_settings(1, 3, 1, 3, 3);
    env.wait_crossings(10);
    foreach (links[i]) begin
      seqs[i] = env.timing.next_seq + 12;
      wait_seq(seqs[i] - 1);
      env.links.inject(links[i], FAULT_CRC, 3 + i);
      env.timing.request_accept(1);
      env.wait_crossings(6);
    end
    finish();
    foreach (links[i]) begin
      bcp_ro_log entry = find_event(seqs[i]);
      if (entry == null) begin
        bcp_error($sformatf("no event for crossing %0d", seqs[i]));
        continue;
      end
      if (entry.seen.words[0][42] || entry.seen.words[0][47:45] != 3) begin
        bcp_error($sformatf("event of crossing %0d: truncated or not three jet slices", seqs[i]));
        continue;
      end
      begin
        bcp_word_t words[$] = entry.seen.words;
        int unsigned index = 1;
        bit [7:0] status;
        index += 5 + words[index][38:32];
        status = words[index+1+links[i]/3][20*(links[i]%3)+12+:8];
        if (status[1] || !status[0] || !status[7])
          bcp_error($sformatf(
                    "crossing %0d, link %0d: status %08b, expected PRESENT, no CRC_OK, ZEROED",
                    seqs[i],
                    links[i],
                    status
                    ));
      end
      for (int k = 0; k < 3; k++) begin
        bcp_word_t jet0 = entry.seen.words[jet_slice_index(entry.seen.words, k)];
        bcp_word_t result9 = result_slice_word9(entry.seen.words, k);
        if (result9[33+links[i]] != (k == 1))
          bcp_error($sformatf(
                    "crossing %0d, result slice %0d: word 9 %h, link %0d zeroed bit %0d",
                    seqs[i],
                    k,
                    result9,
                    links[i],
                    result9[33+links[i]]
                    ));
        if (jet0[37+links[i]] != (k == 1))
          bcp_error($sformatf(
                    "crossing %0d, jet slice %0d: word 0 %h, link %0d zeroed bit %0d",
                    seqs[i],
                    k,
                    jet0,
                    links[i],
                    jet0[37+links[i]]
                    ));
        if (jet0[48:37] != result9[44:33])
          bcp_error($sformatf(
                    "crossing %0d, slice %0d: zeroed links %03h in the jet slice, %03h in the result slice",
                    seqs[i],
                    k,
                    jet0[48:37],
                    result9[44:33]
                    ));
      end
    end
  endtask

  // RO_STATUS against entry counts worked out from the accepts
  task check_stores(string when, int unsigned queued, int unsigned tower_free,
                    int unsigned result_free, bit busy);
    bit [31:0] value;
    bit [31:0] expected = {busy, 6'd0, result_free[8:0], 1'b0, tower_free[6:0], 1'b0, queued[6:0]};
    read(AddrRoStatus, value);
    if (value != expected)
      bcp_error($sformatf("RO_STATUS %s: %08h, expected %08h", when, value, expected));
    if (model.tower_free != tower_free || model.result_free != result_free ||
        model.queued.size() != queued)
      bcp_error($sformatf(
                "model %s: %0d queued, %0d tower and %0d result entries free, expected %0d, %0d, %0d",
                when,
                model.queued.size(),
                model.tower_free,
                model.result_free,
                queued,
                tower_free,
                result_free
                ));
  endtask

  // accepts on every crossing with Nr + Nj = 10 until busy, then past the store, with the port held
  task jet_burst();
    int unsigned events[3] = '{2, 1, 4};
    longint unsigned start_cycle;
    int unsigned queued, truncated_before;
    start(40);

    // one tower and ten result entries per accept, so busy rises below 30 free result entries
    commit_settings(0, 1, 0, 5, 5);
    monitor.hold_off = 1;
    env.timing.min_accept_spacing = 1;
    busy_follower = 1;
    fork
      follow_busy();
    join_none
    start_cycle = env.cycle;
    while (env.vif.readout_busy !== 1'b1 && env.cycle < start_cycle + 1000) env.wait_cycles(1);
    busy_follower = 0;
    env.wait_crossings(4);
    queued = model.queued.size();
    if (env.vif.readout_busy !== 1'b1) bcp_error("readout_busy did not rise with the port held");
    if (queued < 23 || queued > 25)
      bcp_error($sformatf(
                "%0d events queued when the source stopped on busy, 23 to 25 expected", queued));
    if (model.truncated != 0) bcp_error("an accept was truncated before busy stopped the source");
    check_stores("at busy", queued, 64 - queued, 256 - 10 * queued, 1);

    // 25 events fit, and the next two find 6 entries, enough for the result slices alone
    if (queued < 27) env.timing.request_accept(27 - queued);
    env.wait_crossings(31 - (queued < 27 ? queued : 27));
    if (model.truncated != 2)
      bcp_error($sformatf("%0d accepts truncated past the store, 2 expected", model.truncated));
    check_stores("past the store", 27, 64 - 25, 6, 1);
    monitor.hold_off = 0;
    drain();

    // a source that stops on busy, under backpressure, never truncates
    truncated_before = model.truncated;
    monitor.set_backpressure(30, 5, 20, 100);
    foreach (events[i]) begin
      write(AddrBusyEvents, events[i]);
      busy_follower = 1;
      fork
        follow_busy();
      join_none
      env.wait_crossings(crossings == 0 ? 200 : crossings);
      busy_follower = 0;
      env.wait_crossings(2);
    end
    drain();
    if (model.truncated != truncated_before || model.lost != 0)
      bcp_error($sformatf(
                "%0d truncated and %0d lost although the source stopped on busy",
                model.truncated - truncated_before,
                model.lost
                ));

    // five tower entries per accept, so the tower store runs short with jet slices asked for
    write(AddrBusyEvents, 2);
    commit_settings(0, 5, 0, 1, 1);
    truncated_before = model.truncated;
    monitor.hold_off = 1;
    env.timing.request_accept(14);
    env.wait_crossings(18);
    if (model.truncated - truncated_before != 2)
      bcp_error($sformatf(
                "%0d accepts truncated with five tower slices, 2 expected",
                model.truncated - truncated_before
                ));
    check_stores("with the tower store full", 14, 4, 256 - 24, 1);
    monitor.hold_off = 0;
    finish();

    if (scoreboard.truncated_by_jets != 2 || scoreboard.truncated_with_jets != 4)
      bcp_error($sformatf(
                "%0d truncated with jet slices, %0d of them short only by the jet entries; 4 and 2 expected",
                scoreboard.truncated_with_jets,
                scoreboard.truncated_by_jets
                ));
  endtask
endclass
