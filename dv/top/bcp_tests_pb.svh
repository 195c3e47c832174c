class bcp_tests_pb extends bcp_tests_rt;
  localparam bit [17:0] PlayEnable = 18'h10000;
  localparam bit [17:0] PlayRaw = 18'h10004;
  localparam bit [17:0] PlayActive = 18'h10008;
  localparam bit [17:0] SpyStart = 18'h10100;
  localparam bit [17:0] SpyCrossings = 18'h10104;
  localparam bit [17:0] SpyCtrl = 18'h10108;
  localparam bit [17:0] SpyStatus = 18'h1010C;

  bcp_play_model play;
  bcp_word_t pattern[BCP_ALL_LINKS][$];
  bit [31:0] held;
  localparam int RoundCycles = 90;
  bit polling;
  longint unsigned poll_from, poll_until = BCP_NEVER;
  bcp_axil_txn polls[$];
  int round_kind[$];
  longint unsigned round_p0[$];
  int reads_from[int];

  function new(bcp_env env);
    super.new(env);
    play = env.play;
  endfunction

  // links 12 and up are the strip links, whose per-link registers lie at base 0x20000
  static function bit [17:0] link_base(int link);
    return link < BCP_TOWER_LINKS ? 18'h10000 : 18'h20000;
  endfunction

  static function int link_offset(int link);
    return link < BCP_TOWER_LINKS ? link : link - BCP_TOWER_LINKS;
  endfunction

  static function bit [17:0] length_addr(int link);
    return link_base(link) + 18'h040 + 4 * link_offset(link);
  endfunction

  static function bit [17:0] delay_addr(int link);
    return link_base(link) + 18'h080 + 4 * link_offset(link);
  endfunction

  static function bit [17:0] play_addr(int link, int word, bit high);
    return link_base(link) + 18'h4000 + 18'h800 * link_offset(link) + 8 * word + 4 * high;
  endfunction

  static function bit [17:0] spy_addr(int link, int word, bit high);
    return link_base(link) + 18'hA000 + 18'h800 * link_offset(link) + 8 * word + 4 * high;
  endfunction

  // one transfer whose answer the test itself expects, on top of the model's own check
  task expect_write(bit [17:0] addr, bit [31:0] data, bit [1:0] resp_expected, string what = "");
    bit [1:0] resp;
    env.axil.write(addr, data, resp);
    if (resp != resp_expected)
      bcp_error($sformatf(
                "%s: write 0x%05h = %08h answered %0d, expected %0d", what, addr, data, resp, resp_expected));
  endtask

  task expect_read(bit [17:0] addr, bit [1:0] resp_expected, output bit [31:0] data, input string what = "");
    bit [1:0] resp;
    env.axil.read(addr, data, resp);
    if (resp != resp_expected)
      bcp_error($sformatf("%s: read 0x%05h answered %0d, expected %0d", what, addr, resp, resp_expected));
  endtask

  task expect_value(bit [17:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    expect_read(addr, 2'b00, data, what);
    if (data != value) bcp_error($sformatf("%s: 0x%05h reads %08h, expected %08h", what, addr, data, value));
  endtask

  // patterns

  function void make_patterns(int frames, bit [11:0] links);
    for (int link = 0; link < 12; link++) if (links[link]) pattern[link].delete();
    for (int f = 0; f < frames; f++) begin
      bit [9:0] image[12][48];
      env.links.towers.fill(image);
      for (int link = 0; link < 12; link++) begin
        bcp_word_t words[10];
        bit [9:0] slots[48];
        if (!links[link]) continue;
        foreach (slots[j]) slots[j] = image[link][j];
        bcp_link_driver::build_frame($urandom_range(4095), slots, words);
        words[0][15:12] = $urandom_range(15);
        words[9][31:0] = $urandom();
        foreach (words[w]) pattern[link].push_back(words[w]);
      end
    end
  endfunction

  // words that differ from the buffer are written, low half only when the holding register needs it
  task load_pattern(int link);
    bcp_axil_txn last;
    held = play.holding;
    foreach (pattern[link][a]) begin
      bcp_word_t word = pattern[link][a];
      if (word == play.buffer[link][a]) continue;
      if (word[31:0] != held) void'(env.axil.write_nb(play_addr(link, a, 0), word[31:0]));
      held = word[31:0];
      last = env.axil.write_nb(play_addr(link, a, 1), word[63:32]);
    end
    write(length_addr(link), pattern[link].size() / 10);
    if (last != null) wait (last.done);
    foreach (pattern[link][a])
    if (play.buffer[link][a] != pattern[link][a])
      bcp_error($sformatf("link %0d word %0d of the pattern not stored", link, a));
  endtask

  task load_all(int frames, bit [11:0] links);
    make_patterns(frames, links);
    for (int link = 0; link < 12; link++) if (links[link]) load_pattern(link);
  endtask

  // result frames the design sent, by bunch number
  function bcp_result_frame frame_of(int unsigned bunch);
    for (int i = env.rt_scoreboard.seen_log.size() - 1; i >= 0; i--)
    if (env.rt_scoreboard.seen_log[i].words[0][11:0] == bunch) return env.rt_scoreboard.seen_log[i];
    return null;
  endfunction

  function int zeroed_bit(int unsigned bunch, int link);
    bcp_result_frame f = frame_of(bunch);
    if (f == null) return -1;
    return f.words[9][33+link];
  endfunction

  // a link switched to playback hunts on its first frame, locks on the second and serves probation on
  // the second and third, so the fourth played frame is the first one used
  function void check_first_used(bcp_play_switch e);
    for (int k = 0; k <= 3; k++) begin
      int unsigned bunch = bcp_bunch_add(e.bunch, k);
      int z = zeroed_bit(bunch, e.link);
      if (z < 0) bcp_error($sformatf("link %0d: no result frame for bunch %0d", e.link, bunch));
      else if (z != (k < 3))
        bcp_error($sformatf(
                  "link %0d switched to playback in bunch %0d: bunch %0d zeroed %0d, expected %0d",
                  e.link,
                  e.bunch,
                  bunch,
                  z,
                  k < 3
                  ));
    end
  endfunction

  function int check_switches(bit to_play, int unsigned after, bit [21:0] links);
    int unsigned bunch;
    bit have = 0;
    bit [21:0] seen = 0;
    foreach (play.switch_log[i]) begin
      bcp_play_switch e = play.switch_log[i];
      if (e.cycle < after || e.to_play != to_play) continue;
      if (!links[e.link]) bcp_error($sformatf("link %0d switched unexpectedly in bunch %0d", e.link, e.bunch));
      seen[e.link] = 1;
      if (have && e.bunch != bunch)
        bcp_error($sformatf("links switched in bunches %0d and %0d after one write", bunch, e.bunch));
      bunch = e.bunch;
      have  = 1;
    end
    if (seen != links) bcp_error($sformatf("links %06h switched, expected %06h", seen, links));
    return have ? int'(bunch) : -1;
  endfunction

  function void check_first_used_after(longint unsigned after);
    foreach (play.switch_log[i])
    if (play.switch_log[i].cycle >= after && play.switch_log[i].to_play) check_first_used(play.switch_log[i]);
  endfunction

  // the result frame of the fourth played frame of every switch to playback since after; one cycle
  // past its word 9, so the scoreboard has logged it
  task wait_first_used(longint unsigned after);
    foreach (play.switch_log[i]) begin
      bcp_play_switch e = play.switch_log[i];
      longint unsigned fourth_p0;
      if (e.cycle < after || !e.to_play) continue;
      fourth_p0 = play.p0_of_bunch[e.bunch] + 30;
      env.wait_until(fourth_p0 + env.rt_model.active.latency + BCP_WORD9_AFTER_RELEASE + 1);
    end
  endtask

  // zeroed bits of a set of links over a range of bunches
  // tower links in bits 44:33 of word 9 and enabled strip links in bits 54:45, link i in bit 33 + i
  function void check_clean(bit [21:0] links, int unsigned first, int unsigned count, string what);
    for (int k = 0; k < count; k++) begin
      int unsigned bunch = bcp_bunch_add(first, k);
      bcp_result_frame f = frame_of(bunch);
      if (f == null) bcp_error($sformatf("%s: no result frame for bunch %0d", what, bunch));
      else if ((f.words[9][54:33] & links) != 0)
        bcp_error($sformatf("%s: bunch %0d zeroes links %06h", what, bunch, f.words[9][54:33] & links));
    end
  endfunction

  task wait_inactive(bit [21:0] links);
    bit [31:0] data;
    for (int n = 0; n < 100; n++) begin
      read(PlayActive, data);
      if ((data & links) == 0) return;
      env.wait_cycles(10);
    end
    bcp_error($sformatf("PLAY_ACTIVE %06h stays set", data));
  endtask

  // the slots of the old delay pass before the link is enabled, because whether a link on its port
  // keeps slots is not stated
  task set_delays(int latency, int slack[12], bit [11:0] links);
    for (int link = 0; link < 12; link++) if (links[link]) write(delay_addr(link), latency - 11 - slack[link]);
    settle(10);
  endtask

  task wait_phase(int phase);
    env.wait_cycles(1);
    while (env.timing.phase != phase) env.wait_cycles(1);
  endtask

  task wait_bunch(int unsigned bunch);
    while (env.timing.last_bunch != bunch) env.wait_cycles(1);
  endtask

  task run(string name);
    case (name)
      "pb_all_links": all_links();
      "pb_mixed": mixed();
      "pb_delay": delays();
      "pb_wrap": wrap();
      "pb_raw": raw_frames();
      "pb_switch": switching();
      "pb_access": access();
      "pb_resync": resyncs();
      "pb_reset": resets();
      "pb_active_resync": active_resync();
      "pb_delay_restart": delay_restart();
      "spy_capture": spy_capture();
      "spy_control": spy_control();
      default: run_more(name);
    endcase
    env.timing.accept_per_mille = 0;
    env.timing.accept_requests = 0;
    settle(4);
    for (int n = 0; n < 4000 && (env.ro_model.undecided.size() > 0 || env.ro_model.queued.size() > 0 ||
                                 env.ro_scoreboard.seen.size() > 0); n++)
      env.wait_cycles(10);
    settle(2);
    env.ro_scoreboard.final_check();
    check_done();
  endtask

  virtual task run_more(string name);
    bcp_error($sformatf("unknown test %s", name));
  endtask

  function void check_done();
    if (play.unchecked > 0) $display("note: %0d playback or spy transfers not checked", play.unchecked);
    $display("playback: %0d refusals, switches %0d", play.refusals, play.switch_log.size());
  endfunction

  task setup(bit traffic, int latency = 40);
    env.links.enabled = traffic;
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.min_frames = 50;
    env.start();
    program_loose(40);
    if (latency != 40) set_latency(latency);
    commit();
  endtask

  // an untruncated readout event was compared for each of count crossings from first on
  function void check_read_out(int unsigned first, int count);
    for (int k = 0; k < count; k++) begin
      int unsigned bunch = bcp_bunch_add(first, k);
      bit found = 0;
      foreach (env.ro_scoreboard.log[i])
      if (env.ro_scoreboard.log[i].expected.bunch == bunch && !env.ro_scoreboard.log[i].expected.truncated)
        found = 1;
      if (!found) bcp_error($sformatf("no readout event compared for bunch %0d", bunch));
    end
  endfunction

  // every link plays, no port traffic, every result frame and readout event checked
  task all_links();
    int frames = 1;
    int slack[12];
    longint unsigned on_cycle;
    int switch_bunch;
    int used = 0, with_objects = 0;
    bit read_switch = $test$plusargs("read_switch");
    void'($value$plusargs("length=%d", frames));
    setup(0);
    load_all(frames, 12'hFFF);
    foreach (slack[i]) slack[i] = $urandom_range(29);
    // every crossing around the switch read out, so each release the switch resyncs shows its status
    if (read_switch) begin
      env.timing.min_accept_spacing = 1;
      env.timing.request_accept(60);
    end
    set_delays(40, slack, 12'hFFF);
    if (!read_switch) begin
      env.timing.min_accept_spacing = 2;
      env.timing.request_accept(14);
    end
    on_cycle = env.cycle;
    write(PlayEnable, 12'hFFF);
    settle(2 * frames + 30);
    expect_value(PlayActive, 12'hFFF, "all links playing");
    switch_bunch = check_switches(1, on_cycle, 12'hFFF);
    check_first_used_after(on_cycle);
    for (int k = 4; k < 2 * frames + 18; k++) begin
      bcp_result_frame f = frame_of(bcp_bunch_add(switch_bunch, k));
      if (f == null) continue;
      if (f.words[9][44:33] == 0) used++;
      if (f.words[1][0]) with_objects++;
    end
    if (used < 2 * frames + 14)
      bcp_error($sformatf("only %0d result frames with every played link used", used));
    if (with_objects == 0) bcp_error("no played crossing produced an object");
    on_cycle = env.cycle;
    write(PlayEnable, 0);
    settle(6);
    env.timing.accept_per_mille = 0;
    wait_inactive(12'hFFF);
    void'(check_switches(0, on_cycle, 12'hFFF));
    settle(20);
    check_link_counters();
    if (env.ro_scoreboard.events_compared < 10)
      bcp_error($sformatf("only %0d readout events compared", env.ro_scoreboard.events_compared));
    if (read_switch) begin
      for (int n = 0; n < 1000 && (env.ro_model.queued.size() > 0 || env.ro_scoreboard.seen.size() > 0); n++)
        env.wait_cycles(10);
      check_read_out(bcp_bunch_add(switch_bunch, 3560), 8);
    end
  endtask

  // playback on some links, real traffic on the others; the ports of the playing links keep sending
  task mixed();
    bit [11:0] playing = 12'b0101_0011_0010;
    int slack[12];
    longint unsigned on_cycle;
    int unsigned start_bunch;
    setup(1);
    for (int link = 0; link < 12; link++) env.links.set_skew(link, 2 + $urandom_range(18));
    settle(10);
    load_all(7, playing);
    foreach (slack[i]) slack[i] = $urandom_range(29);
    set_delays(40, slack, playing);
    env.timing.min_accept_spacing = 2;
    env.timing.request_accept(14);
    on_cycle = env.cycle;
    start_bunch = env.timing.last_bunch;
    write(PlayEnable, playing);
    settle(40);
    void'(check_switches(1, on_cycle, playing));
    check_first_used_after(on_cycle);
    check_clean(12'(~playing), bcp_bunch_add(start_bunch, 1), 25, "port links beside playback");
    check_clean(playing, bcp_bunch_add(start_bunch, 8), 20, "playing links");
    on_cycle = env.cycle;
    write(PlayEnable, 0);
    settle(20);
    env.timing.accept_per_mille = 0;
    void'(check_switches(0, on_cycle, playing));
    check_clean(12'hFFF, bcp_bunch_add(env.timing.last_bunch, -11), 3, "links back on their ports");
    check_link_counters();
    if (env.ro_scoreboard.events_compared < 10)
      bcp_error($sformatf("only %0d readout events compared", env.ro_scoreboard.events_compared));
  endtask

  // D = L - 11 - s plays a skew s; results and result latency do not depend on it
  task delays();
    int slack[12];
    bcp_word_t reference[int unsigned][10];
    int compared = 0, timed = 0;
    int frames = 5;
    setup(0, 100);
    load_all(frames, 12'hFFF);
    for (int phase = 0; phase < 2; phase++) begin
      longint unsigned on_cycle;
      int switch_bunch;
      foreach (slack[i]) slack[i] = phase == 0 ? 0 : $urandom_range(64);
      if (phase == 1) begin
        slack[0] = 64;
        slack[1] = 0;
      end
      set_delays(100, slack, 12'hFFF);
      on_cycle = env.cycle;
      write(PlayEnable, 12'hFFF);
      settle(45);
      switch_bunch = check_switches(1, on_cycle, 12'hFFF);
      check_first_used_after(on_cycle);
      for (int k = 3; k < 25; k++) begin
        int unsigned bunch = bcp_bunch_add(switch_bunch, k);
        bcp_result_frame f = frame_of(bunch);
        int unsigned index;
        if (f == null || !play.frame_index[0].exists(bunch)) begin
          bcp_error($sformatf("no played result frame for bunch %0d", bunch));
          continue;
        end
        index = play.frame_index[0][bunch];
        for (int link = 1; link < 12; link++)
        if (play.frame_index[link][bunch] != index)
          bcp_error($sformatf("bunch %0d: links play different pattern frames", bunch));
        if (f.words[9][44:33] != 0) begin
          bcp_error($sformatf("skew phase %0d: bunch %0d zeroes links %03h", phase, bunch, f.words[9][44:33]));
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
            reference[index][9][44:32] != f.words[9][44:32])
          bcp_error($sformatf("pattern frame %0d gives other results with skews", index));
      end
      write(PlayEnable, 0);
      settle(4);
      wait_inactive(12'hFFF);
    end
    if (compared < 2 * frames) bcp_error($sformatf("only %0d skewed results compared", compared));
    $display("skews: %0d results compared, %0d latencies checked", compared, timed);
  endtask

  // playback running while the local bunch number wraps from 3563 to 0
  task wrap();
    int slack[12];
    setup(0);
    load_all(3, 12'hFFF);
    foreach (slack[i]) slack[i] = $urandom_range(29);
    set_delays(40, slack, 12'hFFF);
    env.max_cycles = 600000;
    while (env.timing.last_bunch < 3520) env.wait_cycles(200);
    wait_bunch(3530);
    write(PlayEnable, 12'hFFF);
    env.timing.accept_per_mille = 100;
    wait_bunch(30);
    env.timing.accept_per_mille = 0;
    settle(8);
    check_clean(12'hFFF, 3540, 40, "playback across the wrap");
    check_link_counters();
  endtask

  // stored frames played as they are: a bad CRC on link 0, a good CRC on a wrong bunch on link 1
  task raw_frames();
    bcp_word_t words[10];
    bit [9:0] slots[48];
    int unsigned crc_before, bcn_before, raw_bunch[2];
    setup(1);
    for (int link = 0; link < 12; link++) env.links.set_skew(link, 3 + link);
    for (int link = 0; link < 2; link++) begin
      foreach (slots[j]) slots[j] = $urandom_range(99) < 20 ? $urandom_range(300) : 0;
      bcp_link_driver::build_frame(bcp_bunch_add(env.timing.last_bunch, link == 0 ? 40 : 1700), slots, words);
      if (link == 0) words[9][5] ^= 1'b1;
      pattern[link].delete();
      foreach (words[w]) pattern[link].push_back(words[w]);
      load_pattern(link);
      write(delay_addr(link), 20);
    end
    write(PlayEnable, 12'h003);
    settle(10);
    crc_before = env.rt_model.links[0].crc_errors;
    bcn_before = env.rt_model.links[1].bcn_errors;
    env.timing.accept_per_mille = 300;

    // the set lands before one sample and the clear before the next
    wait_phase(6);
    write(PlayRaw, 12'h003);
    wait_phase(7);
    write(PlayRaw, 0);
    settle(16);
    env.timing.accept_per_mille = 0;
    foreach (raw_bunch[link]) begin
      if (play.raw_frames[link] != 1 || play.raw_bunches[link].size() != 1) begin
        bcp_error($sformatf("link %0d played %0d raw frames, the test needs one", link, play.raw_frames[link]));
        return;
      end
      raw_bunch[link] = play.raw_bunches[link][0];
    end
    if (env.rt_model.links[0].crc_errors != crc_before + 1) bcp_error("raw frame with a bad CRC not counted by the model");
    if (env.rt_model.links[1].bcn_errors != bcn_before + 1) bcp_error("raw frame with a wrong bunch not counted by the model");

    // the raw frame is zeroed alone, as a bad frame of a real link is
    for (int link = 0; link < 2; link++)
    for (int k = -3; k <= 3; k++) begin
      int z = zeroed_bit(bcp_bunch_add(raw_bunch[link], k), link);
      if (z != (k == 0))
        bcp_error($sformatf(
                  "link %0d raw frame in bunch %0d: bunch %0d zeroed %0d", link, raw_bunch[link],
                  bcp_bunch_add(raw_bunch[link], k), z));
    end
    check_link_counters();
    write(PlayEnable, 0);
    settle(10);
  endtask

  // switches in mid-frame of the real links, one write switching links both ways, and an enable
  // that no sample sees
  task switching();
    int slack[12];
    longint unsigned on_cycle;
    int unsigned aborts_before[12];
    setup(1);
    for (int link = 0; link < 12; link++) env.links.set_skew(link, 4);
    settle(10);
    load_all(6, 12'h1FF);
    for (int link = 0; link < 9; link++) write(delay_addr(link), link < 6 ? 11 : 13);
    foreach (aborts_before[link]) aborts_before[link] = env.rt_model.links[link].aborts;

    on_cycle = env.cycle;
    write(PlayEnable, 12'h03F);
    settle(12);
    void'(check_switches(1, on_cycle, 12'h03F));
    for (int link = 0; link < 6; link++)
    if (env.rt_model.links[link].aborts == aborts_before[link])
      bcp_error($sformatf("link %0d: the switch found no real frame in progress", link));

    on_cycle = env.cycle;
    write(PlayEnable, 12'h1F8);
    settle(12);
    if (check_switches(1, on_cycle, 12'h1C0) != check_switches(0, on_cycle, 12'h007))
      bcp_error("links enabled and disabled in one write switched on different crossings");
    wait_first_used(0);
    check_first_used_after(0);

    // set and cleared between two samples
    begin
      bcp_axil_txn set, clear;
      wait_phase(6);
      on_cycle = env.cycle;
      set = env.axil.write_nb(PlayEnable, 12'h3F8);
      clear = env.axil.write_nb(PlayEnable, 12'h1F8);
      wait (set.done && clear.done);
      if (set.resp != 0 || clear.resp != 0) bcp_error("PLAY_ENABLE write refused");
      if (clear.accept_cycle + 2 > on_cycle + 10)
        bcp_error("testbench: the enable of link 9 was not cleared before the next sample");
    end
    settle(6);
    if (play.enable_samples[9] != 0) bcp_error("a sample saw the short enable of link 9");
    expect_value(PlayActive, 12'h1F8, "after a short enable");

    write(PlayEnable, 0);
    settle(20);
    wait_inactive(12'hFFF);
    check_clean(12'hFFF, bcp_bunch_add(env.timing.last_bunch, -11), 2, "every link back on its port");
    check_link_counters();
  endtask

  // every refusal and range check of the region, the holding register and unwritten words
  task access();
    bit [31:0] data;
    bcp_axil_txn write_txn, read_txn;
    bit [11:0] link2 = 12'h004;
    bit [17:0] unlisted[9] = '{18'h1000C, 18'h10010, 18'h1003C, 18'h10070, 18'h1007C, 18'h100B0, 18'h10110,
                               18'h10200, 18'h13FFC};
    setup(1);

    expect_write(length_addr(0), 0, 2'b10, "PLAY_LENGTH 0");
    expect_write(length_addr(0), 26, 2'b10, "PLAY_LENGTH 26");
    expect_write(length_addr(0), 32'h21, 2'b10, "PLAY_LENGTH with bit 5");
    expect_write(length_addr(0), 32'h10000019, 2'b10, "PLAY_LENGTH with bit 28");
    expect_write(length_addr(0), 25, 2'b00, "PLAY_LENGTH 25");
    expect_value(length_addr(0), 25, "PLAY_LENGTH");
    expect_value(length_addr(11), 1, "PLAY_LENGTH after reset");
    expect_write(length_addr(0), 1, 2'b00, "PLAY_LENGTH 1");
    expect_write(delay_addr(5), 255, 2'b00, "PLAY_DELAY 255");
    expect_value(delay_addr(5), 255, "PLAY_DELAY");
    expect_write(delay_addr(5), 0, 2'b00, "PLAY_DELAY 0");
    expect_write(SpyStart, 3564, 2'b10, "SPY_START 3564");
    expect_write(SpyStart, 32'h1000, 2'b10, "SPY_START with bit 12");
    expect_write(SpyStart, 3563, 2'b00, "SPY_START 3563");
    expect_value(SpyStart, 3563, "SPY_START");
    expect_write(SpyCrossings, 0, 2'b10, "SPY_CROSSINGS 0");
    expect_write(SpyCrossings, 26, 2'b10, "SPY_CROSSINGS 26");
    expect_write(SpyCrossings, 25, 2'b00, "SPY_CROSSINGS 25");
    expect_value(SpyCrossings, 25, "SPY_CROSSINGS");
    expect_write(PlayRaw, 32'hABC00123, 2'b00, "PLAY_RAW with high bits");
    expect_value(PlayRaw, 32'h00C00123, "PLAY_RAW");
    expect_write(PlayRaw, 0, 2'b00, "PLAY_RAW 0");
    expect_write(PlayEnable, 32'hFF000000, 2'b00, "PLAY_ENABLE with high bits only");
    expect_value(PlayEnable, 0, "PLAY_ENABLE");

    // read-only, write-only and unlisted addresses
    expect_write(PlayActive, 1, 2'b10, "PLAY_ACTIVE write");
    expect_write(SpyStatus, 1, 2'b10, "SPY_STATUS write");
    expect_write(spy_addr(3, 7, 0), 1, 2'b10, "SPY_BUF_LO write");
    expect_write(spy_addr(3, 7, 1), 1, 2'b10, "SPY_BUF_HI write");
    expect_value(SpyCtrl, 0, "SPY_CTRL read");
    expect_write(SpyCtrl, 3, 2'b10, "SPY_CTRL with ARM and STOP");
    expect_write(SpyCtrl, 0, 2'b00, "SPY_CTRL with neither");
    foreach (unlisted[i]) begin
      expect_write(unlisted[i], 1, 2'b10, "unlisted address");
      expect_read(unlisted[i], 2'b10, data, "unlisted address");
    end

    // words never written since reset read as zero
    expect_value(play_addr(5, 200, 0), 0, "unwritten playback word");
    expect_value(play_addr(5, 200, 1), 0, "unwritten playback word");
    expect_value(spy_addr(11, 255, 0), 0, "unwritten spy word");
    expect_value(spy_addr(0, 0, 1), 0, "unwritten spy word");

    // one holding register for every buffer
    expect_write(play_addr(3, 10, 0), 32'hA5A50001, 2'b00, "low half");
    expect_write(play_addr(7, 20, 1), 32'h0B0B0002, 2'b00, "high half");
    expect_value(play_addr(7, 20, 0), 32'hA5A50001, "held low half");
    expect_value(play_addr(7, 20, 1), 32'h0B0B0002, "high half");
    expect_value(play_addr(3, 10, 0), 0, "low half write alone");
    expect_write(play_addr(7, 21, 1), 32'h0C0C0003, 2'b00, "second high half");
    expect_value(play_addr(7, 21, 0), 32'hA5A50001, "held low half reused");

    // a low-half write and a read of it presented in one cycle
    expect_write(play_addr(2, 4, 0), 32'h11111111, 2'b00, "low half");
    expect_write(play_addr(2, 4, 1), 32'h22222222, 2'b00, "high half");
    env.wait_cycles(1);
    write_txn = env.axil.write_nb(play_addr(2, 4, 0), 32'h33333333);
    read_txn  = env.axil.read_nb(play_addr(2, 4, 0));
    wait (write_txn.done && read_txn.done);
    if (write_txn.start_cycle != read_txn.start_cycle) bcp_error("testbench: write and read not presented together");
    if (read_txn.resp != 0 || read_txn.data != 32'h11111111)
      bcp_error($sformatf("PLAY_BUF_LO read beside its write: %08h resp %0d, expected the stored 11111111",
                          read_txn.data, read_txn.resp));
    expect_write(play_addr(2, 4, 1), 32'h44444444, 2'b00, "high half");
    expect_value(play_addr(2, 4, 0), 32'h33333333, "low half after the pair");

    // refused while enabled
    write(delay_addr(2), 200);
    write(length_addr(2), 2);
    expect_write(PlayEnable, link2, 2'b00, "enable link 2");
    expect_write(play_addr(2, 4, 0), 1, 2'b10, "PLAY_BUF_LO write while enabled");
    expect_write(play_addr(2, 4, 1), 1, 2'b10, "PLAY_BUF_HI write while enabled");
    expect_read(play_addr(2, 4, 0), 2'b10, data, "PLAY_BUF_LO read while enabled");
    expect_read(play_addr(2, 4, 1), 2'b10, data, "PLAY_BUF_HI read while enabled");
    expect_write(length_addr(2), 3, 2'b10, "PLAY_LENGTH write while enabled");
    expect_read(length_addr(2), 2'b10, data, "PLAY_LENGTH read while enabled");
    expect_write(delay_addr(2), 3, 2'b10, "PLAY_DELAY write while enabled");
    expect_read(delay_addr(2), 2'b10, data, "PLAY_DELAY read while enabled");
    expect_write(play_addr(3, 4, 1), 32'h55555555, 2'b00, "neighbor link while enabled");
    expect_value(play_addr(3, 4, 0), 32'h33333333, "holding register after a refused low half");

    // refused while active only: the sample saw the enable, the delayed slot has not come
    while (play.enable_samples[2] == 0) env.wait_cycles(1);
    write(PlayEnable, 0);
    read(PlayActive, data);
    if (data != link2) bcp_error($sformatf("PLAY_ACTIVE %03h after the enable was sampled and cleared", data));
    expect_write(play_addr(2, 4, 1), 1, 2'b10, "PLAY_BUF_HI write while active");
    expect_read(play_addr(2, 4, 0), 2'b10, data, "PLAY_BUF_LO read while active");
    expect_write(length_addr(2), 3, 2'b10, "PLAY_LENGTH write while active");
    expect_write(delay_addr(2), 3, 2'b10, "PLAY_DELAY write while active");
    read(PlayActive, data);
    if (data != link2) bcp_error("testbench: PLAY_ACTIVE fell before the accesses were tried");
    wait_inactive(link2);
    if (play.switch_log.size() != 2) bcp_error($sformatf("%0d switches, expected to playback and back", play.switch_log.size()));
    expect_value(play_addr(2, 4, 1), 32'h44444444, "buffer word after refused writes");
    expect_value(length_addr(2), 2, "PLAY_LENGTH after refused writes");
    expect_value(delay_addr(2), 200, "PLAY_DELAY after refused writes");
    expect_write(delay_addr(2), 0, 2'b00, "PLAY_DELAY once inactive");
    settle(5);
  endtask

  // timing resyncs while every link plays, and a LINK_RESYNC of a playing link
  task resyncs();
    int shifts[4] = '{8, 2, 7, 14};
    int slack[12];
    setup(0);
    load_all(5, 12'hFFF);
    foreach (slack[i]) slack[i] = $urandom_range(20);
    set_delays(40, slack, 12'hFFF);
    write(PlayEnable, 12'hFFF);
    settle(10);
    foreach (shifts[i]) begin
      int unsigned drops = play.drops[0];
      int unsigned resyncs = play.drop_resyncs[0];
      int unsigned bunch = env.timing.source_bunch;
      longint unsigned p0;
      while (env.timing.source_bunch == bunch) env.wait_cycles(1);
      env.timing.shift_schedule(shifts[i]);
      bunch = env.timing.source_bunch;
      while (env.timing.source_bunch == bunch) env.wait_cycles(1);
      p0 = env.timing.nominal_q[env.timing.nominal_q.size()-1].p0_cycle;
      env.wait_until(p0 + 1);
      write(18'h00008, 1);
      settle(20);
      if ((shifts[i] % 10 >= 6) != (play.drops[0] > drops))
        bcp_error($sformatf("resync by %0d cycles: %0d slots dropped", shifts[i], play.drops[0] - drops));
      if (play.drops[0] > drops && play.drop_resyncs[0] == resyncs)
        bcp_error("dropped slot not followed by a resync in the model");
      check_clean(12'hFFF, bcp_bunch_add(env.timing.last_bunch, -11), 3, "after a timing resync");
    end

    // the receiver restarts, the pattern goes on
    begin
      int unsigned aborts = env.rt_model.links[4].aborts;
      int unsigned bunch;
      // the write lands a few words into a played frame of link 4, whatever the links' slack
      do env.wait_cycles(1);
      while (env.rt_model.links[4].current == null || env.rt_model.links[4].current.count != 1);
      write(18'h0001C, 1 << 4);
      bunch = env.timing.last_bunch;
      settle(20);
      if (env.rt_model.links[4].aborts == aborts) bcp_error("LINK_RESYNC found no played frame in progress");
      check_clean(12'hFFF, bcp_bunch_add(env.timing.last_bunch, -11), 3, "after LINK_RESYNC");
      for (int k = 0; k < 8; k++)
      if (play.frame_index[4][bcp_bunch_add(bunch, k)] != play.frame_index[0][bcp_bunch_add(bunch, k)])
        bcp_error("pattern of link 4 restarted by LINK_RESYNC in the model");
    end
    check_link_counters();
  endtask

  // reset while playing and while capturing, and a transfer in the first cycle after it
  task resets();
    bcp_axil_txn txn;
    bit [31:0] data;
    setup(0);
    load_all(2, 12'hFFF);
    write(PlayEnable, 12'hFFF);
    settle(12);
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        write(PlayEnable, 12'hFFF);
        settle(8);
        write(SpyStart, bcp_bunch_add(env.timing.last_bunch, 3));
        write(SpyCrossings, 25);
        write(SpyCtrl, 1);
        do read(SpyStatus, data); while (!data[1]);
        settle(4);
        if (play.spy_release.size() < 3) bcp_error("testbench: capture not running at reset");
      end
      env.hard_reset(6);
      wait (env.in_reset);
      txn = env.axil.write_nb(length_addr(0), 7);
      wait (txn.done);
      if (txn.resp != 0 || txn.start_cycle > env.reset_release_cycle)
        bcp_error($sformatf("PLAY_LENGTH write presented from reset on: resp %0d, handshake in cycle %0d, first cycle after reset %0d",
                            txn.resp, txn.accept_cycle, env.reset_release_cycle));
      expect_value(PlayEnable, 0, "PLAY_ENABLE after reset");
      expect_value(PlayActive, 0, "PLAY_ACTIVE after reset");
      expect_value(SpyStatus, 0, "SPY_STATUS after reset");
      expect_value(length_addr(0), 7, "PLAY_LENGTH written in the first cycle");
      expect_value(length_addr(1), 1, "PLAY_LENGTH after reset");
      for (int w = 0; w < 12; w++) expect_value(play_addr(w % 12, w, w % 2), 0, "playback word after reset");
      for (int w = 0; w < 24; w++) expect_value(spy_addr(w % 12, w, w % 2), 0, "spy word after reset");
      expect_write(play_addr(1, 3, 1), 32'h55, 2'b00, "high half after reset");
      expect_value(play_addr(1, 3, 0), 0, "holding register after reset");
      program_loose(40);
      commit();
      settle(6);
      foreach (play.source[link]) if (play.source[link]) bcp_error("testbench: a link plays after reset");
    end
  endtask

  // writes queued so that their handshakes fall in the given cycles, each without waiting for the
  // response of the one before
  task writes_at(bit [17:0] addr[$], bit [31:0] data[$], longint unsigned when[$],
                 output bit landed);
    bcp_axil_txn txns[$];
    if (handshake_delay < 0) measure_handshake();
    landed = 1;
    foreach (addr[i]) begin
      if (env.cycle + 1 + handshake_delay > when[i]) begin
        bcp_error(
            $sformatf(
            "testbench: handshake planned for cycle %0d, already cycle %0d", when[i], env.cycle));
        landed = 0;
        return;
      end
      env.wait_until(when[i] - handshake_delay - 1);
      txns.push_back(env.axil.write_nb(addr[i], data[i]));
    end
    foreach (txns[i]) begin
      wait (txns[i].done);
      if (txns[i].resp != 2'b00)
        bcp_error($sformatf("write 0x%05h = %08h refused", addr[i], data[i]));
      if (txns[i].accept_cycle != when[i]) begin
        $display("write 0x%05h: handshake in cycle %0d, planned for %0d", addr[i],
                 txns[i].accept_cycle, when[i]);
        landed = 0;
      end
    end
  endtask

  // PLAY_ACTIVE read back to back in the background, each read presented in a cycle from poll_from to
  // poll_until; the model checks each answer against the state of the cycle after the read's handshake
  task poll_active();
    while (polling) begin
      if (env.cycle + 1 >= poll_from && env.cycle + 1 <= poll_until && env.axil.read_q.size() == 0)
        polls.push_back(env.axil.read_nb(PlayActive));
      env.wait_cycles(1);
    end
  endtask

  // The register port takes one transfer at a time, a read or write every five cycles, so reads stop
  // while the writes of a round have to meet their cycles.
  task hold_polls();
    poll_from = BCP_NEVER;
    while (env.axil.read_q.size() > 0 || env.axil.ar_txn != null || env.axil.rresp_q.size() > 0)
      env.wait_cycles(1);
  endtask

  // A read every few cycles sees only some cycles of a round, so each round is run once for every
  // phase of the reads. Every change of PLAY_ACTIVE in links, by round and by cycle from P0(m), needs
  // a read of the cycle before it and of its own cycle in some run of that round. A change before
  // the reads can resume after the round's last write is listed instead.
  function void check_poll_coverage(bit [11:0] links);
    bit seen[int][int];
    int changes[int][int];
    int missed = 0, total = 0, cycles = 0, during_writes = 0;
    foreach (polls[i]) begin
      longint unsigned c = polls[i].accept_cycle + 1;
      if (!polls[i].done || polls[i].resp != 2'b00) continue;
      foreach (round_p0[r])
      if (c >= round_p0[r] && c < round_p0[r] + RoundCycles)
        seen[round_kind[r]][int'(c-round_p0[r])] = 1;
    end
    foreach (play.active_change_cycle[i]) begin
      longint unsigned t = play.active_change_cycle[i];
      bit [11:0] was = i == 0 ? 12'h000 : play.active_change_value[i-1];
      if (((play.active_change_value[i] ^ was) & links) == 0) continue;
      foreach (round_p0[r])
      if (t >= round_p0[r] && t < round_p0[r] + RoundCycles)
        changes[round_kind[r]][int'(t-round_p0[r])]++;
    end
    foreach (changes[kind, offset]) begin
      total++;
      if (seen[kind].exists(offset - 1) && seen[kind].exists(offset)) continue;
      if (offset - 1 < reads_from[kind]) begin
        during_writes++;
        $display(
            "round %0d: PLAY_ACTIVE change in P0(m) + %0d, while the port serves the round's writes",
            kind, offset);
      end else begin
        missed++;
        bcp_error($sformatf(
                  "round %0d: PLAY_ACTIVE changes in P0(m) + %0d, not read in cycle %0d or %0d of any run",
                  kind,
                  offset,
                  offset - 1,
                  offset
                  ));
      end
    end
    foreach (seen[kind]) cycles += seen[kind].num();
    $display(
        "PLAY_ACTIVE: %0d reads, %0d round cycles read, %0d changes by round and cycle, %0d not read on both sides, %0d among the writes",
        polls.size(), cycles, total, missed, during_writes);
    if (total == 0) bcp_error("PLAY_ACTIVE never changed in a round");
  endfunction

  // A timing resync whose restarting strobe comes shift cycles into local crossing m, after m's record,
  // so that every link's slot of the crossing it begins is dropped. PLAY_ENABLE is written so that the
  // sample of m sees for_m and the sample of the crossing after it sees for_next. The reads start
  // phase cycles after the port is free from the last write; early places one read between the
  // writes, in P0(m) + early or one cycle later.
  task crowd(int kind, int phase, int shift, bit set_m, bit [11:0] for_m, bit set_next,
             bit [11:0] for_next, int next_at = 5, int early = 0);
    longint unsigned p0, m_p0;
    int unsigned drops[12];
    bit [17:0] addr[$];
    bit [31:0] data[$];
    longint unsigned when[$];
    bit landed;
    foreach (drops[link]) drops[link] = play.drops[link];
    hold_polls();
    next_planned(p0);
    env.timing.shift_schedule(shift);
    next_planned(p0);
    m_p0 = p0 + 10;
    round_kind.push_back(kind);
    round_p0.push_back(m_p0);
    addr.push_back(18'h00008);
    data.push_back(1);
    when.push_back(m_p0 - 8);
    if (set_m) begin
      addr.push_back(PlayEnable);
      data.push_back(for_m);
      when.push_back(m_p0 - 3);
    end
    if (set_next) begin
      addr.push_back(PlayEnable);
      data.push_back(for_next);
      when.push_back(m_p0 + next_at);
    end
    if (early != 0) begin
      poll_from  = m_p0 + early - 2 + phase % 2;
      poll_until = poll_from;
    end
    writes_at(addr, data, when, landed);
    if (!landed) bcp_error("testbench: the resync or PLAY_ENABLE missed its cycle");
    poll_from  = when[when.size()-1] + 4 + phase;
    poll_until = BCP_NEVER;
    reads_from[kind] = int'(when[when.size()-1] + 6 - m_p0);
    env.wait_until(m_p0 + RoundCycles);
    if (env.timing.resync_cycle != m_p0 + shift)
      bcp_error($sformatf(
                "testbench: restarting strobe in cycle %0d, planned %0d",
                env.timing.resync_cycle,
                m_p0 + shift
                ));
    foreach (drops[link])
      if (play.drops[link] == drops[link])
        bcp_error($sformatf("link %0d: the resync dropped no slot", link));
  endtask

  // timing resyncs that drop slots of links switching to playback, playing and switching back, with
  // PLAY_ACTIVE read back to back; the links have different delays
  task active_resync();
    bit [11:0] links = 12'h00F;
    int delays[4] = '{3, 17, 29, 0};
    int unsigned rises = 0, switches_on = 0;
    setup(0);
    load_all(4, links);
    foreach (delays[link]) write(delay_addr(link), delays[link]);
    settle(4);
    measure_handshake();
    polling   = 1;
    poll_from = env.cycle;
    fork
      poll_active();
    join_none

    for (int phase = 0; phase < 5; phase++) begin
      // idle links enabled in the dropped slot, then playing links
      crowd(0, phase, 8, 0, 0, 1, links);
      crowd(1, phase, 9, 0, 0, 0, 0);
      // playing links disabled in the dropped slot
      crowd(2, phase, 7, 0, 0, 1, 0);
      // idle links enabled for m and disabled in the dropped slot, with a read of the rise after m's
      // sample between the writes
      crowd(3, phase, 8, 1, links, 1, 0, 12, 6);
      write(PlayEnable, links);
      settle(8);
      // playing links disabled for m and enabled again in the dropped slot
      crowd(4, phase, 9, 1, 0, 1, links);
      write(PlayEnable, 0);
      settle(8);
    end
    polling = 0;
    foreach (polls[i]) wait (polls[i].done);
    check_poll_coverage(links);

    // the crowded cases were reached
    for (int link = 0; link < 4; link++)
      if (play.drops_switching[link] < 20 || play.drops_playing[link] < 10)
        bcp_error($sformatf(
                  "link %0d: %0d dropped slots that would switch, %0d dropped while playing",
                  link,
                  play.drops_switching[link],
                  play.drops_playing[link]
                  ));
    foreach (play.active_change_cycle[i]) begin
      bit was = i == 0 ? 0 : play.active_change_value[i-1][0];
      if (play.active_change_value[i][0] && !was) rises++;
    end
    foreach (play.switch_log[i])
      if (play.switch_log[i].link == 0 && play.switch_log[i].to_play) switches_on++;
    if (rises <= switches_on)
      bcp_error($sformatf(
                "link 0: PLAY_ACTIVE rose %0d times for %0d switches, none for a dropped slot alone",
                rises,
                switches_on
                ));
    wait_inactive(links);
    check_link_counters();
  endtask

  // PLAY_DELAY restart. Two writes five cycles apart, the shortest spacing the register port allows,
  // go to an idle link with handshakes H1 and H2, and the record of crossing n is issued between
  // their effects, so its slot takes the first delay and the second write discards it. PLAY_ENABLE is
  // first sampled by crossing n + 1, whose slot takes the second delay and is compared with no
  // earlier slot, so it is kept. The link switches in the slot of n + 1, passes on the frame of n + 2
  // and serves probation on n + 2 and n + 3. The capture from n + 1 then holds nothing for n + 1 and
  // pattern frames 1 to 5 for n + 2 to n + 6, and the link is used from n + 4. Without the discard,
  // the slot of n + 1 would come first - second cycles (under ten) after the kept slot of n and be
  // dropped with its sample. The link would switch in the slot of n + 2 and each outcome would come
  // one crossing later: nothing passed on for n + 2, pattern frame 1 in n + 3, the link used from
  // n + 5.
  task delay_restart();
    setup(0);
    load_all(6, 12'h003);
    settle(4);
    measure_handshake();
    // record of n in H2 + 1, the last cycle whose records the second write discards
    restart_case(0, 20, 12, 6);
    // record of n in H1 + 2, the first cycle whose sample takes the first delay
    restart_case(1, 25, 18, 2);
    write(PlayEnable, 0);
    settle(6);
    wait_inactive(12'h003);
  endtask

  // the record of crossing n in cycle H1 + offset
  task restart_case(int link, int first, int second, int offset);
    int unsigned bunch;
    longint unsigned p0, h1;
    bit landed;
    bcp_word_t captured[6][10];
    bunch = bcp_bunch_add(env.timing.last_bunch, 4);
    write(SpyStart, bcp_bunch_add(bunch, 1));
    write(SpyCrossings, 6);
    write(SpyCtrl, 1);
    wait_source(bunch);
    p0 = env.timing.nominal_q[env.timing.nominal_q.size()-1].p0_cycle;
    h1 = p0 + 6 - offset;
    writes_at('{delay_addr(link), delay_addr(link), PlayEnable}, '{first, second, play.enable | (1 << link)},
              '{h1, h1 + 5, h1 + 10}, landed);
    if (!landed)
      bcp_error($sformatf("link %0d: the PLAY_DELAY and PLAY_ENABLE writes missed their cycles", link));
    wait_spy_done();
    settle(6);
    if (play.p0_of_bunch[bunch] != p0) bcp_error($sformatf("testbench: crossing %0d not at its planned cycle", bunch));

    // the capture, read back; the model checks every half as well
    for (int k = 0; k < 6; k++)
    for (int w = 0; w < 10; w++) begin
      bit [31:0] low, high;
      read(spy_addr(link, 10 * k + w, 0), low);
      read(spy_addr(link, 10 * k + w, 1), high);
      captured[k][w] = {high, low};
    end
    for (int k = 0; k < 6; k++) begin
      bit [7:0] status = captured[k][9][39:32];
      bit present = k >= 1;
      bit zeroed = k <= 2;
      if (status[0] != present || status[1] != present || status[2] != present || status[7] != zeroed)
        bcp_error($sformatf(
                  "link %0d, delays %0d then %0d: crossing n + %0d captured with status %08b, expected present %0d, zeroed %0d",
                  link, first, second, k + 1, status, present, zeroed));
      if (captured[k][9][51:40] != bcp_bunch_add(bunch, k + 1))
        bcp_error($sformatf("link %0d: capture %0d holds bunch %0d", link, k, captured[k][9][51:40]));
      for (int w = 0; w < 9 && present; w++) begin
        bcp_word_t played = pattern[link][10*k+w];
        if (w == 0) played[11:0] = bcp_bunch_add(bunch, k + 1);
        if (captured[k][w] != played)
          bcp_error($sformatf(
                    "link %0d: crossing n + %0d word %0d captured %016h, expected %016h from pattern frame %0d",
                    link, k + 1, w, captured[k][w], played, k));
      end
    end
    for (int k = 1; k <= 6; k++) begin
      int z = zeroed_bit(bcp_bunch_add(bunch, k), link);
      if (z != (k <= 3))
        bcp_error($sformatf("link %0d: result frame of n + %0d has the link zeroed %0d, expected %0d", link,
                            k, z, k <= 3));
    end
  endtask

  task wait_spy_done(int limit = 1000);
    bit [31:0] data;
    for (int n = 0; n < limit; n++) begin
      read(SpyStatus, data);
      if (data[2]) return;
    end
    bcp_error($sformatf("capture not done, SPY_STATUS %08h", data));
  endtask

  // every captured word read back and compared with the model's released frames
  task read_spy(int crossings);
    bit [31:0] data;
    for (int link = 0; link < 12; link++)
    for (int w = 0; w < 10 * crossings; w++) begin
      read(spy_addr(link, w, 0), data);
      read(spy_addr(link, w, 1), data);
    end
  endtask

  task capture(int unsigned start, int crossings);
    bit [31:0] data;
    write(SpyStart, start);
    write(SpyCrossings, crossings);
    write(SpyCtrl, 1);
    wait_spy_done(400 + 20 * crossings);
    read(SpyStatus, data);
    if (data[12:8] != crossings || data[27:16] != start)
      bcp_error($sformatf("SPY_STATUS %08h after capturing %0d from bunch %0d", data, crossings, start));
    read_spy(crossings);
  endtask

  task spy_capture();
    int slack[12];
    bit crc_seen = 0, zeroed_seen = 0;
    setup(1);
    for (int link = 6; link < 12; link++) env.links.set_skew(link, 5);
    load_all(4, 12'h03F);
    foreach (slack[i]) slack[i] = $urandom_range(29);
    set_delays(40, slack, 12'h03F);
    write(PlayEnable, 12'h03F);
    settle(8);

    // one link with a bad CRC inside the capture
    begin
      int unsigned start = bcp_bunch_add(env.timing.last_bunch, 6);
      write(SpyStart, start);
      write(SpyCrossings, 8);
      write(SpyCtrl, 1);
      while (env.timing.source_bunch != bcp_bunch_add(start, 2)) env.wait_cycles(1);
      env.links.inject(7, FAULT_CRC, 11);
      wait_spy_done();
      read_spy(8);
      for (int k = 0; k < 8; k++) begin
        bit [7:0] status = play.spy_buffer[7][10*k+9][39:32];
        if (!status[1] && status[0]) crc_seen = 1;
        if (status[7]) zeroed_seen = 1;
      end
      if (!crc_seen || !zeroed_seen) bcp_error("the capture holds no zeroed frame with a bad CRC on link 7");
    end

    // across the bunch-number wrap
    env.max_cycles = 600000;
    while (env.timing.last_bunch < 3500) env.wait_cycles(200);
    capture(3561, 6);
    for (int k = 0; k < 6; k++)
    if (play.spy_buffer[0][10*k+9][51:40] != bcp_bunch_add(3561, k))
      bcp_error($sformatf("captured crossing %0d carries bunch %0d", k, play.spy_buffer[0][10*k+9][51:40]));
    write(PlayEnable, 0);
    settle(10);
  endtask

  task spy_control();
    bit [31:0] data;
    int unsigned start;
    setup(1);
    for (int link = 0; link < 12; link++) env.links.set_skew(link, 2 + link);
    settle(5);

    // armed: ARM, SPY_START and SPY_CROSSINGS refused, STOP ends it
    write(SpyCrossings, 5);
    write(SpyStart, bcp_bunch_add(env.timing.last_bunch, 40));
    expect_write(SpyCtrl, 1, 2'b00, "ARM");
    expect_value(SpyStatus, 1, "armed");
    expect_write(SpyCtrl, 1, 2'b10, "ARM while armed");
    expect_write(SpyStart, 5, 2'b10, "SPY_START while armed");
    expect_write(SpyCrossings, 2, 2'b10, "SPY_CROSSINGS while armed");
    expect_value(spy_addr(0, 0, 0), 0, "spy read while armed");
    expect_write(SpyCtrl, 2, 2'b00, "STOP while armed");
    expect_value(SpyStatus, 0, "stopped before running");
    settle(45);
    expect_value(SpyStatus, 0, "stopped capture stays idle");
    expect_write(SpyCtrl, 2, 2'b00, "STOP with nothing armed");

    // running: ARM and reads refused, STOP keeps the whole crossings
    write(SpyCrossings, 20);
    write(SpyStart, bcp_bunch_add(env.timing.last_bunch, 3));
    write(SpyCtrl, 1);
    do read(SpyStatus, data); while (!data[1]);
    expect_write(SpyCtrl, 1, 2'b10, "ARM while running");
    expect_read(spy_addr(4, 0, 0), 2'b10, data, "spy read while running");
    expect_write(SpyStart, 5, 2'b10, "SPY_START while running");
    for (int n = 0; n < 10; n++) read(SpyStatus, data);
    expect_write(SpyCtrl, 2, 2'b00, "STOP while running");
    wait_spy_done();
    // side running (bit 3) outlasts the done flag by the side release delay
    do read(SpyStatus, data); while (data[3]);
    if (!play.spy_stopped || play.spy_release.size() >= 20) bcp_error("STOP while running did not end the capture");
    read(SpyStatus, data);
    if (data[12:8] == 0 || data[12:8] >= 20) bcp_error($sformatf("SPY_STATUS %08h after STOP while running", data));
    read_spy(20);
    expect_write(SpyCtrl, 2, 2'b00, "STOP after done");
    expect_write(SpyCtrl, 0, 2'b00, "SPY_CTRL with neither");
    expect_value(SpyStatus, data, "status kept after STOP with nothing running");

    // the start crossing is skipped by a shorter latency
    set_latency(80);
    commit();
    settle(4);
    begin
      int unsigned target = bcp_bunch_add(env.timing.last_bunch, 6);
      bit [1:0] resp;
      set_latency(30);
      write(18'h00020, target);
      env.axil.write(18'h00024, 1, resp);
      if (resp != 0) bcp_error("commit ARM refused");
      write(SpyStart, bcp_bunch_add(target, 2));
      write(SpyCrossings, 4);
      write(SpyCtrl, 1);
      wait_spy_done();
      if (!play.spy_start_skipped) bcp_error("the start crossing was not skipped");
      read(SpyStatus, data);
      if (data[27:16] == bcp_bunch_add(target, 2))
        bcp_error($sformatf("SPY_STATUS %08h: the capture began with the skipped crossing", data));
      read_spy(4);
      while (env.rt_model.commit_pending) env.wait_cycles(10);
    end

    // a full capture
    start = bcp_bunch_add(env.timing.last_bunch, 4);
    env.timing.accept_per_mille = 100;
    capture(start, 25);
    env.timing.accept_per_mille = 0;
    settle(5);
  endtask
endclass
