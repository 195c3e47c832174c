class bcp_tests_side extends bcp_tests_rt;
  localparam bit [17:0] AddrSideEnable = 18'h03000;
  localparam bit [17:0] AddrSideDelay = 18'h03004;
  localparam bit [17:0] AddrChipId = 18'h03008;
  localparam bit [17:0] AddrSideStatus = 18'h0300C;
  localparam bit [17:0] AddrStripErrorStatus = 18'h00040;
  localparam bit [17:0] AddrErrorStatus = 18'h0002C;

  function new(bcp_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "side_random": side_random();
      "side_equal_keys": equal_keys();
      "side_delay_0_511": delay_0_511();
      "side_delay_change": delay_change();
      "side_faults": side_faults();
      "side_disabled": side_disabled();
      "side_error_window": error_window();
      "side_commit_accept": commit_accept();
      "side_bcr": side_bcr();
      "side_latency_change": latency_change();
      "side_resync_phases": resync_phases();
      "side_registers": side_registers();
      "side_resync_burst": resync_burst();
      default: bcp_error($sformatf("unknown test %s", name));
    endcase
  endtask

  // register access and schedule

  task expect_write(bit [17:0] addr, bit [31:0] data, bit [1:0] resp_expected, string what);
    bit [1:0] resp;
    env.axil.write(addr, data, resp);
    if (resp != resp_expected)
      bcp_error($sformatf(
                "%s: write 0x%05h = %08h answered %0d, expected %0d",
                what,
                addr,
                data,
                resp,
                resp_expected
                ));
  endtask

  task expect_read(bit [17:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    read(addr, data);
    if (data != value)
      bcp_error($sformatf("%s: 0x%05h reads %08h, expected %08h", what, addr, data, value));
  endtask

  task set_side(bit [1:0] enable, int unsigned delay, bit [7:0] chip_id);
    write(AddrSideEnable, enable);
    write(AddrSideDelay, delay);
    write(AddrChipId, chip_id);
  endtask

  // a commit that changes SIDE_DELAY completes only with the token's side frame
  task side_commit(int ahead = 4, output int unsigned target);
    longint unsigned start = env.cycle;
    bit [1:0] resp;
    target = bcp_bunch_add(env.timing.last_bunch, ahead);
    write(18'h00020, target);
    env.axil.write(18'h00024, 1, resp);
    if (resp != 2'b00) begin
      bcp_error($sformatf("ARM for bunch %0d refused at bunch %0d", target, env.timing.last_bunch));
      return;
    end
    while (env.rt_model.commit_pending && env.cycle < start + 10 * (ahead + 120))
      env.wait_cycles(1);
    if (env.rt_model.commit_pending) bcp_error("commit did not complete in the model");
    env.wait_cycles(4);
    check_commit_status();
  endtask

  function int unsigned side_latency(int unsigned delay);
    return env.rt_model.shadow.latency + BCP_SIDE_AFTER_RELEASE + delay;
  endfunction

  // both upstream chips send from the target crossing on at a slack within the lane's limit
  function void drive_from(int unsigned bunch, int unsigned ls, int slack[2], int spread = 0,
                           int gaps = 0);
    for (int k = 0; k < 2; k++)
    env.side_driver.switch_skew(k, bunch, ls - 3 - slack[k] - spread, ls - 3 - slack[k], gaps);
  endfunction

  // the seen frames of a bunch, the latest first
  function bcp_side_frame seen_side(int unsigned bunch);
    for (int i = env.side_scoreboard.seen_log.size() - 1; i >= 0; i--)
    if (env.side_scoreboard.seen_log[i].words[0][11:0] == bunch)
      return env.side_scoreboard.seen_log[i];
    return null;
  endfunction

  function bcp_result_frame seen_result(int unsigned bunch);
    for (int i = env.rt_scoreboard.seen_log.size() - 1; i >= 0; i--)
    if (env.rt_scoreboard.seen_log[i].words[0][11:0] == bunch) return env.rt_scoreboard.seen_log[i];
    return null;
  endfunction

  // the own list as the result frame gives it, with the key bit of em-mode sets only
  static function void own_of_result(bcp_word_t result[10], bit [7:0] chip_id,
                                     output bcp_word_t words[10]);
    foreach (words[w]) words[w] = 0;
    words[0][11:0] = result[0][11:0];
    words[0][12] = result[9][32];
    words[0][13] = result[9][54:33] != 0;
    words[0][63:16] = result[0][59:12];
    for (int w = 1; w <= 8; w++)
    if (result[w][0]) begin
      words[w] = result[w];
      words[w][61:48] = 0;
      words[w][55:48] = chip_id;
    end
    words[9][31:0] = bcp_crc9(words);
  endfunction

  task check_side_status();
    bit [31:0] data;
    env.wait_cycles(12);
    read(AddrSideStatus, data);
    if (data != env.side_model.status_value)
      bcp_error($sformatf("SIDE_STATUS %08h, expected %08h", data, env.side_model.status_value));
  endtask

  // error summaries of the side inputs against the model, then cleared; the receiver errors are
  // also the ones the test planned
  task check_side_errors(bit [1:0] rx_expected);
    bit [31:0] data;
    bit [1:0] model_bits, rx_bits, lane_bits;
    for (int k = 0; k < 2; k++) begin
      rx_bits[k] = env.side_model.rx_error[k];
      lane_bits[k] = env.side_model.lane_error[k];
      model_bits[k] = rx_bits[k] || lane_bits[k];
    end
    if (rx_bits != rx_expected)
      bcp_error($sformatf(
                "side model: receiver errors %02b, the test planned %02b", rx_bits, rx_expected));
    read(AddrStripErrorStatus, data);
    if (data[11:10] != model_bits)
      bcp_error($sformatf("STRIP_ERROR_STATUS %08h, expected side bits %02b", data, model_bits));
    read(AddrErrorStatus, data);
    if ((rx_bits != 0 && !data[1]) || (lane_bits != 0 && !data[2]))
      bcp_error($sformatf(
                "ERROR_STATUS %08h, side errors receiver %02b lane %02b", data, rx_bits, lane_bits
                ));
    write(AddrStripErrorStatus, 32'h0C00);
    for (int k = 0; k < 2; k++) begin
      env.side_model.rx_error[k]   = 0;
      env.side_model.lane_error[k] = 0;
    end
    env.wait_cycles(4);
    read(AddrStripErrorStatus, data);
    if (data[11:10] != 0) bcp_error($sformatf("STRIP_ERROR_STATUS %08h after clearing", data));
  endtask

  // towers, latency, and both upstream chips sending from reset on
  task traffic_setup(int latency, int slack_a, int slack_b, int unsigned delay);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    for (int link = 0; link < 12; link++) env.links.set_skew(link, $urandom_range(latency - 3));
    set_latency(latency);
    env.side_driver.set_active(2'b11);
    env.side_driver.set_slack(0, latency + 39 + delay, slack_a);
    env.side_driver.set_slack(1, latency + 39 + delay, slack_b);
  endtask

  // tests

  task side_random();
    int crossings = 600;
    int unsigned target;
    int latency;
    int unsigned delay;
    int slack[2];
    void'($value$plusargs("crossings=%d", crossings));
    start(crossings / 2);
    latency = $urandom_range(80, 24);
    delay   = $urandom_range(3) == 0 ? $urandom_range(511) : $urandom_range(120);
    foreach (slack[k]) slack[k] = $urandom_range(60);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_random();
    for (int link = 0; link < 12; link++) begin
      int s = $urandom_range(latency - 3 - 4);
      env.links.set_skew(link, s, s + $urandom_range(4), $urandom_range(99) < 50 ? 30 : 0);
    end
    set_latency(latency);
    env.side_driver.set_active(2'b11);
    for (int k = 0; k < 2; k++) begin
      env.side_driver.chip_ids[k].delete();
      repeat ($urandom_range(3, 1)) env.side_driver.chip_ids[k].push_back($urandom_range(255));
      env.side_driver.set_slack(k, latency + 39 + delay, slack[k], 30, $urandom_range(4));
    end
    set_side(2'b11, delay, $urandom_range(255));
    side_commit(4, target);
    for (int phase = 0; phase < 4; phase++) begin
      env.links.towers.mode = phase % 2 ? TOWERS_RANDOM : TOWERS_CLUSTERED;
      env.links.towers.max_value = $urandom_range(400, 30);
      env.timing.accept_per_mille = 100;
      env.timing.min_accept_spacing = 4;
      for (int k = 0; k < 2; k++) begin
        env.side_driver.mode[k] = phase == 1 ? SIDE_LISTS_TIES : SIDE_LISTS_RANDOM;
        env.side_driver.unsorted_per_mille = phase == 2 ? 300 : 0;
        env.side_driver.hole_per_mille = phase == 2 ? 200 : 0;
        env.side_driver.max_objects = phase == 3 ? 3 : 8;
      end
      if (phase == 3) side_fault_burst(crossings / 4, 20);
      else settle(crossings / 4);
      // a new delay and chip ID in mid-traffic; the upstream chips follow from the token on
      if (phase < 3) begin
        int unsigned next_delay = $urandom_range(
            3
        ) == 0 ? $urandom_range(
            511
        ) : $urandom_range(
            160
        );
        foreach (slack[k]) slack[k] = $urandom_range(60);
        set_side(2'b11, next_delay, $urandom_range(255));
        if (phase == 1) program_random();
        target = bcp_bunch_add(env.timing.last_bunch, 4);
        drive_from(target, latency + 39 + next_delay, slack, 2, 30);
        side_commit(4, target);
      end
    end
    settle(2);
  endtask

  // faults on a random input about every spacing crossings
  task side_fault_burst(int crossings, int spacing);
    for (int n = 0; n < crossings / spacing; n++) begin
      int k = $urandom_range(1);
      case ($urandom_range(
          5
      ))
        0: env.side_driver.inject(k, SIDE_FAULT_CRC, $urandom_range(31));
        1: env.side_driver.inject(k, SIDE_FAULT_WRONG_BUNCH, $urandom_range(40, 1));
        2: env.side_driver.inject(k, SIDE_FAULT_SOF_MISPLACED, $urandom_range(9, 1));
        3: env.side_driver.inject(k, SIDE_FAULT_SOF_MISSING);
        4: env.side_driver.inject(k, SIDE_FAULT_STOP, $urandom_range(3, 1));
        default: env.side_driver.inject(k, SIDE_FAULT_LATE, $urandom_range(30, 5));
      endcase
      settle(spacing);
    end
  endtask

  // the same objects on all three inputs, told apart by marks outside the side order
  task equal_keys();
    int unsigned target;
    int checked = 0;
    start(60);
    traffic_setup(40, 4, 7, 30);
    env.links.towers.mode = TOWERS_PLATEAU;
    for (int k = 0; k < 2; k++) begin
      env.side_driver.mode[k] = SIDE_LISTS_MIRROR;
      env.side_driver.mirror_mark[k] = k == 0 ? 2'b10 : 2'b01;
    end
    set_side(2'b11, 30, 0);
    side_commit(4, target);
    settle(30);
    for (int i = env.side_scoreboard.seen_log.size() - 1; i >= 0 && checked < 12; i--) begin
      bcp_side_frame f = env.side_scoreboard.seen_log[i];
      bcp_result_frame r = seen_result(f.words[0][11:0]);
      int own = 0;
      if (r == null || f.words[0][15:14] != 0) continue;
      for (int w = 1; w <= 8; w++) own += r.words[w][0];
      if (own == 0) continue;
      checked++;
      // word 3n + 1 is the own object n, then A's copy and B's copy
      for (int w = 1; w <= 8; w++) begin
        int n = (w - 1) / 3;
        bcp_word_t expected = r.words[1+n];
        expected[61:48] = 0;
        if (n >= own) expected = 0;
        else if ((w - 1) % 3 == 1) expected[63] = 1;
        else if ((w - 1) % 3 == 2) expected[62] = 1;
        if (f.words[w] != expected)
          bcp_error($sformatf(
                    "equal keys, bunch %0d word %0d: %016h, expected %016h",
                    f.words[0][11:0],
                    w,
                    f.words[w],
                    expected
                    ));
      end
    end
    if (checked < 5)
      bcp_error($sformatf("equal keys: only %0d frames with objects and both inputs used", checked
                ));

    // random lists of few keys and groups, all of chip ID 0, with repeated words
    for (int k = 0; k < 2; k++) begin
      env.side_driver.mode[k] = SIDE_LISTS_TIES;
      env.side_driver.chip_ids[k] = '{8'd0};
    end
    env.side_driver.tie_keys = '{40, 40, 40, 60};
    env.side_driver.hole_per_mille = 300;
    env.side_driver.unsorted_per_mille = 300;
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.links.towers.max_value = 30;
    settle(60);
  endtask

  // output cycle of every frame at the two ends of the range, against the result frame's
  task delay_0_511();
    int unsigned target;
    int slack[2] = '{0, 0};
    start(80);
    traffic_setup(40, 0, 0, 0);
    set_side(2'b11, 0, 5);
    side_commit(4, target);
    settle(20);
    check_output_cycles(0, 15);
    check_input_to_output(0);
    set_side(2'b11, 511, 5);
    target = bcp_bunch_add(env.timing.last_bunch, 4);
    drive_from(target, 40 + 39 + 511, slack);
    side_commit(4, target);
    settle(30);
    check_output_cycles(511, 15);
    check_input_to_output(0);
  endtask

  // side word 0 leaves 15 + SIDE_DELAY cycles after result word 0 of the same crossing
  function void check_output_cycles(int unsigned delay, int frames);
    int seen = 0;
    for (int i = env.side_scoreboard.seen_log.size() - 1; i >= 0 && seen < frames; i--) begin
      bcp_side_frame   f = env.side_scoreboard.seen_log[i];
      bcp_result_frame r = seen_result(f.words[0][11:0]);
      if (r == null) continue;
      seen++;
      if (f.word0_cycle != r.word0_cycle + 15 + delay)
        bcp_error($sformatf(
                  "SIDE_DELAY %0d, bunch %0d: side word 0 in cycle %0d, result word 0 in %0d",
                  delay,
                  f.words[0][11:0],
                  f.word0_cycle,
                  r.word0_cycle
                  ));
    end
    if (seen < frames)
      bcp_error($sformatf("SIDE_DELAY %0d: only %0d frames to check", delay, seen));
  endfunction

  // at slack 0 word 0 leaves 19 cycles after the input presents its word 0, and the input is used
  function void check_input_to_output(int k);
    int seen = 0;
    for (int i = env.side_scoreboard.seen_log.size() - 1; i >= 0 && seen < 10; i--) begin
      bcp_side_frame   f = env.side_scoreboard.seen_log[i];
      longint unsigned presented = env.side_model.sof_cycle_of(k, f.words[0][11:0]);
      if (presented == BCP_NEVER) continue;
      seen++;
      if (f.words[0][14+k])
        bcp_error($sformatf("bunch %0d: input %0d zeroed", f.words[0][11:0], k));
      if (f.word0_cycle != presented + 19)
        bcp_error($sformatf(
                  "bunch %0d: input %0d word 0 in cycle %0d, side word 0 in %0d",
                  f.words[0][11:0],
                  k,
                  presented,
                  f.word0_cycle
                  ));
    end
    if (seen < 10) bcp_error($sformatf("input %0d: only %0d frames to time", k, seen));
  endfunction

  // raise and lower the delay in mid-traffic, with the dropped crossings and completion cycles
  task delay_change();
    int delays[5] = '{0, 511, 0, 200, 37};
    int order = 1;
    int slack[2] = '{3, 9};
    int unsigned target, previous_target;
    // delays of 6 modulo 10 put a kept side release in R(T) + 5
    void'($value$plusargs("order=%d", order));
    if (order == 2) delays = '{0, 16, 56, 416, 26};
    start(100);
    traffic_setup(40, 3, 9, 0);
    set_side(2'b11, 0, 9);
    side_commit(4, target);
    previous_target = target;
    settle(10);
    for (int i = 1; i < 5; i++) begin
      int unsigned old_delay = delays[i-1];
      int unsigned new_delay = delays[i];
      int unsigned first_kept;
      longint unsigned p0;
      write(AddrSideDelay, new_delay);
      target = bcp_bunch_add(env.timing.last_bunch, 5);
      drive_from(target, 40 + 39 + new_delay, slack);
      write(18'h00020, target);
      write(18'h00024, 1);
      while (env.timing.last_bunch != target) env.wait_cycles(1);
      // R(T) is P0(T) + 40; the commit completes in R(T) + 64 + Dn, so a shadow write is refused
      // in that cycle and accepted in the next
      p0 = env.timing.cur_p0;
      if (i % 2) expect_write_at(AddrChipId, 9, p0 + 40 + 64 + new_delay, 2'b10);
      else expect_write_at(AddrChipId, 9, p0 + 40 + 64 + new_delay + 1, 2'b00);
      settle(4);
      check_drops(target, previous_target, old_delay, new_delay);
      previous_target = target;
      settle(6);
    end
  endtask

  task expect_write_at(bit [17:0] addr, bit [31:0] data, longint unsigned when,
                       bit [1:0] resp_expected);
    bcp_axil_txn txn;
    if (handshake_delay < 0) measure_handshake();
    if (env.cycle + 1 + handshake_delay > when) begin
      bcp_error($sformatf(
                "testbench: handshake planned for cycle %0d, already cycle %0d", when, env.cycle));
      return;
    end
    env.wait_until(when - handshake_delay - 1);
    txn = env.axil.write_nb(addr, data);
    wait (txn.done);
    if (txn.accept_cycle != when)
      bcp_error(
          $sformatf(
          "testbench: write 0x%05h handshake in %0d, planned %0d", addr, txn.accept_cycle, when));
    else if (txn.resp != resp_expected)
      bcp_error($sformatf(
                "write 0x%05h with handshake in cycle %0d answered %0d, expected %0d",
                addr,
                when,
                txn.resp,
                resp_expected
                ));
  endtask

  // crossing T - j keeps its frame exactly when 10 j >= Do - Dn + 10
  function void check_drops(int unsigned target, int unsigned previous_target,
                            int unsigned old_delay, int unsigned new_delay);
    // crossings before the previous token belong to the previous change
    int unsigned span = (target + 3564 - previous_target) % 3564;
    for (int j = 1; j < span && j <= 60; j++) begin
      int unsigned bunch = bcp_bunch_add(target, -j);
      bit kept = 10 * j + int'(new_delay) >= int'(old_delay) + 10;
      bcp_side_frame f = seen_side(bunch);
      bit seen = f != null && seen_result(
          bunch
      ) != null && f.word0_cycle > seen_result(
          bunch
      ).word0_cycle;
      if (seen_result(bunch) == null) continue;
      if (seen != kept)
        bcp_error($sformatf(
                  "SIDE_DELAY %0d to %0d, crossing T-%0d (bunch %0d): %s, expected %s",
                  old_delay,
                  new_delay,
                  j,
                  bunch,
                  seen ? "sent" : "dropped",
                  kept ? "sent" : "dropped"
                  ));
    end
  endfunction

  // a CRC error on input A and a loss of lock on input B
  task side_faults();
    int unsigned target;
    int unsigned crc_bunch, lock_bunch;
    int overflow_input = 0;
    void'($value$plusargs("overflow_input=%d", overflow_input));
    start(80);
    traffic_setup(36, 5, 2, 12);
    set_side(2'b11, 12, 3);
    side_commit(4, target);
    settle(12);
    check_side_errors(2'b00);
    env.side_driver.inject(0, SIDE_FAULT_CRC, 11);
    crc_bunch = bcp_bunch_add(env.timing.source_bunch, 1);
    settle(16);
    check_flags(crc_bunch, 0, 1);
    check_side_counters();
    check_side_errors(2'b01);
    env.side_driver.inject(1, SIDE_FAULT_SOF_MISSING);
    lock_bunch = bcp_bunch_add(env.timing.source_bunch, 1);
    settle(16);
    check_side_counters();
    check_side_status();
    check_side_errors(2'b10);
    // a stopped input, then one far ahead of its release overflows the lane
    env.side_driver.inject(overflow_input, SIDE_FAULT_STOP, 2);
    settle(10);
    env.side_driver.set_skew(overflow_input, 36 + 39 + 12 - 3 - 95);
    settle(12);
    env.side_driver.set_slack(overflow_input, 36 + 39 + 12, 5);
    settle(20);
    check_side_counters();
    check_side_status();
  endtask

  // input k of bunch: zeroed in the faulty crossing only, for a CRC error
  function void check_flags(int unsigned bunch, int k, int zeroed_crossings);
    for (int j = -1; j <= zeroed_crossings; j++) begin
      bcp_side_frame f = seen_side(bcp_bunch_add(bunch, j));
      bit expected = j >= 0 && j < zeroed_crossings;
      if (f == null) begin
        bcp_error($sformatf("no side frame of bunch %0d", bcp_bunch_add(bunch, j)));
        continue;
      end
      if (f.words[0][14+k] != expected || (expected && !f.words[0][13]))
        bcp_error($sformatf(
                  "bunch %0d: word 0 %016h, input %0d zeroed expected %0d with tree error",
                  bcp_bunch_add(
                      bunch, j
                  ),
                  f.words[0],
                  k,
                  expected
                  ));
    end
  endfunction

  // inputs off while their sources send, fail or stay silent: the own list alone
  task side_disabled();
    int checked = 0;
    start(60);
    traffic_setup(40, 5, 5, 0);
    set_side(2'b00, 0, 77);
    commit();
    settle(10);
    write(AddrErrorStatus, 32'hFFFF_FFFF);
    write(AddrStripErrorStatus, 32'hFFFF_FFFF);
    for (int n = 0; n < 12; n++) begin
      env.side_driver.inject(n % 2, bcp_side_fault_e'(1 + n % 7), n + 3);
      settle(3);
    end
    env.side_driver.set_active(2'b01);
    settle(10);
    write(18'h0001C, 32'h00C00000);
    settle(10);
    for (int i = env.side_scoreboard.seen_log.size() - 1; i >= 0 && checked < 20; i--) begin
      bcp_side_frame f = env.side_scoreboard.seen_log[i];
      bcp_result_frame r = seen_result(f.words[0][11:0]);
      bcp_word_t own[10];
      if (r == null) continue;
      checked++;
      own_of_result(r.words, 77, own);
      foreach (own[w])
      if (f.words[w] != own[w])
        bcp_error($sformatf(
                  "inputs off, bunch %0d word %0d: %016h, own list %016h",
                  f.words[0][11:0],
                  w,
                  f.words[w],
                  own[w]
                  ));
    end
    if (checked < 20) bcp_error($sformatf("inputs off: %0d frames checked", checked));
    check_side_counters();
    check_side_errors(2'b00);
    check_side_status();
  endtask

  // receiver errors of input A around S(x) - 1 of the commits that enable and disable it, at
  // SIDE_DELAY 511
  task error_window();
    int unsigned target;
    int slack[2] = '{5, 5};
    longint unsigned p0;
    start(40);
    traffic_setup(40, 5, 5, 0);
    settle(10);
    env.side_driver.set_active(2'b11);
    write(AddrSideDelay, 511);
    target = bcp_bunch_add(env.timing.last_bunch, 4);
    drive_from(target, 40 + 39 + 511, slack);
    side_commit(4, target);
    settle(4);
    check_side_errors(2'b00);
    write(AddrSideEnable, 2'b01);
    target = bcp_bunch_add(env.timing.last_bunch, 12);
    write(18'h00020, target);
    write(18'h00024, 1);
    while (env.timing.source_bunch != bcp_bunch_add(target, -7)) env.wait_cycles(1);
    env.side_driver.inject(0, SIDE_FAULT_CRC, 3);
    while (env.timing.source_bunch != bcp_bunch_add(target, 1)) env.wait_cycles(1);
    env.side_driver.inject(0, SIDE_FAULT_CRC, 4);
    while (env.timing.last_bunch != target) env.wait_cycles(1);
    p0 = env.timing.cur_p0;
    // the CRC error of crossing x - 6 is found near S(x) - 59, that of x + 2 near S(x) + 21
    env.wait_until(p0 + 590 - 40);
    check_side_errors(2'b00);
    env.wait_until(p0 + 590 + 60);
    check_side_errors(2'b01);

    // and around S(y) - 1 of the commit that disables it again: x - 6 still counts, x + 2 not
    write(AddrSideEnable, 2'b00);
    target = bcp_bunch_add(env.timing.last_bunch, 12);
    write(18'h00020, target);
    write(18'h00024, 1);
    while (env.timing.source_bunch != bcp_bunch_add(target, -7)) env.wait_cycles(1);
    env.side_driver.inject(0, SIDE_FAULT_CRC, 5);
    while (env.timing.source_bunch != bcp_bunch_add(target, 1)) env.wait_cycles(1);
    env.side_driver.inject(0, SIDE_FAULT_CRC, 6);
    while (env.timing.last_bunch != target) env.wait_cycles(1);
    p0 = env.timing.cur_p0;
    env.wait_until(p0 + 590 - 40);
    check_side_errors(2'b01);
    env.wait_until(p0 + 590 + 60);
    check_side_errors(2'b00);
    check_side_counters();
  endtask

  // every side setting changes on the crossing that carries an accept
  task commit_accept();
    int unsigned target;
    bcp_side_frame earlier, token;
    int slack[2] = '{2, 4};
    start(60);
    traffic_setup(40, 2, 4, 20);
    set_side(2'b01, 20, 11);
    side_commit(4, target);
    settle(10);
    set_side(2'b10, 55, 200);
    target = bcp_bunch_add(env.timing.last_bunch, 5);
    drive_from(target, 40 + 39 + 55, slack);
    write(18'h00020, target);
    write(18'h00024, 1);
    while (env.timing.source_bunch != bcp_bunch_add(target, -1)) env.wait_cycles(1);
    env.timing.request_accept(1);
    while (env.rt_model.commit_pending) env.wait_cycles(1);
    settle(10);
    earlier = seen_side(bcp_bunch_add(target, -1));
    token   = seen_side(target);
    if (earlier == null || token == null) bcp_error("no side frames around the token crossing");
    else begin
      for (int w = 1; w <= 8; w++) begin
        if (token.words[w][0] && token.words[w][55:48] != 200)
          bcp_error($sformatf(
                    "token crossing word %0d carries chip ID %0d", w, token.words[w][55:48]));
        if (earlier.words[w][0] && earlier.words[w][55:48] == 200)
          bcp_error($sformatf("crossing before the token, word %0d carries the new chip ID", w));
      end
      if (token.words[0][15:14] != 2'b10 || !token.words[0][13])
        bcp_error($sformatf(
                  "token crossing word 0 %016h: input B enabled and zeroed expected", token.words[0]
                  ));
    end
    settle(4);
  endtask

  // a bcr inside the orbit; the upstream chips take it too
  task side_bcr();
    int unsigned target;
    longint unsigned p0;
    int unsigned delay = 25;
    int slack[2] = '{4, 8};
    int ls, ds;
    int first = -1;
    void'($value$plusargs("side_delay=%d", delay));
    void'($value$plusargs("slack_a=%d", slack[0]));
    void'($value$plusargs("slack_b=%d", slack[1]));
    ls = 40 + 39 + delay;
    ds = ls - 22;
    start(80);
    traffic_setup(40, slack[0], slack[1], delay);
    set_side(2'b11, delay, 4);
    side_commit(4, target);
    settle(12);
    env.timing.request_bcr();
    while (env.side_model.bcr_resyncs == 0) env.wait_cycles(1);
    p0 = env.side_model.bcr_p0;
    if (env.side_model.bcr_resync_cycle != p0 + ds)
      bcp_error($sformatf(
                "side model: bcr resync in P0(n) + %0d, Ds is %0d",
                env.side_model.bcr_resync_cycle - p0,
                ds
                ));
    settle(20 + (ls + 9) / 10);
    // crossings n - 2 to n + Js + 1 zeroed on each input, Js = ceil((s - 19) / 10) + 1
    foreach (env.side_scoreboard.seen_log[i])
      if (env.side_scoreboard.seen_log[i].words[0][11:0] == 0 && i >= 3) first = i;
    if (first < 0) begin
      bcp_error("no side frame of the crossing that carried the bcr");
      return;
    end
    for (int j = -3; j <= 10; j++) begin
      bcp_side_frame f;
      if (first + j >= env.side_scoreboard.seen_log.size()) begin
        bcp_error($sformatf("no side frame of crossing n + (%0d)", j));
        continue;
      end
      f = env.side_scoreboard.seen_log[first+j];
      for (int k = 0; k < 2; k++) begin
        int js = ceil_tenth(slack[k] - 19) + 1;
        bit zeroed = j >= -2 && j <= js + 1;
        if (f.words[0][14+k] != zeroed || (zeroed && !f.words[0][13]))
          bcp_error($sformatf(
                    "crossing n + (%0d) (bunch %0d), input %0d at slack %0d: word 0 %016h, zeroed expected %0d",
                    j,
                    f.words[0][11:0],
                    k,
                    slack[k],
                    f.words[0],
                    zeroed
                    ));
      end
    end
    check_side_counters();
  endtask

  // a latency change and a timing resync with both inputs on
  task latency_change();
    int unsigned target;
    int slack[2] = '{1, 6};
    int unsigned delay = 16;
    void'($value$plusargs("side_delay=%d", delay));
    start(80);
    traffic_setup(40, 1, 6, delay);
    set_side(2'b11, delay, 21);
    side_commit(4, target);
    settle(10);
    set_latency(60);
    target = bcp_bunch_add(env.timing.last_bunch, 4);
    drive_from(bcp_bunch_add(target, 1), 60 + 39 + delay, slack);
    side_commit(4, target);
    settle(12);
    check_used_again(2);
    set_latency(30);
    target = bcp_bunch_add(env.timing.last_bunch, 4);
    drive_from(bcp_bunch_add(target, 1), 30 + 39 + delay, slack);
    side_commit(4, target);
    settle(12);
    check_used_again(2);
    // resync moving the phase by 14 cycles; the sources follow
    begin
      int unsigned bunch = env.timing.source_bunch;
      longint unsigned p0;
      while (env.timing.source_bunch == bunch) env.wait_cycles(1);
      env.timing.shift_schedule(14, 1);
      bunch = env.timing.source_bunch;
      while (env.timing.source_bunch == bunch) env.wait_cycles(1);
      p0 = env.timing.nominal_q[env.timing.nominal_q.size()-1].p0_cycle;
      env.wait_until(p0 + 1);
      write(18'h00008, 1);
    end
    settle(20);
    check_used_again(2);
    check_side_counters();
  endtask

  // Timing resyncs whose restarting strobe comes in each phase of a crossing, or one or two
  // crossings late, while both upstream chips send live lists. The chips upstream take the same
  // restarts, so they send nothing for the crossings whose releases the restart cancels, and their
  // frames follow the new phase from the next crossing on. Both inputs must be zeroed after each
  // restart and used again once the lanes are emptied at Fs. At slacks near the skew limit the frames
  // of the first crossings after a restart arrive before Fs - 2 and are discarded there.
  task resync_phases();
    int unsigned target;
    int unsigned delay = 16;
    int skip_phase = -1;
    int slack[2] = '{3, 8};
    int shifts[$] = '{5, 1, 7, 3, 9, 6, 2, 8, 4, 10, 14, 25, 17};
    int recovery;
    void'($value$plusargs("side_delay=%d", delay));
    void'($value$plusargs("skip_phase=%d", skip_phase));
    void'($value$plusargs("slack_a=%d", slack[0]));
    void'($value$plusargs("slack_b=%d", slack[1]));
    recovery = (40 + 39 + delay + slack[0] + slack[1] + 9) / 10 + 10;
    start(80);
    traffic_setup(40, slack[0], slack[1], delay);
    env.side_driver.mode[1] = SIDE_LISTS_TIES;
    set_side(2'b11, delay, 33);
    side_commit(4, target);
    env.timing.min_accept_spacing = 4;
    env.timing.accept_per_mille   = 60;
    settle(10);
    check_used_again(3);
    foreach (shifts[i]) begin
      int unsigned bunch = env.timing.source_bunch;
      int unsigned checked = env.side_scoreboard.checked;
      int zeroed[2] = '{0, 0};
      longint unsigned p0;
      if (shifts[i] % 10 == skip_phase) continue;
      while (env.timing.source_bunch == bunch) env.wait_cycles(1);
      env.timing.shift_schedule(shifts[i], (shifts[i] + 3) / 10);
      bunch = env.timing.source_bunch;
      while (env.timing.source_bunch == bunch) env.wait_cycles(1);
      p0 = env.timing.nominal_q[env.timing.nominal_q.size()-1].p0_cycle;
      env.wait_until(p0 + 1);
      write(18'h00008, 1);
      env.wait_until(p0 + 10 + shifts[i]);
      env.side_driver.cancel(p0 + 10 + shifts[i] - 40, p0 + 10 + shifts[i]);
      settle(recovery);
      if (env.timing.resync_cycle != p0 + 10 + shifts[i])
        bcp_error($sformatf(
                  "testbench: restarting strobe in cycle %0d, planned %0d",
                  env.timing.resync_cycle,
                  p0 + 10 + shifts[i]
                  ));
      // counted from the end, because the log drops its oldest frames beyond 600
      for (int n = 1; n <= env.side_scoreboard.checked - checked; n++) begin
        bcp_side_frame f = env.side_scoreboard.seen_log[env.side_scoreboard.seen_log.size()-n];
        for (int k = 0; k < 2; k++) zeroed[k] += f.words[0][14+k];
      end
      if (zeroed[0] < 2 || zeroed[1] < 2)
        bcp_error($sformatf(
                  "resync by %0d cycles: inputs zeroed in %0d and %0d frames, probation needs 2",
                  shifts[i],
                  zeroed[0],
                  zeroed[1]
                  ));
      check_used_again(3);
    end
    check_side_counters();
  endtask

  // side_resync_burst

  // Tower links and both side inputs at fixed slacks of 0 to 5 cycles, one commit of LATENCY and
  // SIDE_DELAY that enables both inputs, then two bursts of 8 to 12 timing resyncs, each settled for
  // twice the side release latency. The side sources are chips that release at LATENCY 40 (20 with
  // +upstream_latency=20), so a restart cancels only their frames of crossings begun in those cycles
  // before it, and the frames of the other cancelled crossings reach the lanes from Fs on. Every Fs
  // must empty the lanes, so that neither lane overflows. The sources take the token crossing on
  // the new SIDE_DELAY and the crossing after it on the new LATENCY, as the releases do.
  task resync_burst();
    int latency = 255;
    int unsigned delay = 511;
    int upstream_latency = 40;
    int unsigned target;
    int tower_slack[12];
    int slack[2];
    int phases[2][$];
    bit [31:0] data;
    bit all_phases = $test$plusargs("all_phases");
    void'($value$plusargs("upstream_latency=%d", upstream_latency));
    if ($test$plusargs("drawn_schedule")) begin
      latency = $urandom_range(120, 60);
      delay   = $urandom_range(400, 200);
    end
    draw_burst_phases(all_phases, phases);
    begin
      string listed[2] = '{"", ""};
      foreach (phases[burst, i])
      listed[burst] = {listed[burst], $sformatf(" %0d", phases[burst][i])};
      $display("side_resync_burst: LATENCY %0d, SIDE_DELAY %0d, restart phases%s and%s", latency,
               delay, listed[0], listed[1]);
    end
    env.max_cycles = 200000;
    start(200);
    env.links.towers.mode = TOWERS_CLUSTERED;
    program_loose(40);
    foreach (tower_slack[link]) begin
      tower_slack[link] = $urandom_range(5);
      env.links.set_skew(link, 40 - 3 - tower_slack[link]);
    end
    foreach (slack[k]) slack[k] = $urandom_range(5);
    env.side_driver.set_active(2'b11);
    for (int k = 0; k < 2; k++) env.side_driver.set_slack(k, 40 + 39 + delay, slack[k]);
    settle(10);

    set_latency(latency);
    set_side(2'b11, delay, 45);
    target = bcp_bunch_add(env.timing.last_bunch, 4);
    fork
      follow_commit(target, latency, delay, tower_slack, slack);
    join_none
    side_commit(4, target);
    env.timing.min_accept_spacing = 1;
    env.timing.accept_per_mille   = 100;
    env.wait_cycles(latency + delay + 400);
    check_used_again(3);

    for (int burst = 0; burst < 2; burst++) begin
      resyncs_in_burst(phases[burst], upstream_latency);
      env.wait_cycles(2 * (latency + delay) + 600);
      check_used_again(3);
    end

    env.timing.accept_per_mille = 0;
    settle(10);
    for (int k = 0; k < 2; k++) begin
      read(side_lane_addr(k, 2), data);
      if (data != 0)
        bcp_error(
            $sformatf(
            "side input %s OVERFLOWS %0d after the bursts, expected 0", k == 0 ? "A" : "B", data));
    end
    check_side_counters();
    if (env.ro_scoreboard.events_compared < 20)
      bcp_error($sformatf("only %0d events compared", env.ro_scoreboard.events_compared));
  endtask

  // 8 to 12 restart phases a burst, phase 6 left out, or with every phase in one of the two bursts
  function void draw_burst_phases(bit all_phases, output int phases[2][$]);
    int drawn [$];
    int counts[2];
    foreach (counts[burst]) counts[burst] = $urandom_range(12, 8);
    for (int phase = 0; phase < 10 && all_phases; phase++) drawn.push_back(phase);
    while (drawn.size() < counts[0] + counts[1]) begin
      int phase = $urandom_range(9);
      if (phase != 6 || all_phases) drawn.push_back(phase);
    end
    drawn.shuffle();
    foreach (counts[burst]) repeat (counts[burst]) phases[burst].push_back(drawn.pop_front());
  endfunction

  // the sources move to the committed schedule once the token crossing is planned
  task follow_commit(int unsigned target, int latency, int unsigned delay, int tower_slack[12],
                     int slack[2]);
    while (env.timing.source_bunch != target) env.wait_cycles(1);
    foreach (tower_slack[link]) env.links.set_skew(link, latency - 3 - tower_slack[link]);
    drive_from(bcp_bunch_add(target, 1), latency + 39 + delay, slack);
  endtask

  // Each CONTROL write has its handshake 12 to 30 cycles after the strobe that the previous one
  // restarted on (the first after a planned strobe), and the next strobe after it restarts in the
  // given phase.
  task resyncs_in_burst(int phases[$], int upstream_latency);
    int gaps[$];
    longint unsigned handshake[$];
    longint unsigned restart[$];
    longint unsigned strobe;
    bit landed;
    if (handshake_delay < 0) measure_handshake();
    strobe = env.timing.next_p0;
    foreach (phases[i]) begin
      int after = $urandom_range(30, 12);
      handshake.push_back(strobe + after);
      repeat (after / 10) gaps.push_back(10);
      strobe += 10 * (after / 10);
      // phases 7 to 9 end the strobed crossing or, every other time, the unstrobed one after it
      if (phases[i] >= 7 && after % 10 < phases[i] && $urandom_range(1)) begin
        gaps.push_back(phases[i]);
        strobe += phases[i];
      end else begin
        gaps.push_back(10 + phases[i]);
        strobe += 10 + phases[i];
      end
      restart.push_back(strobe);
    end
    env.timing.plan_gaps(gaps);
    foreach (handshake[i]) begin
      write_at(18'h00008, 1, handshake[i], landed);
      if (!landed) bcp_error("testbench: a CONTROL write missed its cycle");
      env.wait_until(restart[i]);
      env.side_driver.cancel(restart[i] - upstream_latency, restart[i]);
      env.wait_cycles(1);
      if (env.timing.resync_cycle != restart[i])
        bcp_error($sformatf(
                  "testbench: restarting strobe in cycle %0d, planned %0d",
                  env.timing.resync_cycle,
                  restart[i]
                  ));
    end
  endtask

  // both inputs used in the last few frames
  function void check_used_again(int frames);
    if (env.side_scoreboard.seen_log.size() < frames) begin
      bcp_error("fewer side frames than the check needs");
      return;
    end
    for (int n = 1; n <= frames; n++) begin
      bcp_side_frame f = env.side_scoreboard.seen_log[env.side_scoreboard.seen_log.size()-n];
      if (f.words[0][15:14] != 0)
        bcp_error($sformatf("bunch %0d: inputs still zeroed (%016h)", f.words[0][11:0], f.words[0]
                  ));
    end
  endfunction

  task side_registers();
    int unsigned target;
    bit [31:0] data;
    bit [1:0] resp;
    start(0);
    expect_read(AddrSideEnable, 0, "SIDE_ENABLE after reset");
    expect_read(AddrSideDelay, 0, "SIDE_DELAY after reset");
    expect_read(AddrChipId, 0, "CHIP_ID after reset");
    expect_read(AddrSideStatus, 32'h0000000C, "SIDE_STATUS after reset");
    for (int k = 0; k < 2; k++)
      for (int r = 0; r < 4; r++)
        expect_read(side_lane_addr(k, r), 0, "side lane counter after reset");
    expect_write(AddrSideEnable, 4, 2'b10, "SIDE_ENABLE out of range");
    expect_write(AddrSideDelay, 512, 2'b10, "SIDE_DELAY out of range");
    expect_write(AddrChipId, 256, 2'b10, "CHIP_ID out of range");
    expect_write(AddrSideStatus, 0, 2'b10, "SIDE_STATUS is read only");
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < 4; r++)
      expect_write(side_lane_addr(k, r), 0, 2'b10, "side lane counter is read only");
      expect_write(side_lane_addr(k, 4), 0, 2'b00, "ALIGN_CLEAR");
    end
    expect_write(18'h03010, 0, 2'b10, "unlisted side address");
    expect_write(18'h03140, 0, 2'b10, "side lane 2");
    env.axil.read(18'h03FFC, data, resp);
    if (resp != 2'b10) bcp_error("unlisted side address 0x03ffc read not refused");
    set_side(2'b01, 511, 255);
    expect_read(AddrSideEnable, 1, "SIDE_ENABLE shadow");
    expect_read(AddrSideDelay, 511, "SIDE_DELAY shadow");
    expect_read(AddrChipId, 255, "CHIP_ID shadow");
    expect_read(AddrSideStatus, 32'h0000000C, "SIDE_STATUS before the commit");
    // writes refused while the commit is pending
    write(18'h00020, bcp_bunch_add(env.timing.last_bunch, 4));
    write(18'h00024, 1);
    expect_write(AddrSideEnable, 2, 2'b10, "SIDE_ENABLE while pending");
    expect_write(AddrSideDelay, 7, 2'b10, "SIDE_DELAY while pending");
    expect_write(AddrChipId, 7, 2'b10, "CHIP_ID while pending");
    while (env.rt_model.commit_pending) env.wait_cycles(1);
    env.wait_cycles(20);
    // input A enabled with nothing arriving and input B off both keep a count of 2
    expect_read(AddrSideStatus, 32'hFF01FF0D, "SIDE_STATUS after the commit");
    expect_read(AddrSideEnable, 1, "SIDE_ENABLE after the commit");
    write(AddrSideEnable, 0);
    write(AddrSideDelay, 0);
    write(AddrChipId, 0);
    side_commit(4, target);
    check_side_status();
  endtask
endclass
