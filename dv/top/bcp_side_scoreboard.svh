class bcp_side_coverage;
  int unsigned slot;
  int unsigned source;
  int unsigned rule;
  int unsigned overflow_source;
  int unsigned error_input;
  int unsigned error_kind;
  int unsigned slots_seen[8][3];
  int unsigned rules_seen[5];
  int unsigned overflows_seen[4];
  int unsigned errors_seen[2][8];

  covergroup cg_side_slot;
    cp_slot: coverpoint slot {bins slot[] = {[1 : 8]};}
    cp_source: coverpoint source {bins own = {0}; bins input_a = {1}; bins input_b = {2};}
    x_slot_source: cross cp_slot, cp_source;
  endgroup

  covergroup cg_side_ties;
    cp_rule: coverpoint rule {
      bins key = {0};
      bins chip_id = {1};
      bins group = {2};
      bins by_input = {3};
      bins position = {4};
    }
  endgroup

  covergroup cg_side_overflow;
    cp_source: coverpoint overflow_source {
      bins own_list = {0}; bins list_a = {1}; bins list_b = {2}; bins more_than_eight = {3};
    }
  endgroup

  covergroup cg_side_errors;
    cp_input: coverpoint error_input {bins input_a = {0}; bins input_b = {1};}
    cp_kind: coverpoint error_kind {
      bins crc = {0};
      bins bunch_number = {1};
      bins lock_loss = {2};
      bins tag = {3};
      bins underflow = {4};
      bins overflow = {5};
      bins abort = {6};
      bins zeroed = {7};
    }
    x_input_kind: cross cp_input, cp_kind;
  endgroup

  function new();
    cg_side_slot = new();
    cg_side_ties = new();
    cg_side_overflow = new();
    cg_side_errors = new();
  endfunction

  function void sample_frame(bcp_side_expected e);
    for (int n = 0; n < 8; n++) begin
      if (e.source[n] < 0) continue;
      slot   = n + 1;
      source = e.source[n];
      slots_seen[n][source]++;
      cg_side_slot.sample();
      if (e.rule[n] >= 0 && e.rule[n] < 5) begin
        rule = e.rule[n];
        rules_seen[rule]++;
        cg_side_ties.sample();
      end
    end
    for (int s = 0; s < 4; s++)
    if (e.overflow_source[s]) begin
      overflow_source = s;
      overflows_seen[s]++;
      cg_side_overflow.sample();
    end
    for (int k = 0; k < 2; k++)
    if (e.status[k] != 0 && e.status[k][7]) begin
      error_input = k;
      error_kind  = 7;
      errors_seen[k][7]++;
      cg_side_errors.sample();
    end
  endfunction

  // error counts of the model since the last sample, once per kind moved
  function void sample_errors(int unsigned counts[2][8]);
    for (int k = 0; k < 2; k++)
    for (int kind = 0; kind < 7; kind++)
    if (counts[k][kind] > 0) begin
      error_input = k;
      error_kind  = kind;
      errors_seen[k][kind] += counts[k][kind];
      cg_side_errors.sample();
    end
  endfunction

  function void report();
    string line = "side coverage: slots by own/A/B";
    for (int n = 0; n < 8; n++)
    line = $sformatf("%s %0d:%0d/%0d/%0d", line, n + 1, slots_seen[n][0], slots_seen[n][1],
                     slots_seen[n][2]);
    $display("%s", line);
    $display("side coverage: ties by key %0d, chip ID %0d, group %0d, input %0d, position %0d",
             rules_seen[0], rules_seen[1], rules_seen[2], rules_seen[3], rules_seen[4]);
    $display("side coverage: overflow from own %0d, A %0d, B %0d, count %0d", overflows_seen[0],
             overflows_seen[1], overflows_seen[2], overflows_seen[3]);
    for (int k = 0; k < 2; k++)
    $display(
        "side coverage: input %0d crc %0d bunch %0d lock %0d tag %0d underflow %0d overflow %0d abort %0d zeroed %0d",
        k,
        errors_seen[k][0],
        errors_seen[k][1],
        errors_seen[k][2],
        errors_seen[k][3],
        errors_seen[k][4],
        errors_seen[k][5],
        errors_seen[k][6],
        errors_seen[k][7]
    );
  endfunction
