typedef class bcp_coverage;

class bcp_rt_scoreboard;
  bcp_rt_model model;
  bcp_result_monitor monitor;
  bcp_coverage coverage;
  bcp_expected compared_log[$];
  int unsigned checked;
  int unsigned mismatched;
  int unsigned max_reports = 20;
  int latency_min = 1 << 30;
  int latency_max = -1;
  int unsigned latency_samples;
  int unsigned last_seq;
  bit have_seq;
  bcp_result_frame seen_log[$];
  bit trace;

  function new(bcp_rt_model model, bcp_result_monitor monitor);
    this.model   = model;
    this.monitor = monitor;
  endfunction

  function void reset();
    have_seq = 0;
    compared_log.delete();
  endfunction

  static function string object_text(bcp_word_t word);
    if (!word[0]) return "none";
    return $sformatf(
        "(p %0d, e %0d) hits %04h em %0d tau %0d roi %0d sat %0d err %0d",
        word[4:1],
        word[7:5],
        word[23:8],
        word[35:24],
        word[47:36],
        word[61:48],
        word[62],
        word[63]
    );
  endfunction

  function void report(string msg);
    mismatched++;
    if (mismatched <= max_reports) bcp_error(msg);
    else bcp_error_count++;
  endfunction

  // checks that need only the frame itself
  function void check_invariants(bcp_result_frame f);
    bcp_word_t words[10] = f.words;
    bit [31:0] crc = bcp_crc9(words);
    int unsigned previous_key = 1 << 20;
    if (crc != f.words[9][31:0])
      report(
          $sformatf(
          "result frame at %0d: crc %08h, frame carries %08h", f.word0_cycle, crc, f.words[9][31:0]
          ));
    for (int a = 1; a <= 8; a++) begin
      if (!f.words[a][0]) begin
        for (int b = a + 1; b <= 8; b++)
        if (f.words[b] != 0)
          report($sformatf("result frame at %0d: object %0d after an empty word", f.word0_cycle, b
                 ));
        break;
      end
      if (f.words[a][23:8] == 0)
        report($sformatf("result frame at %0d: object %0d has no hit", f.word0_cycle, a));
      for (int b = a + 1; b <= 8; b++) begin
        int dp = int'(f.words[a][4:1]) - int'(f.words[b][4:1]);
        int de = int'(f.words[a][7:5]) - int'(f.words[b][7:5]);
        if (f.words[b][0] && dp >= -1 && dp <= 1 && de >= -1 && de <= 1)
          report($sformatf(
                 "result frame at %0d: objects %0d and %0d are neighbors: %s / %s",
                 f.word0_cycle,
                 a,
                 b,
                 object_text(
                     f.words[a]
                 ),
                 object_text(
                     f.words[b]
                 )
                 ));
      end
    end
  endfunction

  function void compare(bcp_result_frame f, bcp_expected e);
    bcp_released r = e.released;
    checked++;
    if (trace)
      $display(
          "frame bunch %0d seq %0d: seen at %0d zeroed %03h objects %0d, expected at %0d zeroed %03h objects %0d%s",
          r.bunch,
          r.seq,
          f.word0_cycle,
          f.words[9][44:33],
          count_objects(
              f.words
          ),
          e.word0_cycle,
          r.result[9][44:33],
          count_objects(
              r.result
          ),
          e.token ? " token" : ""
      );
    if (have_seq && r.seq <= last_seq && r.seq + 512 > last_seq)
      report($sformatf("result frame of seq %0d after seq %0d", r.seq, last_seq));
    last_seq = r.seq;
    have_seq = 1;
    if (f.word0_cycle != e.word0_cycle)
      report($sformatf(
             "bunch %0d (seq %0d): word 0 at cycle %0d, expected R+%0d = %0d (R = %0d)",
             r.bunch,
             r.seq,
             f.word0_cycle,
             BCP_WORD0_AFTER_RELEASE,
             e.word0_cycle,
             r.release_cycle
             ));
    if (e.all_present) begin
      int latency = int'(f.word0_cycle - e.word8_latest);
      latency_samples++;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
    if (f.words[0][11:0] != r.bunch)
      report($sformatf(
             "bunch %0d (seq %0d): frame claims bunch %0d", r.bunch, r.seq, f.words[0][11:0]));
    if (f.words[1:8] != r.result[1:8] && model.matches_previous(e, f.words))
      report(
          $sformatf(
          "bunch %0d (seq %0d): objects match the tables of before the last commit", r.bunch, r.seq
          ));
    for (int w = 1; w <= 8; w++)
    if (trace && f.words[w][62:0] == r.result[w][62:0] && f.words[w][63] != r.result[w][63])
      explain_link_error(e, r.result[w][4:1], r.result[w][7:5]);
    for (int w = 0; w < 10; w++) begin
      if (f.words[w] == r.result[w]) continue;
      if (w == 9)
        for (int link = 0; link < 12; link++)
        if (f.words[9][33+link] != r.result[9][33+link])
          report($sformatf(
                 "bunch %0d (seq %0d) link %0d: zeroed %0d, expected %0d from status %08b",
                 r.bunch,
                 r.seq,
                 link,
                 f.words[9][33+link],
                 r.result[9][33+link],
                 r.status[link]
                 ));
      if (w >= 1 && w <= 8)
        report($sformatf(
               "bunch %0d (seq %0d) word %0d: expected %s, seen %s",
               r.bunch,
               r.seq,
               w,
               object_text(
                   r.result[w]
               ),
               object_text(
                   f.words[w]
               )
               ));
      else
        report($sformatf(
               "bunch %0d (seq %0d) word %0d: expected %016h, seen %016h",
               r.bunch,
               r.seq,
               w,
               r.result[w],
               f.words[w]
               ));
    end
    if (coverage != null && e.pu_info != null) coverage.sample_pileup(e.pu_info);
    compared_log.push_back(e);
    if (compared_log.size() > 64) void'(compared_log.pop_front());
  endfunction

  function void explain_link_error(bcp_expected e, int p, int e_col);
    for (int layer = 0; layer < 2; layer++)
    for (int dp = -1; dp <= 2; dp++)
    for (int de = -1; de <= 2; de++) begin
      int pos = bcp_rt_model::env_pos(layer, p + 1 + dp, e_col + 1 + de);
      if (e.fed_by_zeroed[pos]) begin
        string slots = "";
        for (int s = 0; s < 576; s++)
        if (model.active.slot_enable[s] && model.active.slot_pos[s] == pos)
          slots = $sformatf("%s %0d", slots, s);
        $display(
            "triage: window (%0d, %0d) position %0d fed by slot%s of a zeroed link, masked %0d", p,
            e_col, pos, slots, model.active.mask[pos]);
      end
    end
  endfunction

  static function int count_objects(bcp_word_t words[10]);
    int n = 0;
    for (int w = 1; w <= 8; w++) n += words[w][0];
    return n;
  endfunction

  function void step(longint unsigned now);
    while (monitor.frames.size() > 0) begin
      bcp_result_frame f = monitor.frames.pop_front();
      check_invariants(f);
      seen_log.push_back(f);
      if (seen_log.size() > 4000) void'(seen_log.pop_front());
      if (model.expected_q.size() == 0) begin
        report($sformatf(
               "result frame at cycle %0d (bunch %0d) with no released crossing",
               f.word0_cycle,
               f.words[0][11:0]
               ));
        continue;
      end
      compare(f, model.expected_q.pop_front());
    end
    while (model.expected_q.size() > 0 && model.expected_q[0].word0_cycle + 10 < now) begin
      bcp_expected e = model.expected_q.pop_front();
      report($sformatf(
             "bunch %0d (seq %0d): no result frame, expected word 0 at cycle %0d",
             e.released.bunch,
             e.released.seq,
             e.word0_cycle
             ));
    end
  endfunction
endclass
