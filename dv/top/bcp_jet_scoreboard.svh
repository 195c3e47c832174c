class bcp_jet_scoreboard;
  bcp_rt_model model;
  bcp_jet_monitor monitor;
  bcp_coverage coverage;
  int unsigned checked;
  int unsigned mismatched;
  int unsigned max_reports = 20;
  int unsigned reached[string];
  bcp_expected compared_log[$];
  bcp_result_frame seen_log[$];
  bit trace;

  function new(bcp_rt_model model, bcp_jet_monitor monitor, bcp_coverage coverage);
    this.model = model;
    this.monitor = monitor;
    this.coverage = coverage;
  endfunction

  function void report(string msg);
    mismatched++;
    if (mismatched <= max_reports) bcp_error(msg);
    else bcp_error_count++;
  endfunction

  function int unsigned count_of(string name);
    return reached.exists(name) ? reached[name] : 0;
  endfunction

  // checks that need only the frame itself
  function void check_invariants(bcp_result_frame f);
    bcp_word_t words[10] = f.words;
    bit [31:0] crc = bcp_crc9(words);
    int unsigned previous_key = 32767;
    bit ended = 0;
    if (crc != f.words[9][31:0])
      report($sformatf(
             "jet frame at %0d: crc %08h, frame carries %08h", f.word0_cycle, crc, f.words[9][31:0]
             ));
    if (f.words[0][63:56] != 8'h1E)
      report($sformatf("jet frame at %0d: word 0 marker %02h", f.word0_cycle, f.words[0][63:56]));
    if (f.words[9][63:32] != 0 || f.words[0][55:49] != 0 || f.words[1][63:59] != 0 ||
        f.words[6] != 0 || f.words[7] != 0 || f.words[8] != 0)
      report($sformatf("jet frame at %0d: unnamed bits set", f.word0_cycle));
    for (int a = 0; a < 8; a++) begin
      bit [31:0] jet = bcp_jet_model::jet_of(f.words, a);
      int unsigned key = jet[21:7];
      if (jet[29:22] == 0) begin
        if (jet != 0)
          report($sformatf("jet frame at %0d: unused jet %0d is %08h", f.word0_cycle, a, jet));
        ended = 1;
        continue;
      end
      if (ended)
        report($sformatf("jet frame at %0d: jet %0d after an unused one", f.word0_cycle, a));
      if (key > previous_key)
        report($sformatf(
               "jet frame at %0d: jet %0d (ET %0d) above jet %0d", f.word0_cycle, a, key, a - 1));
      previous_key = key;
      for (int b = a + 1; b < 8; b++) begin
        bit [31:0] other = bcp_jet_model::jet_of(f.words, b);
        int dp = int'(jet[3:0]) - int'(other[3:0]);
        int de = int'(jet[6:4]) - int'(other[6:4]);
        if (other[29:22] != 0 && dp >= -1 && dp <= 1 && de >= -1 && de <= 1)
          report($sformatf(
                 "jet frame at %0d: jets %0d and %0d are neighbors: %s / %s",
                 f.word0_cycle,
                 a,
                 b,
                 bcp_jet_model::jet_text(
                     jet
                 ),
                 bcp_jet_model::jet_text(
                     other
                 )
                 ));
      end
    end
  endfunction

  // the same crossing under the tables before the last commit, to help triage
  function bit matches_previous(bcp_expected e, bcp_word_t seen[10]);
    bcp_word_t   frame[10];
    bit [9:0] image[418];
    bcp_jet_info info;
    if (model.previous == null) return 0;
    bcp_rt_model::pileup(model.previous, e.raw, e.live, image);
    info = model.jet_model.compute(model.previous, e.released.bunch, e.released.seq, image, e.raw,
                                   e.fed_by_zeroed, e.zeroed, frame);
    for (int w = 0; w < 9; w++) if (frame[w] != seen[w]) return 0;
    return 1;
  endfunction

  function void compare(bcp_result_frame f, bcp_expected e);
    bcp_released r = e.released;
    bit differs = 0;
    checked++;
    if (f.word0_cycle != e.word0_cycle)
      report($sformatf(
             "bunch %0d (seq %0d): jet word 0 at cycle %0d, expected R+%0d = %0d",
             r.bunch,
             r.seq,
             f.word0_cycle,
             BCP_WORD0_AFTER_RELEASE,
             e.word0_cycle
             ));
    for (int w = 0; w < 10; w++) if (f.words[w] != r.jet[w]) differs = 1;
    if (differs && matches_previous(e, f.words))
      report($sformatf(
             "bunch %0d (seq %0d)%s: jet frame matches the tables of before the last commit",
             r.bunch,
             r.seq,
             e.token ? " token" : ""
             ));
    if (f.words[0] != r.jet[0])
      report($sformatf(
             "bunch %0d (seq %0d) jet word 0: expected bunch %0d mult %06h overflow %0d zeroed %03h, seen bunch %0d mult %06h overflow %0d zeroed %03h",
             r.bunch,
             r.seq,
             r.jet[0][11:0],
             r.jet[0][35:12],
             r.jet[0][36],
             r.jet[0][48:37],
             f.words[0][11:0],
             f.words[0][35:12],
             f.words[0][36],
             f.words[0][48:37]
             ));
    if (f.words[1] != r.jet[1])
      report($sformatf(
             "bunch %0d (seq %0d) jet word 1: expected %s, seen %s",
             r.bunch,
             r.seq,
             bcp_jet_model::energy_text(
                 r.jet[1]
             ),
             bcp_jet_model::energy_text(
                 f.words[1]
             )
             ));
    for (int a = 0; a < 8; a++) begin
      bit [31:0] expected = bcp_jet_model::jet_of(r.jet, a);
      bit [31:0] seen = bcp_jet_model::jet_of(f.words, a);
      if (seen != expected)
        report($sformatf(
               "bunch %0d (seq %0d) jet %0d: expected %s, seen %s",
               r.bunch,
               r.seq,
               a,
               bcp_jet_model::jet_text(
                   expected
               ),
               bcp_jet_model::jet_text(
                   seen
               )
               ));
    end
    for (int w = 6; w < 10; w++)
    if (f.words[w] != r.jet[w])
      report($sformatf(
             "bunch %0d (seq %0d) jet word %0d: expected %016h, seen %016h",
             r.bunch,
             r.seq,
             w,
             r.jet[w],
             f.words[w]
             ));
    tally(e.jet_info);
    compared_log.push_back(e);
    if (compared_log.size() > 64) void'(compared_log.pop_front());
  endfunction

  // cases of the directed tests and coverage count only for frames that were compared
  function void tally(bcp_jet_info info);
    foreach (info.cases[name])
    if (reached.exists(name)) reached[name] += info.cases[name];
    else reached[name] = info.cases[name];
    if (coverage != null) coverage.sample_jet(info);
  endfunction

  function void step(longint unsigned now);
    while (monitor.frames.size() > 0) begin
      bcp_result_frame f = monitor.frames.pop_front();
      check_invariants(f);
      seen_log.push_back(f);
      if (seen_log.size() > 4000) void'(seen_log.pop_front());
      if (model.jet_expected_q.size() == 0) begin
        report($sformatf(
               "jet frame at cycle %0d (bunch %0d) with no released crossing",
               f.word0_cycle,
               f.words[0][11:0]
               ));
        continue;
      end
      compare(f, model.jet_expected_q.pop_front());
    end
    while (model.jet_expected_q.size() > 0 && model.jet_expected_q[0].word0_cycle + 10 < now) begin
      bcp_expected e = model.jet_expected_q.pop_front();
      report($sformatf(
             "bunch %0d (seq %0d): no jet frame, expected word 0 at cycle %0d",
             e.released.bunch,
             e.released.seq,
             e.word0_cycle
             ));
    end
  endfunction
endclass