endclass

class bcp_side_scoreboard;
  bcp_side_model model;
  bcp_side_monitor monitor;
  bcp_side_coverage coverage;
  bcp_side_frame seen_log[$];
  bcp_side_expected compared_log[$];
  int unsigned checked;
  int unsigned mismatched;
  int unsigned max_reports = 20;
  int unsigned used_frames[2];
  int unsigned words_from_inputs;
  bit trace;
  string name = "side";

  function new(bcp_side_model model, bcp_side_monitor monitor, bcp_side_coverage coverage);
    this.model = model;
    this.monitor = monitor;
    this.coverage = coverage;
  endfunction

  function void reset();
    compared_log.delete();
  endfunction

  function void report(string msg);
    mismatched++;
    if (mismatched <= max_reports) bcp_error(msg);
    else bcp_error_count++;
  endfunction

  static function string object_text(bcp_word_t word);
    if (!word[0]) return $sformatf("none (%016h)", word);
    return $sformatf(
        "(p %0d, e %0d) hits %04h em %0d tau %0d chip %0d key %s sat %0d err %0d",
        word[4:1],
        word[7:5],
        word[23:8],
        word[35:24],
        word[47:36],
        word[55:48],
        word[56] ? "tau" : "em",
        word[62],
        word[63]
    );
  endfunction

  function void compare(bcp_side_frame f, bcp_side_expected e);
    checked++;
    if (trace)
      $display(
          "%s frame bunch %0d seq %0d: seen at %0d, expected at %0d (S %0d) word 0 %016h%s",
          name,
          e.bunch,
          e.seq,
          f.word0_cycle,
          e.word0_cycle,
          e.side_release,
          e.words[0],
          e.token ? " token" : ""
      );
    if (f.word0_cycle != e.word0_cycle)
      report($sformatf(
             "%s frame of bunch %0d (seq %0d): word 0 at cycle %0d, expected S+16 = %0d",
             name,
             e.bunch,
             e.seq,
             f.word0_cycle,
             e.word0_cycle
             ));
    for (int w = 0; w < 10; w++) begin
      if (f.words[w] === e.words[w]) continue;
      if (w >= 1 && w <= 8)
        report($sformatf(
               "%s frame of bunch %0d (seq %0d) word %0d: expected %s, seen %s",
               name,
               e.bunch,
               e.seq,
               w,
               object_text(
                   e.words[w]
               ),
               object_text(
                   f.words[w]
               )
               ));
      else
        report($sformatf(
               "%s frame of bunch %0d (seq %0d) word %0d: expected %016h, seen %016h",
               name,
               e.bunch,
               e.seq,
               w,
               e.words[w],
               f.words[w]
               ));
    end
    for (int k = 0; k < 2; k++) used_frames[k] += e.used[k];
    for (int n = 0; n < 8; n++) if (e.source[n] > 0) words_from_inputs++;
    if (coverage != null) coverage.sample_frame(e);
    compared_log.push_back(e);
    if (compared_log.size() > 600) void'(compared_log.pop_front());
  endfunction

  function void step(longint unsigned now);
    while (monitor.frames.size() > 0) begin
      bcp_side_frame f = monitor.frames.pop_front();
      seen_log.push_back(f);
      if (seen_log.size() > 600) void'(seen_log.pop_front());
      if (model.expected_q.size() == 0) begin
        report($sformatf(
               "%s frame at cycle %0d (bunch %0d) with no side release",
               name,
               f.word0_cycle,
               f.words[0][11:0]
               ));
        continue;
      end
      compare(f, model.expected_q.pop_front());
    end
    while (model.expected_q.size() > 0 && model.expected_q[0].word0_cycle + 10 < now) begin
      bcp_side_expected e = model.expected_q.pop_front();
      report($sformatf(
             "%s frame of bunch %0d (seq %0d): none, expected word 0 at cycle %0d",
             name,
             e.bunch,
             e.seq,
             e.word0_cycle
             ));
    end
  endfunction

  // the expected frame of a sequence number, once compared
  function bcp_side_expected find(int unsigned seq);
    for (int i = compared_log.size() - 1; i >= 0; i--)
    if (compared_log[i].seq == seq) return compared_log[i];
    return null;
  endfunction
endclass
