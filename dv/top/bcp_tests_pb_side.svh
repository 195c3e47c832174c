class bcp_tests_pb_side extends bcp_tests_pb;
  localparam bit [17:0] SideBase = 18'h30000;
  localparam bit [17:0] SideEnable = 18'h03000;
  localparam bit [17:0] SideDelay = 18'h03004;
  localparam bit [17:0] ChipId = 18'h03008;
  localparam bit [17:0] ResultSlices = 18'h0A00C;
  localparam bit [17:0] SideSlices = 18'h0A01C;
  localparam bit [23:0] SideBits = 24'hC00000;
  localparam int FirstSide = BCP_FIRST_SIDE_INPUT;

  bcp_word_t side_pattern[2][$];
  // chip IDs of the played lists, below any chip ID the design is given here
  bit [7:0] played_chip[2] = '{8'd1, 8'd2};

  function new(bcp_env env);
    super.new(env);
  endfunction

  virtual task run_more(string name);
    case (name)
      "pb_side_play": side_play();
      "pb_side_spy": side_spy();
      "pb_side_resync_max": side_resync_max();
      default: bcp_error($sformatf("unknown test %s", name));
    endcase
  endtask

  // side input k has the per-link registers of a strip link at base 0x30000

  static function bit [17:0] side_length_addr(int k);
    return SideBase + 18'h040 + 4 * k;
  endfunction

  static function bit [17:0] side_delay_addr(int k);
    return SideBase + 18'h080 + 4 * k;
  endfunction

  static function bit [17:0] side_play_addr(int k, int word, bit high);
    return SideBase + 18'h4000 + 18'h800 * k + 8 * word + 4 * high;
  endfunction

  static function bit [17:0] side_spy_addr(int k, int word, bit high);
    return SideBase + 18'hA000 + 18'h800 * k + 8 * word + 4 * high;
  endfunction

  // setup

  // tower traffic whose frames meet the release latency, and the side tables in one commit
  task setup_side(int latency, int side_delay, bit [1:0] inputs, int chip_id);
    env.links.enabled = 1;
    env.links.towers.mode = TOWERS_CLUSTERED;
    env.min_frames = 50;
    env.start();
    program_loose(40);
    if (latency != 40) begin
      set_latency(latency);
      for (int link = 0; link < 12; link++) env.links.set_skew(link, latency - 13);
    end
    write(SideEnable, inputs);
    write(SideDelay, side_delay);
    write(ChipId, chip_id);
    write(ResultSlices, 2);
    write(SideSlices, 2);
    commit_long();
    settle(6);
  endtask

  // a commit whose completion waits for the side frame of its token crossing
  task commit_long(int ahead = 6);
    int unsigned target = bcp_bunch_add(env.timing.last_bunch, ahead);
    longint unsigned start = env.cycle;
    bit [1:0] resp;
    write(18'h00020, target);
    env.axil.write(18'h00024, 1, resp);
    if (resp != 2'b00) begin
      bcp_error($sformatf("ARM for bunch %0d refused at bunch %0d", target, env.timing.last_bunch));
      return;
    end
    while (env.rt_model.commit_pending && env.cycle < start + 10 * ahead + 1500) env.wait_cycles(1);
    if (env.rt_model.commit_pending) bcp_error("commit did not complete in the model");
    env.wait_cycles(4);
    check_commit_status();
  endtask

  // side lists of three objects, all of the largest key, in ascending groups; as chip IDs 1 and 2
  // rank before the design's own, they fill words 1 to 6 of every side frame that uses both inputs
  function void make_side_patterns(int frames, bit [1:0] inputs);
    int groups[3] = '{0, 5, 10};
    for (int k = 0; k < 2; k++) begin
      if (!inputs[k]) continue;
      side_pattern[k].delete();
      for (int f = 0; f < frames; f++) begin
        bcp_word_t words[10];
        foreach (words[w]) words[w] = 0;
        for (int s = 0; s < 16; s++) words[0][16+3*s+:3] = $urandom_range(2);
        for (int n = 0; n < 3; n++) begin
          bcp_word_t object = 0;
          bit tau = $urandom_range(1);
          object[0] = 1;
          object[4:1] = 2 * (groups[n] % 8) + $urandom_range(1);
          object[7:5] = 2 * (groups[n] / 8) + $urandom_range(1);
          object[23:8] = $urandom_range(16'hFFFF, 1);
          object[35:24] = tau ? $urandom_range(4095) : 4095;
          object[47:36] = tau ? 4095 : $urandom_range(4095);
          object[55:48] = played_chip[k];
          object[56] = tau;
          object[62] = $urandom_range(1);
          object[63] = $urandom_range(1);
          words[1+n] = object;
        end
        words[9][31:0] = $urandom();
        foreach (words[w]) side_pattern[k].push_back(words[w]);
      end
    end
  endfunction

  task load_side_pattern(int k);
    bcp_axil_txn last;
    int link = FirstSide + k;
    held = play.holding;
    foreach (side_pattern[k][a]) begin
      bcp_word_t word = side_pattern[k][a];
      if (word == play.buffer[link][a]) continue;
      if (word[31:0] != held) void'(env.axil.write_nb(side_play_addr(k, a, 0), word[31:0]));
      held = word[31:0];
      last = env.axil.write_nb(side_play_addr(k, a, 1), word[63:32]);
    end
    write(side_length_addr(k), side_pattern[k].size() / 10);
    if (last != null) wait (last.done);
    foreach (side_pattern[k][a])
      if (play.buffer[link][a] != side_pattern[k][a])
        bcp_error($sformatf("side input %0d word %0d of the pattern not stored", k, a));
  endtask

  // the frame played in the slot of a bunch, as the receiver gets it in normal mode
  function void played_frame(int k, int unsigned bunch, output bcp_word_t words[10]);
    int link = FirstSide + k;
    int f = play.frame_index[link].exists(bunch) ? play.frame_index[link][bunch] : 0;
    for (int w = 0; w < 10; w++) words[w] = side_pattern[k][10*f+w];
    words[0][11:0] = bunch;
    words[9][31:0] = bcp_crc9(words);
  endfunction

  function int side_switch(bit to_play, longint unsigned after, int k);
    foreach (play.switch_log[i]) begin
      bcp_play_switch e = play.switch_log[i];
      if (e.cycle >= after && e.to_play == to_play && e.link == FirstSide + k) return i;
    end
    return -1;
  endfunction

  task wait_side_inactive(int limit = 3000);
    bit [31:0] data;
    longint unsigned start = env.cycle;
    do begin
      read(PlayActive, data);
      if ((data & SideBits) == 0) return;
      env.wait_cycles(10);
    end while (env.cycle < start + limit);
    bcp_error($sformatf("PLAY_ACTIVE %06h stays set", data));
  endtask

  // pb_side_play

  // both side inputs play at LATENCY 255 and SIDE_DELAY 511, input A at playback delay 244, the
  // largest that meets the side release, and input B nine cycles earlier. From the fourth played
  // frame on, words 1 to 6 of every side frame are the played objects, input A's first.
  task side_play();
    int latency = 255;
    int slack[2] = '{0, 9};
    longint unsigned on_cycle, off_cycle;
    int switch_index[2];
    int unsigned first_bunch, first_seq;
    int checked = 0;
    bit [31:0] data;
    setup_side(latency, 511, 2'b11, 200);
    make_side_patterns(5, 2'b11);
    for (int k = 0; k < 2; k++) begin
      load_side_pattern(k);
      write(side_delay_addr(k), latency - 11 - slack[k]);
    end
    settle(4);

    // access to a side input while it plays, and offsets of the region that are not listed
    on_cycle = env.cycle;
    write(PlayEnable, SideBits);
    settle(2);
    expect_write(side_delay_addr(0), 3, 2'b10, "side PLAY_DELAY while playing");
    expect_write(side_length_addr(1), 2, 2'b10, "side PLAY_LENGTH while playing");
    expect_read(side_play_addr(0, 3, 0), 2'b10, data, "side buffer read while playing");
    expect_write(SideBase + 18'h048, 1, 2'b10, "side PLAY_LENGTH of a third input");
    expect_write(SideBase + 18'h000, 1, 2'b10, "offset 0 of the side region");
    expect_read(SideBase + 18'h5000, 2'b10, data, "side buffer of a third input");
    expect_value(PlayEnable, SideBits, "PLAY_ENABLE");
    env.timing.min_accept_spacing = 4;
    env.timing.request_accept(12);
    settle(120);
    expect_value(PlayActive, SideBits, "both side inputs playing");

    for (int k = 0; k < 2; k++) switch_index[k] = side_switch(1, on_cycle, k);
    if (switch_index[0] < 0 || switch_index[1] < 0) begin
      bcp_error("a side input did not switch to playback");
      return;
    end
    if (play.switch_log[switch_index[0]].bunch != play.switch_log[switch_index[1]].bunch)
      bcp_error("the side inputs switched on different crossings after one write");
    first_bunch = play.switch_log[switch_index[0]].bunch;
    first_seq   = play.switch_log[switch_index[0]].seq;

    // zeroed while the receivers hunt and serve probation, used from the fourth frame
    for (int j = 0; j < 20; j++) begin
      int unsigned seq = first_seq + j;
      int unsigned bunch = bcp_bunch_add(first_bunch, j);
      bcp_word_t side[9];
      if (!env.ro_model.side_rows.exists(seq)) begin
        bcp_error($sformatf("no side frame seen for crossing %0d (bunch %0d)", seq, bunch));
        continue;
      end
      side = env.ro_model.side_rows[seq].words;
      if (j < 3 ? side[0][15:13] != 3'b111 : side[0][15:14] != 2'b00)
        bcp_error($sformatf(
                  "side frame of crossing n + %0d (bunch %0d): word 0 %016h, inputs %s",
                  j,
                  bunch,
                  side[0],
                  j < 3 ? "zeroed with the tree error" : "used"
                  ));
      if (j < 3) continue;
      for (int k = 0; k < 2; k++) begin
        bcp_word_t words[10];
        played_frame(k, bunch, words);
        for (int n = 0; n < 3; n++)
        if (side[1+3*k+n] != words[1+n])
          bcp_error($sformatf(
                    "side frame of crossing n + %0d (bunch %0d) word %0d: %016h, expected %016h played on input %s",
                    j,
                    bunch,
                    1 + 3 * k + n,
                    side[1+3*k+n],
                    words[1+n],
                    k == 0 ? "A" : "B"
                    ));
      end
      checked++;
    end
    if (checked < 17) bcp_error($sformatf("only %0d side frames with both played lists", checked));

    off_cycle = env.cycle;
    write(PlayEnable, 0);
    wait_side_inactive();
    for (int k = 0; k < 2; k++)
      if (side_switch(0, off_cycle, k) < 0)
        bcp_error($sformatf("side input %0d did not switch back to its port", k));
    expect_write(side_delay_addr(0), 0, 2'b00, "side PLAY_DELAY once idle");
    for (int k = 0; k < 2; k++)
      if (play.played[FirstSide+k] < 20)
        bcp_error($sformatf("side input %0d played %0d frames", k, play.played[FirstSide+k]));
    if (env.ro_scoreboard.side_written_slices < 10)
      bcp_error($sformatf(
                "only %0d side slices of written side rows read out",
                env.ro_scoreboard.side_written_slices
                ));
  endtask

  // pb_side_resync_max

  int max_pending[2];
  bit watching;

  task watch_pending();
    while (watching) begin
      for (int k = 0; k < 2; k++)
      if (play.slots[FirstSide+k].size() > max_pending[k])
        max_pending[k] = play.slots[FirstSide+k].size();
      env.wait_cycles(1);
    end
  endtask

  // the gap from each restarting strobe to the next, for restarts in phases 0 to 9 in turn; phases 7
  // to 9 end the crossing they fall in or, every other time, the unstrobed one after it
  function void phase_gaps(int count, int skip_phase, output int gaps[$]);
    int late[10];
    gaps.delete();
    for (int i = 0; gaps.size() < count; i++) begin
      int phase = (7 * i) % 10;
      if (phase == skip_phase) continue;
      if (phase == 0) gaps.push_back(10);
      else if (phase < 7) gaps.push_back(10 + phase);
      else begin
        gaps.push_back(late[phase] ? 10 + phase : phase);
        late[phase] = !late[phase];
      end
    end
  endfunction

  // one timing resync in every crossing: each CONTROL write lands two cycles after the strobe before
  // the one it restarts on
  task resync_every_crossing(int gaps[$]);
    longint unsigned strobe;
    bit [17:0] addr[$];
    bit [31:0] data[$];
    longint unsigned when[$];
    bit landed;
    if (handshake_delay < 0) measure_handshake();
    env.timing.plan_gaps(gaps);
    strobe = env.timing.next_p0;
    foreach (gaps[i]) begin
      addr.push_back(18'h00008);
      data.push_back(1);
      when.push_back(strobe + 2);
      strobe += gaps[i];
    end
    writes_at(addr, data, when, landed);
    if (!landed) bcp_error("testbench: a CONTROL write missed its cycle");
    env.wait_until(strobe + 1);
    if (env.timing.resync_cycle != strobe)
      bcp_error($sformatf(
                "testbench: last restarting strobe in cycle %0d, planned %0d",
                env.timing.resync_cycle,
                strobe
                ));
  endtask

  // the last side frames against the played lists: a used input's three objects come before the
  // design's own, input A's first, and an input that is not used is zeroed
  function void check_played_lists(int frames, bit [1:0] used, string what);
    int size = env.side_scoreboard.seen_log.size();
    if (size < frames) begin
      bcp_error($sformatf("%s: only %0d side frames seen", what, size));
      return;
    end
    for (int i = size - frames; i < size; i++) begin
      bcp_side_frame f = env.side_scoreboard.seen_log[i];
      int unsigned bunch = f.words[0][11:0];
      int word = 1;
      if (f.words[0][15:14] != ~used)
        bcp_error(
            $sformatf(
            "%s, bunch %0d: word 0 %016h, inputs used %02b expected", what, bunch, f.words[0], used
            ));
      for (int k = 0; k < 2; k++) begin
        bcp_word_t played[10];
        if (!used[k]) continue;
        played_frame(k, bunch, played);
        for (int n = 1; n <= 3; n++) begin
          if (f.words[word] != played[n])
            bcp_error($sformatf(
                      "%s, bunch %0d word %0d: %016h, expected %016h played on input %s",
                      what,
                      bunch,
                      word,
                      f.words[word],
                      played[n],
                      k == 0 ? "A" : "B"
                      ));
          word++;
        end
      end
    end
  endfunction

  task wait_side_input_idle(int k, int limit = 3000);
    bit [31:0] data;
    longint unsigned start = env.cycle;
    do begin
      read(PlayActive, data);
      if (!data[FirstSide+k]) return;
      env.wait_cycles(10);
    end while (env.cycle < start + limit);
    bcp_error($sformatf("side input %0d still active, PLAY_ACTIVE %06h", k, data));
  endtask

  // Both side inputs play at LATENCY 255 and SIDE_DELAY 511 with a timing resync in every crossing,
  // first 40 restarts in phases 0 to 9 in turn, then 116 in phase 7, the shortest crossing that
  // has a record. In the second run input B plays at PLAY_DELAY 255, so its slot comes 807 cycles
  // after its sample and up to 115 samples wait. Input B's frames then arrive after its side release
  // and it stays zeroed.
  task side_resync_max();
    int latency = 255;
    int gaps[$];
    int checked;
    int skip_phase = -1;
    void'($value$plusargs("skip_phase=%d", skip_phase));
    setup_side(latency, 511, 2'b11, 200);
    make_side_patterns(5, 2'b11);
    for (int k = 0; k < 2; k++) begin
      load_side_pattern(k);
      write(side_delay_addr(k), k == 0 ? latency - 11 : latency - 20);
    end
    env.timing.min_accept_spacing = 4;
    env.timing.accept_per_mille   = 80;
    write(PlayEnable, SideBits);
    settle(100);
    check_played_lists(10, 2'b11, "before the resyncs");
    watching = 1;
    fork
      watch_pending();
    join_none

    // restarts in every phase
    checked = env.side_scoreboard.checked;
    phase_gaps(40, skip_phase, gaps);
    resync_every_crossing(gaps);
    settle(120);
    check_played_lists(10, 2'b11, "after restarts in every phase");

    // input B at the largest playback delay, then restarts in phase 7 only; the tower links stay
    // quiet meanwhile, because their frames cannot follow crossings of seven cycles
    write(PlayEnable, 1 << FirstSide);
    wait_side_input_idle(1);
    write(side_delay_addr(1), 255);
    write(PlayEnable, SideBits);
    settle(100);
    check_played_lists(10, 2'b01, "input B late");
    gaps.delete();
    repeat (116) gaps.push_back(7);
    env.links.enabled = 0;
    resync_every_crossing(gaps);
    env.links.enabled = 1;
    settle(120);
    check_played_lists(10, 2'b01, "after restarts in phase 7");
    watching = 0;
    $display("side slot samples pending at most: input A %0d, input B %0d", max_pending[0],
             max_pending[1]);
    if (max_pending[1] < 115)
      bcp_error($sformatf(
                "at most %0d side slot samples of input B pending, 115 expected", max_pending[1]));

    write(PlayEnable, 0);
    wait_side_inactive();
    if (!$test$plusargs("no_lane_counters")) check_side_counters();
    if (env.side_scoreboard.checked < checked + 100)
      bcp_error($sformatf(
                "only %0d side frames checked since the first resync",
                env.side_scoreboard.checked - checked
                ));
    if (env.ro_scoreboard.events_compared < 20)
      bcp_error($sformatf("only %0d events compared", env.ro_scoreboard.events_compared));
  endtask

  // pb_side_spy

  // input A plays at SIDE_DELAY 300 and input B is disabled, so the side buffers are written long
  // after the capture is done. A second capture spans a commit of SIDE_DELAY 0, whose dropped side
  // releases store nothing.
  task side_spy();
    int crossings = 6;
    int unsigned start, target;
    bit [31:0] data;
    bit [ 1:0] resp;
    bcp_word_t first_capture[2][60], second_capture[2][60];
    setup_side(40, 300, 2'b01, 9);
    make_side_patterns(5, 2'b11);
    load_side_pattern(0);
    load_side_pattern(1);
    write(side_delay_addr(0), 26);
    write(side_delay_addr(1), 20);
    write(PlayEnable, SideBits);
    settle(8);

    // the first capture starts once input A is used
    start = bcp_bunch_add(env.timing.last_bunch, 6);
    write(SpyStart, start);
    write(SpyCrossings, crossings);
    write(SpyCtrl, 1);
    wait_spy_done();
    read(SpyStatus, data);
    if (!data[3]) bcp_error($sformatf("SPY_STATUS %08h when done, side running expected", data));
    expect_read(side_spy_addr(0, 0, 0), 2'b10, data, "side spy read while the side buffers fill");
    expect_read(spy_addr(0, 9, 1), 2'b00, data, "tower spy read while the side buffers fill");
    wait_side_spy_done();
    read_side_capture(crossings, first_capture);
    for (int k = 0; k < crossings; k++) begin
      int unsigned bunch = bcp_bunch_add(start, k);
      bcp_word_t words[10];
      bcp_word_t last = first_capture[0][10*k+9];
      played_frame(0, bunch, words);
      for (int w = 0; w < 9; w++)
      if (first_capture[0][10*k+w] != words[w])
        bcp_error($sformatf(
                  "side spy of input A, crossing %0d word %0d: %016h, expected %016h as played",
                  k,
                  w,
                  first_capture[0][10*k+w],
                  words[w]
                  ));
      if (last[31:0] != words[9][31:0] || last[39:32] != 8'h07 || last[51:40] != bunch)
        bcp_error($sformatf(
                  "side spy of input A, crossing %0d word 9: %016h, expected crc %08h, status 07, bunch %0d",
                  k,
                  last,
                  words[9][31:0],
                  bunch
                  ));
      for (int w = 0; w < 9; w++)
      if (first_capture[1][10*k+w] != 0)
        bcp_error($sformatf(
                  "side spy of disabled input B, crossing %0d word %0d: %016h",
                  k,
                  w,
                  first_capture[1][10*k+w]
                  ));
      if (first_capture[1][10*k+9][39:0] != 0 || first_capture[1][10*k+9][51:40] != bunch)
        bcp_error(
            $sformatf(
            "side spy of disabled input B, crossing %0d word 9: %016h", k, first_capture[1][10*k+9]
            ));
    end

    // SIDE_DELAY 300 to 0 with the capture from three crossings before the token crossing
    write(SideDelay, 0);
    target = bcp_bunch_add(env.timing.last_bunch, 12);
    write(18'h00020, target);
    env.axil.write(18'h00024, 1, resp);
    if (resp != 2'b00) bcp_error("ARM of the SIDE_DELAY commit refused");
    write(SpyStart, bcp_bunch_add(target, -3));
    write(SpyCtrl, 1);
    wait_spy_done();
    while (env.rt_model.commit_pending) env.wait_cycles(10);
    wait_side_spy_done();
    read_side_capture(crossings, second_capture);
    for (int k = 0; k < 3; k++) begin
      longint seq = longint'(play.spy_seq[k]);
      if (!env.ro_model.side_dropped.exists(seq))
        bcp_error($sformatf("testbench: captured crossing %0d was expected to be dropped", seq));
      for (int i = 0; i < 2; i++)
      for (int w = 0; w < 10; w++)
      if (second_capture[i][10*k+w] != first_capture[i][10*k+w])
        bcp_error($sformatf(
                  "side spy of input %s, crossing %0d of the second capture, dropped, word %0d: %016h, the first capture left %016h",
                  i == 0 ? "A" : "B",
                  k,
                  w,
                  second_capture[i][10*k+w],
                  first_capture[i][10*k+w]
                  ));
    end
    for (int k = 3; k < crossings; k++)
      for (int i = 0; i < 2; i++)
        if (second_capture[i][10*k+9][51:40] != bcp_bunch_add(target, k - 3))
          bcp_error($sformatf(
                    "side spy of input %0d, crossing %0d of the second capture holds bunch %0d",
                    i,
                    k,
                    second_capture[i][10*k+9][51:40]
                    ));
    write(PlayEnable, 0);
    wait_side_inactive();
    if (play.side_spy_stored == 0) bcp_error("testbench: the model stored no side release");
  endtask

  // SPY_STATUS until side running clears
  task wait_side_spy_done(int limit = 2000);
    bit [31:0] data;
    longint unsigned start = env.cycle;
    do begin
      read(SpyStatus, data);
      if (!data[3]) return;
    end while (env.cycle < start + limit);
    bcp_error($sformatf("side buffers still being written, SPY_STATUS %08h", data));
  endtask

  // every word of both side buffers of a capture, each half checked by the model as well
  task read_side_capture(int crossings, output bcp_word_t words[2][60]);
    for (int k = 0; k < 2; k++)
      for (int w = 0; w < 10 * crossings; w++) begin
        bit [31:0] low, high;
        read(side_spy_addr(k, w, 0), low);
        read(side_spy_addr(k, w, 1), high);
        words[k][w] = {high, low};
      end
  endtask
endclass
