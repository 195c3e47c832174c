class bcp_tests_pb_strip extends bcp_tests_pb;
  localparam bit [21:0] StripLinks = 22'h3FF000;
  localparam bit [21:0] AllLinks = 22'h3FFFFF;
  localparam bit [17:0] StripEnable = 18'h02010;
  localparam bit [17:0] ErrorStatus = 18'h0002C;
  localparam bit [17:0] StripErrorStatus = 18'h00040;
  localparam bit [17:0] StripProbation = 18'h06400;
  localparam bit [17:0] Version = 18'h00004;

  int unsigned shape_failed, shape_passed;

  function new(bcp_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name);
    case (name)
      "pb_strip_play": strip_play();
      "pb_strip_raw": strip_raw();
      "pb_strip_delay": strip_delay();
      "pb_strip_access": strip_access();
      "pb_strip_disabled": strip_disabled();
      "spy_strip": spy_strip();
      "pb_strip_reset": strip_reset();
      default: bcp_error($sformatf("unknown test %s", name));
    endcase
  endtask

  static function bit [21:0] strip_bits(bit [9:0] strips);
    return {strips, 12'h000};
  endfunction

  // setup

  // sets k and k + 8 share their cluster thresholds and only sets 0 to 7 have shape tests, so a hit
  // of k + 8 without k is a shape test that failed
  task program_twins();
    for (int k = 0; k < 16; k++)
    for (int c = 0; c < 8; c++) set_thresholds(k, c, 20 + 5 * (k % 8), 1023, 1023, 1023);
    for (int k = 0; k < 8; k++) begin
      write(18'h09040 + 4 * k, 1 + k % 7);
      for (int b = 0; b < 8; b++)
      write(18'h09400 + 18'h80 * k + 4 * b, {
            8'd0, 8'($urandom_range(200, 60)), 8'($urandom_range(90, 10)), 8'($urandom_range(200, 60))
            });
    end
  endtask

  // tower traffic on the ports, strip links enabled on theirs, shape tests on
  task setup_strips(bit [9:0] enabled, bit traffic = 1, int latency = 40);
    env.links.enabled = traffic;
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.strips.strips.mode = STRIPS_RANDOM;
    env.strips.strips.occupancy_per_mille = 500;
    env.strips.strips.max_value = 200;
    env.min_frames = 50;
    env.start();
    program_twins();
    env.strips.set_active(traffic ? 10'h3FF : 10'h000);
    for (int j = 0; j < 10; j++) env.strips.set_skew(j, 2 + j);
    if (latency != 40) set_latency(latency);
    write(StripEnable, enabled);
    commit();
    settle(6);
  endtask

  // strip patterns from the strip generator; header, reserved bits and CRC are random, so only
  // normal mode makes frames that a receiver takes as good
  function void make_strip_patterns(int frames, bit [9:0] strips);
    for (int j = 0; j < 10; j++) if (strips[j]) pattern[12+j].delete();
    for (int f = 0; f < frames; f++) begin
      bit [31:0] groups[10][16];
      env.strips.strips.fill(groups);
      for (int j = 0; j < 10; j++) begin
        bcp_word_t words[10];
        if (!strips[j]) continue;
        bcp_strip_driver::build_frame($urandom_range(4095), groups[j], words);
        words[0][15:12] = $urandom_range(15);
        words[9][31:0]  = $urandom();
        foreach (words[w]) pattern[12+j].push_back(words[w]);
      end
    end
  endfunction

  task load_strips(int frames, bit [9:0] strips);
    make_strip_patterns(frames, strips);
    for (int j = 0; j < 10; j++) if (strips[j]) load_pattern(12 + j);
  endtask

  task set_link_delays(int latency, int slack[BCP_ALL_LINKS], bit [21:0] links);
    for (int link = 0; link < BCP_ALL_LINKS; link++)
    if (links[link]) write(delay_addr(link), latency - 11 - slack[link]);
    settle(10);
  endtask

  // checks

  // receiver and aligner registers of the given links against the model, read while nothing moves
  task check_counters(bit [21:0] links);
    bit [31:0] data;
    for (int link = 0; link < BCP_ALL_LINKS; link++) begin
      bcp_link_state ls = env.rt_model.links[link];
      int unsigned counts[7] = '{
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
      if (!links[link]) continue;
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
        read(r < 3 ? bcp_rx_addr(link, r + 1) : bcp_align_link_addr(link, r - 3), data);
        if (data != counts[r])
          bcp_error($sformatf("link %0d %s %0d, expected %0d", link, names[r], data, counts[r]));
      end
    end
  endtask

  task check_probation();
    bit [31:0] data;
    bit [9:0] expected = 0;
    for (int j = 0; j < 10; j++) expected[j] = env.rt_model.links[12+j].probation > 0;
    read(StripProbation, data);
    if (data != expected) bcp_error($sformatf("STRIP_PROBATION %08h, expected %03h", data, expected));
  endtask

  // twin sets of the objects of a range of bunches: shape tests that failed and that passed
  function void count_shapes(int unsigned first, int count);
    for (int n = 0; n < count; n++) begin
      bcp_result_frame f = frame_of(bcp_bunch_add(first, n));
      if (f == null) continue;
      for (int w = 1; w <= 8; w++) begin
        if (!f.words[w][0]) continue;
        for (int k = 0; k < 8; k++) begin
          if (f.words[w][16+k] && !f.words[w][8+k]) shape_failed++;
          if (f.words[w][16+k] && f.words[w][8+k]) shape_passed++;
        end
      end
    end
  endfunction

  // a stored frame that a receiver takes as CRC-good when played in raw mode
  function void seal(int link, int frame);
    bcp_word_t words[10];
    for (int w = 0; w < 10; w++) words[w] = pattern[link][10*frame+w];
    pattern[link][10*frame+9][31:0] = bcp_crc9(words);
  endfunction

  // pb_strip_play

  task strip_play();
    int unsigned switch_bunch;
    int back_bunch;
    longint unsigned on_cycle;
    int slack[BCP_ALL_LINKS];
    setup_strips(10'h3FF);
    load_strips(7, 10'h3FF);
    foreach (slack[i]) slack[i] = $urandom_range(20);
    set_link_delays(40, slack, StripLinks);
    env.timing.min_accept_spacing = 2;
    env.timing.request_accept(14);

    on_cycle = env.cycle;
    write(PlayEnable, StripLinks);
    settle(30);
    expect_value(PlayActive, StripLinks, "every strip link playing");
    expect_value(PlayEnable, StripLinks, "PLAY_ENABLE");
    switch_bunch = check_switches(1, on_cycle, StripLinks);
    check_first_used_after(on_cycle);
    check_clean(AllLinks, bcp_bunch_add(switch_bunch, 4), 18, "played strip links");
    count_shapes(bcp_bunch_add(switch_bunch, 4), 18);
    $display("shape tests on played strips: %0d failed, %0d passed", shape_failed, shape_passed);
    if (shape_failed == 0 || shape_passed == 0)
      bcp_error("the played strips made no shape test both fail and pass");
    for (int j = 0; j < 10; j++)
    if (play.played[12+j] < 20)
      bcp_error($sformatf("strip link %0d played %0d frames", j, play.played[12+j]));

    on_cycle = env.cycle;
    write(PlayEnable, 0);
    settle(6);
    env.timing.accept_per_mille = 0;
    wait_inactive(StripLinks);
    back_bunch = check_switches(0, on_cycle, StripLinks);
    settle(12);

    // a link back on its port hunts on the first port frame that starts at or after its slot, which
    // at the largest delay (29) and the smallest skew (2) here is the frame of the switch crossing
    // plus 4, so every link is used from the switch crossing plus 7
    if (back_bunch >= 0) begin
      longint unsigned last_p0 = play.p0_of_bunch[back_bunch] + 90;
      env.wait_until(last_p0 + env.rt_model.active.latency + BCP_WORD9_AFTER_RELEASE + 1);
      check_clean(AllLinks, bcp_bunch_add(back_bunch, 7), 3, "strip links back on their ports");
    end
    check_counters(AllLinks);
    check_probation();
    if (env.ro_scoreboard.events_compared < 10)
      bcp_error($sformatf("only %0d readout events compared", env.ro_scoreboard.events_compared));
  endtask

  // pb_strip_raw

  // strip link 0 plays a frame with a bad CRC and strip link 1 a good CRC on a wrong bunch number
  task strip_raw();
    bcp_word_t words[10];
    bit [31:0] groups[10][16];
    bit [31:0] data;
    int unsigned crc_before, bcn_before, raw_bunch[2];
    int unsigned base[BCP_ALL_LINKS][7];
    bit [9:0] expected_flags = 0;
    bit receiver_error = 0, aligner_error = 0;
    setup_strips(10'h3FF);
    env.strips.strips.fill(groups);
    for (int j = 0; j < 2; j++) begin
      bcp_strip_driver::build_frame(bcp_bunch_add(env.timing.last_bunch, j == 0 ? 40 : 1700), groups[j], words);
      if (j == 0) words[9][11] ^= 1'b1;
      pattern[12+j].delete();
      foreach (words[w]) pattern[12+j].push_back(words[w]);
      load_pattern(12 + j);
      write(delay_addr(12 + j), 20);
    end
    write(PlayEnable, strip_bits(10'h003));
    settle(10);

    // flags from clear once the switch has passed
    write(StripErrorStatus, 32'hFFFF_FFFF);
    write(ErrorStatus, 32'hFFFF_FFFF);
    env.wait_cycles(4);
    for (int link = 0; link < BCP_ALL_LINKS; link++) begin
      bcp_link_state ls = env.rt_model.links[link];
      base[link] = '{ls.crc_errors, ls.bcn_errors, ls.lock_losses, ls.tag_errors, ls.underflows, ls.overflows,
                     ls.aborts};
    end
    read(StripErrorStatus, data);
    if (data != 0) bcp_error($sformatf("STRIP_ERROR_STATUS %08h after clearing", data));
    crc_before = env.rt_model.links[12].crc_errors;
    bcn_before = env.rt_model.links[13].bcn_errors;
    env.timing.accept_per_mille = 300;

    // the set lands before one sample and the clear before the next
    wait_phase(6);
    write(PlayRaw, strip_bits(10'h003));
    wait_phase(7);
    write(PlayRaw, 0);
    settle(16);
    env.timing.accept_per_mille = 0;
    foreach (raw_bunch[j]) begin
      if (play.raw_frames[12+j] != 1 || play.raw_bunches[12+j].size() != 1) begin
        bcp_error($sformatf("strip link %0d played %0d raw frames, the test needs one", j, play.raw_frames[12+j]));
        return;
      end
      raw_bunch[j] = play.raw_bunches[12+j][0];
    end
    if (env.rt_model.links[12].crc_errors != crc_before + 1)
      bcp_error("raw strip frame with a bad CRC not counted by the model");
    if (env.rt_model.links[13].bcn_errors != bcn_before + 1)
      bcp_error("raw strip frame with a wrong bunch not counted by the model");

    // the raw frame is zeroed alone, bit 45 + j of the result frame
    for (int j = 0; j < 2; j++)
    for (int k = -3; k <= 3; k++) begin
      int z = zeroed_bit(bcp_bunch_add(raw_bunch[j], k), 12 + j);
      if (z != (k == 0))
        bcp_error($sformatf(
                  "strip link %0d raw frame in bunch %0d: bunch %0d zeroed %0d", j, raw_bunch[j],
                  bcp_bunch_add(raw_bunch[j], k), z));
    end

    // flags against the counts that moved since the clear
    for (int j = 0; j < 10; j++) begin
      bcp_link_state ls = env.rt_model.links[12+j];
      bit rx = ls.crc_errors != base[12+j][0] || ls.bcn_errors != base[12+j][1] ||
          ls.lock_losses != base[12+j][2];
      bit align = ls.tag_errors != base[12+j][3] || ls.underflows != base[12+j][4] ||
          ls.overflows != base[12+j][5] || ls.aborts != base[12+j][6];
      expected_flags[j] = rx || align;
      receiver_error |= rx;
      aligner_error |= align;
    end
    if (expected_flags != 10'h003)
      bcp_error($sformatf("testbench: strip links %03h counted errors, the raw frames give 003", expected_flags));
    read(StripErrorStatus, data);
    if (data != expected_flags)
      bcp_error($sformatf("STRIP_ERROR_STATUS %08h, expected %03h", data, expected_flags));
    read(ErrorStatus, data);
    if (data[1] != receiver_error || data[2] != aligner_error)
      bcp_error($sformatf("ERROR_STATUS %08h, expected receiver error %0d and aligner error %0d", data,
                          receiver_error, aligner_error));
    check_counters(AllLinks);
    write(PlayEnable, 0);
    settle(10);
    wait_inactive(StripLinks);
  endtask

  // pb_strip_delay

  // D = L - 11 - s plays a skew s between tower and strip links; results and latency do not move
  task strip_delay();
    int slack[BCP_ALL_LINKS];
    bcp_word_t reference[int unsigned][10];
    int compared = 0, timed = 0;
    int frames = 5;
    setup_strips(10'h3FF, 0, 100);
    load_all(frames, 12'hFFF);
    load_strips(frames, 10'h3FF);
    for (int phase = 0; phase < 3; phase++) begin
      longint unsigned on_cycle;
      int switch_bunch;
      foreach (slack[i]) slack[i] = 0;
      // towers late and strips early, then the reverse
      for (int link = 0; link < BCP_ALL_LINKS; link++)
      if (phase == 1) slack[link] = link < 12 ? $urandom_range(8) : $urandom_range(64, 40);
      else if (phase == 2) slack[link] = link < 12 ? $urandom_range(64, 40) : $urandom_range(8);
      if (phase == 1) slack[21] = 0;
      if (phase == 2) slack[0] = 0;
      set_link_delays(100, slack, AllLinks);
      on_cycle = env.cycle;
      write(PlayEnable, AllLinks);
      settle(45);
      switch_bunch = check_switches(1, on_cycle, AllLinks);
      check_first_used_after(on_cycle);
      count_shapes(bcp_bunch_add(switch_bunch, 3), 22);
      for (int k = 3; k < 25; k++) begin
        int unsigned bunch = bcp_bunch_add(switch_bunch, k);
        bcp_result_frame f = frame_of(bunch);
        int unsigned index;
        if (f == null || !play.frame_index[0].exists(bunch)) begin
          bcp_error($sformatf("no played result frame for bunch %0d", bunch));
          continue;
        end
        index = play.frame_index[0][bunch];
        for (int link = 1; link < BCP_ALL_LINKS; link++)
        if (play.frame_index[link][bunch] != index)
          bcp_error($sformatf("bunch %0d: links play different pattern frames", bunch));
        if (f.words[9][54:33] != 0) begin
          bcp_error($sformatf("skew phase %0d: bunch %0d zeroes links %06h", phase, bunch, f.words[9][54:33]));
          continue;
        end
        if (f.word0_cycle - play.p0_of_bunch[bunch] != 100 + BCP_WORD0_AFTER_RELEASE)
          bcp_error($sformatf(
                    "skew phase %0d: bunch %0d word 0 %0d cycles after phase 0, expected L + %0d = %0d",
                    phase,
                    bunch,
                    f.word0_cycle - play.p0_of_bunch[bunch],
                    BCP_WORD0_AFTER_RELEASE,
                    100 + BCP_WORD0_AFTER_RELEASE
                    ));
        timed++;
        if (phase == 0) begin
          reference[index] = f.words;
          continue;
        end
        if (!reference.exists(index)) continue;
        compared++;
        if (reference[index][0][59:12] != f.words[0][59:12] || reference[index][1:8] != f.words[1:8] ||
            reference[index][9][54:32] != f.words[9][54:32])
          bcp_error($sformatf("skew phase %0d: pattern frame %0d gives other results", phase, index));
      end
      write(PlayEnable, 0);
      settle(4);
      wait_inactive(AllLinks);
    end
    $display("skews: %0d results compared, %0d latencies checked, shape tests %0d failed, %0d passed",
             compared, timed, shape_failed, shape_passed);
    if (compared < 4 * frames) bcp_error($sformatf("only %0d skewed results compared", compared));
    if (shape_failed == 0 || shape_passed == 0) bcp_error("the played strips made no shape test both fail and pass");
  endtask

  // pb_strip_access

  task strip_access();
    bit [31:0] data;
    bcp_axil_txn write_txn, read_txn;
    int link = 15;
    bit [21:0] bit15 = 22'h008000;
    bit [17:0] unlisted[12] = '{18'h20000, 18'h20004, 18'h20008, 18'h2003C, 18'h20068, 18'h2007C, 18'h200A8,
                                18'h20100, 18'h2010C, 18'h23FFC, 18'h29000, 18'h2F000};
    setup_strips(10'h3FF);

    // fields, ranges and reset values
    expect_write(length_addr(12), 0, 2'b10, "strip PLAY_LENGTH 0");
    expect_write(length_addr(21), 26, 2'b10, "strip PLAY_LENGTH 26");
    expect_write(length_addr(21), 32'h10000019, 2'b10, "strip PLAY_LENGTH with bit 28");
    expect_write(length_addr(21), 25, 2'b00, "strip PLAY_LENGTH 25");
    expect_value(length_addr(21), 25, "strip PLAY_LENGTH");
    expect_value(length_addr(11), 1, "tower PLAY_LENGTH beside it");
    expect_value(length_addr(16), 1, "strip PLAY_LENGTH after reset");
    expect_write(delay_addr(20), 255, 2'b00, "strip PLAY_DELAY 255");
    expect_value(delay_addr(20), 255, "strip PLAY_DELAY");
    expect_value(delay_addr(8), 0, "tower PLAY_DELAY beside it");
    expect_write(delay_addr(20), 0, 2'b00, "strip PLAY_DELAY 0");
    expect_write(PlayRaw, 32'hFFFFFFFF, 2'b00, "PLAY_RAW every bit");
    expect_value(PlayRaw, 32'h00FFFFFF, "PLAY_RAW 24 links");
    expect_write(PlayRaw, 0, 2'b00, "PLAY_RAW 0");
    foreach (unlisted[i]) begin
      expect_write(unlisted[i], 1, 2'b10, "unlisted strip address");
      expect_read(unlisted[i], 2'b10, data, "unlisted strip address");
    end
    expect_write(spy_addr(12, 7, 0), 1, 2'b10, "strip SPY_BUF_LO write");
    expect_write(spy_addr(21, 255, 1), 1, 2'b10, "strip SPY_BUF_HI write");
    expect_value(spy_addr(21, 255, 1), 0, "unwritten strip spy word");
    expect_value(play_addr(19, 200, 0), 0, "unwritten strip playback word");
    expect_value(play_addr(19, 200, 1), 0, "unwritten strip playback word");

    // one holding register for both regions
    expect_write(play_addr(0, 0, 0), 32'hA5A50001, 2'b00, "tower low half at 0x14000");
    expect_write(play_addr(12, 0, 1), 32'h0B0B0002, 2'b00, "strip high half at 0x24004");
    expect_value(play_addr(12, 0, 0), 32'hA5A50001, "strip word with the tower low half");
    expect_value(play_addr(12, 0, 1), 32'h0B0B0002, "strip high half");
    expect_value(play_addr(0, 0, 0), 0, "tower low half write alone");
    expect_write(play_addr(21, 255, 0), 32'hC3C30003, 2'b00, "strip low half");
    expect_write(play_addr(11, 255, 1), 32'h0D0D0004, 2'b00, "tower high half");
    expect_value(play_addr(11, 255, 0), 32'hC3C30003, "tower word with the strip low half");
    expect_value(play_addr(21, 255, 0), 0, "strip low half write alone");
    expect_write(play_addr(17, 3, 1), 32'h0E0E0005, 2'b00, "second strip high half");
    expect_value(play_addr(17, 3, 0), 32'hC3C30003, "held low half reused");

    // a low-half write and a read of it presented in one cycle
    expect_write(play_addr(link, 4, 0), 32'h11111111, 2'b00, "low half");
    expect_write(play_addr(link, 4, 1), 32'h22222222, 2'b00, "high half");
    env.wait_cycles(1);
    write_txn = env.axil.write_nb(play_addr(link, 4, 0), 32'h33333333);
    read_txn  = env.axil.read_nb(play_addr(link, 4, 0));
    wait (write_txn.done && read_txn.done);
    if (write_txn.start_cycle != read_txn.start_cycle) bcp_error("testbench: write and read not presented together");
    if (read_txn.resp != 0 || read_txn.data != 32'h11111111)
      bcp_error($sformatf("strip PLAY_BUF_LO read beside its write: %08h resp %0d, expected the stored 11111111",
                          read_txn.data, read_txn.resp));
    expect_write(play_addr(link, 4, 1), 32'h44444444, 2'b00, "high half");
    expect_value(play_addr(link, 4, 0), 32'h33333333, "low half after the pair");

    // refused while enabled
    write(delay_addr(link), 200);
    write(length_addr(link), 2);
    expect_write(PlayEnable, bit15, 2'b00, "enable strip link 3");
    expect_write(play_addr(link, 4, 0), 1, 2'b10, "strip PLAY_BUF_LO write while enabled");
    expect_write(play_addr(link, 4, 1), 1, 2'b10, "strip PLAY_BUF_HI write while enabled");
    expect_read(play_addr(link, 4, 0), 2'b10, data, "strip PLAY_BUF_LO read while enabled");
    expect_read(play_addr(link, 4, 1), 2'b10, data, "strip PLAY_BUF_HI read while enabled");
    expect_write(length_addr(link), 3, 2'b10, "strip PLAY_LENGTH write while enabled");
    expect_read(length_addr(link), 2'b10, data, "strip PLAY_LENGTH read while enabled");
    expect_write(delay_addr(link), 3, 2'b10, "strip PLAY_DELAY write while enabled");
    expect_read(delay_addr(link), 2'b10, data, "strip PLAY_DELAY read while enabled");
    expect_write(play_addr(link + 1, 4, 1), 32'h55555555, 2'b00, "neighbor strip link while enabled");
    expect_write(play_addr(3, 4, 1), 32'h66666666, 2'b00, "tower link while enabled");
    expect_value(play_addr(link + 1, 4, 0), 32'h33333333, "holding register after a refused low half");
    expect_value(length_addr(link - 1), 1, "neighbor strip PLAY_LENGTH while enabled");

    // refused while active only: the sample saw the enable, the delayed slot has not come
    while (play.enable_samples[link] == 0) env.wait_cycles(1);
    write(PlayEnable, 0);
    read(PlayActive, data);
    if (data != bit15) bcp_error($sformatf("PLAY_ACTIVE %06h after the enable was sampled and cleared", data));
    expect_write(play_addr(link, 4, 1), 1, 2'b10, "strip PLAY_BUF_HI write while active");
    expect_read(play_addr(link, 4, 0), 2'b10, data, "strip PLAY_BUF_LO read while active");
    expect_write(length_addr(link), 3, 2'b10, "strip PLAY_LENGTH write while active");
    expect_write(delay_addr(link), 3, 2'b10, "strip PLAY_DELAY write while active");
    read(PlayActive, data);
    if (data != bit15) bcp_error("testbench: PLAY_ACTIVE fell before the accesses were tried");
    wait_inactive(bit15);
    if (play.switch_log.size() != 2)
      bcp_error($sformatf("%0d switches, expected to playback and back", play.switch_log.size()));
    expect_value(play_addr(link, 4, 1), 32'h44444444, "strip buffer word after refused writes");
    expect_value(length_addr(link), 2, "strip PLAY_LENGTH after refused writes");
    expect_value(delay_addr(link), 200, "strip PLAY_DELAY after refused writes");
    expect_write(delay_addr(link), 0, 2'b00, "strip PLAY_DELAY once inactive");
    settle(5);
  endtask

  // pb_strip_disabled

  // strip link 5 is off and plays good and faulty frames; the model keeps it out of every frame,
  // event and flag, so the scoreboards check that it changes nothing else
  task strip_disabled();
    bit [31:0] data;
    int link = 17;
    bit [9:0] enabled = 10'h3DF;
    int unsigned crc_before, bcn_before;
    bit sealed = $test$plusargs("sealed");
    setup_strips(enabled);
    // In raw mode the random headers and CRCs give CRC errors, and sealed frames bunch-number errors.
    // With +sealed every frame is sealed and the CRC error comes from the port afterwards, so no
    // CRC-bad frame falls between two frames on a wrong bunch.
    make_strip_patterns(6, 10'h020);
    for (int f = 0; f < 6; f++) if (sealed || f == 1 || f == 3) seal(link, f);
    load_pattern(link);
    write(delay_addr(link), 17);
    settle(4);
    write(StripErrorStatus, 32'hFFFF_FFFF);
    write(ErrorStatus, 32'hFFFF_FFFF);
    env.wait_cycles(4);
    read(StripErrorStatus, data);
    if (data != 0) bcp_error($sformatf("STRIP_ERROR_STATUS %08h after clearing", data));
    crc_before = env.rt_model.links[link].crc_errors;
    bcn_before = env.rt_model.links[link].bcn_errors;
    env.timing.min_accept_spacing = 2;
    env.timing.accept_per_mille = 250;
    env.timing.request_accept(12);

    write(PlayEnable, strip_bits(10'h020));
    settle(20);
    expect_value(PlayActive, strip_bits(10'h020), "disabled strip link playing");
    write(PlayRaw, strip_bits(10'h020));
    settle(12);
    write(PlayRaw, 0);
    settle(8);
    write(18'h0001C, 1 << link);
    settle(8);
    write(PlayEnable, 0);
    settle(8);
    wait_inactive(StripLinks);
    if (sealed) begin
      settle(4);
      env.strips.inject(5, FAULT_CRC, 7);
    end
    env.timing.accept_per_mille = 0;
    settle(8);

    if (env.rt_model.links[link].crc_errors == crc_before || env.rt_model.links[link].bcn_errors == bcn_before)
      bcp_error("testbench: the faulty frames of the disabled link were not counted by the model");
    foreach (env.rt_scoreboard.seen_log[i])
    if (env.rt_scoreboard.seen_log[i].words[9][45+5])
      bcp_error($sformatf("bunch %0d: disabled strip link 5 zeroed", env.rt_scoreboard.seen_log[i].words[0][11:0]));
    read(StripErrorStatus, data);
    if (data != 0) bcp_error($sformatf("STRIP_ERROR_STATUS %08h from a disabled strip link", data));
    read(ErrorStatus, data);
    if (data[2:1] != 0) bcp_error($sformatf("ERROR_STATUS %08h from a disabled strip link", data));
    check_counters(AllLinks);
    check_probation();
    if (play.played[link] < 10) bcp_error($sformatf("the disabled strip link played %0d frames", play.played[link]));
    if (env.ro_scoreboard.events_compared < 10)
      bcp_error($sformatf("only %0d readout events compared", env.ro_scoreboard.events_compared));
  endtask

  // spy_strip

  // strip links 0 and 4 play, strip link 7 is off, strip link 2 sends a bad CRC, and a commit lands
  // inside the capture so the map version moves
  task spy_strip();
    int unsigned start, target;
    bit [31:0] data;
    bit [1:0] resp;
    bit [9:0] enabled = 10'h37F;
    int crossings = 8;
    bit crc_seen = 0, version_moved = 0;
    setup_strips(enabled);
    load_strips(4, 10'h011);
    write(delay_addr(12), 15);
    write(delay_addr(16), 22);
    write(PlayEnable, strip_bits(10'h011));
    settle(8);

    start = bcp_bunch_add(env.timing.last_bunch, 6);
    write(SpyStart, start);
    write(SpyCrossings, crossings);
    write(SpyCtrl, 1);
    target = bcp_bunch_add(start, 3);
    write(18'h00020, target);
    env.axil.write(18'h00024, 1, resp);
    if (resp != 0) bcp_error("commit ARM refused");
    while (env.timing.source_bunch != bcp_bunch_add(start, 2)) env.wait_cycles(1);
    env.strips.inject(2, FAULT_CRC, 13);
    do read(SpyStatus, data); while (!data[1]);
    expect_read(spy_addr(12, 0, 0), 2'b10, data, "strip spy read while running");
    expect_read(spy_addr(21, 9, 1), 2'b10, data, "strip spy read while running");
    expect_read(spy_addr(0, 9, 1), 2'b10, data, "tower spy read while running");
    wait_spy_done();
    read(SpyStatus, data);
    if (data[12:8] != crossings || data[27:16] != start)
      bcp_error($sformatf("SPY_STATUS %08h after capturing %0d from bunch %0d", data, crossings, start));
    while (env.rt_model.commit_pending) env.wait_cycles(10);

    // every half of every link, each checked by the model
    for (int link = 0; link < BCP_ALL_LINKS; link++)
    for (int w = 0; w < 10 * crossings; w++) begin
      read(spy_addr(link, w, 0), data);
      read(spy_addr(link, w, 1), data);
    end

    for (int k = 0; k < crossings; k++) begin
      for (int w = 0; w < 9; w++)
      if (play.spy_buffer[19][10*k+w] != 0)
        bcp_error($sformatf("disabled strip link 7: capture %0d word %0d %016h", k, w, play.spy_buffer[19][10*k+w]));
      if (play.spy_buffer[19][10*k+9][39:0] != 0)
        bcp_error($sformatf("disabled strip link 7: capture %0d word 9 %016h", k, play.spy_buffer[19][10*k+9]));
      for (int link = 0; link < BCP_ALL_LINKS; link++) begin
        bcp_word_t last = play.spy_buffer[link][10*k+9];
        if (last[51:40] != bcp_bunch_add(start, k))
          bcp_error($sformatf("link %0d capture %0d holds bunch %0d", link, k, last[51:40]));
        if (last[59:52] != play.spy_buffer[0][10*k+9][59:52])
          bcp_error($sformatf("link %0d capture %0d holds map version %0d", link, k, last[59:52]));
        if (link != 19 && link >= 12 && last[39:32] == 0)
          bcp_error($sformatf("enabled strip link %0d capture %0d with status 0", link - 12, k));
      end
      if (play.spy_buffer[14][10*k+9][33] == 0 && play.spy_buffer[14][10*k+9][39]) crc_seen = 1;
      if (k > 0 && play.spy_buffer[0][10*k+9][59:52] != play.spy_buffer[0][10*k-1][59:52]) version_moved = 1;
    end
    if (!crc_seen) bcp_error("the capture holds no zeroed frame with a bad CRC on strip link 2");
    if (!version_moved) bcp_error("the map version does not move inside the capture");
    if (play.spy_strip_crossings < crossings) bcp_error("testbench: the model stored no strip link status");
    write(PlayEnable, 0);
    settle(10);
  endtask

  // pb_strip_reset

  // reset while strip links play, then while a capture of them runs, and a read of VERSION presented
  // from the reset on
  task strip_reset();
    bcp_axil_txn txn;
    bit [31:0] data;
    setup_strips(10'h3FF);
    load_strips(2, 10'h3FF);
    load_all(2, 12'h00F);
    write(PlayEnable, 22'h3FF00F);
    settle(12);
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        load_strips(2, 10'h3FF);
        write(StripEnable, 10'h3FF);
        commit();
        write(PlayEnable, StripLinks);
        settle(8);
        write(SpyStart, bcp_bunch_add(env.timing.last_bunch, 3));
        write(SpyCrossings, 25);
        write(SpyCtrl, 1);
        do read(SpyStatus, data); while (!data[1]);
        settle(4);
        if (play.spy_release.size() < 3) bcp_error("testbench: capture not running at reset");
      end
      foreach (play.source[link])
      if (link >= 12 && link < BCP_ALL_LINKS && !play.source[link])
        bcp_error($sformatf("testbench: link %0d not playing at reset", link));
      env.hard_reset(6);
      wait (env.in_reset);
      txn = env.axil.read_nb(Version);
      wait (txn.done);
      if (txn.resp != 0 || txn.data != BCP_VERSION_VALUE || txn.start_cycle > env.reset_release_cycle)
        bcp_error($sformatf(
                  "VERSION read presented from reset on: %08h resp %0d, handshake in cycle %0d, first cycle after reset %0d",
                  txn.data, txn.resp, txn.accept_cycle, env.reset_release_cycle));
      expect_value(PlayEnable, 0, "PLAY_ENABLE after reset");
      expect_value(PlayActive, 0, "PLAY_ACTIVE after reset");
      expect_value(SpyStatus, 0, "SPY_STATUS after reset");
      expect_value(StripEnable, 0, "STRIP_ENABLE after reset");
      for (int j = 0; j < 10; j++) begin
        expect_value(length_addr(12 + j), 1, "strip PLAY_LENGTH after reset");
        expect_value(delay_addr(12 + j), 0, "strip PLAY_DELAY after reset");
        expect_value(play_addr(12 + j, 2 * j, j % 2), 0, "strip playback word after reset");
        expect_value(play_addr(12 + j, 19, 1), 0, "strip playback word after reset");
        expect_value(spy_addr(12 + j, 3 * j, j % 2), 0, "strip spy word after reset");
      end
      expect_value(play_addr(1, 3, 0), 0, "tower playback word after reset");
      expect_write(play_addr(14, 3, 1), 32'h55, 2'b00, "strip high half after reset");
      expect_value(play_addr(14, 3, 0), 0, "holding register after reset");

      // the strip links relock on their ports and are used after probation
      foreach (play.source[link]) if (play.source[link]) bcp_error("testbench: a link plays after reset");
      program_twins();
      write(StripEnable, 10'h3FF);
      commit();
      settle(8);
      check_clean(AllLinks, bcp_bunch_add(env.timing.last_bunch, -11), 3, "every link on its port after reset");
      check_counters(StripLinks);
    end
  endtask
endclass
