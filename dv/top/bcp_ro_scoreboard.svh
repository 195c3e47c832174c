typedef class bcp_coverage;

class bcp_ro_log;
  bcp_ro_seen_event seen;
  bcp_ro_event expected;
endclass

// busy settings from the cycle given on
class bcp_busy_setting;
  longint unsigned cycle;
  int unsigned busy_events;
  bit armed;
  int unsigned tower_slices, result_slices, jet_slices, strip_slices, side_slices;
  int unsigned shadow_tower, shadow_result, shadow_jet, shadow_strip, shadow_side;

  function bcp_busy_setting copy(longint unsigned from_cycle);
    bcp_busy_setting c = new();
    c.cycle = from_cycle;
    c.busy_events = busy_events;
    c.armed = armed;
    c.tower_slices = tower_slices;
    c.result_slices = result_slices;
    c.jet_slices = jet_slices;
    c.strip_slices = strip_slices;
    c.side_slices = side_slices;
    c.shadow_tower = shadow_tower;
    c.shadow_result = shadow_result;
    c.shadow_jet = shadow_jet;
    c.shadow_strip = shadow_strip;
    c.shadow_side = shadow_side;
    return c;
  endfunction
endclass

class bcp_ro_scoreboard;
  bcp_ro_model   model;
  bcp_ro_monitor monitor;
  bcp_coverage   coverage;

  localparam int unsigned HistoryDepth = 64;
  // busy is compared this many cycles late, so that register writes whose response is still on its
  // way can be placed at their handshake cycle first
  localparam int unsigned BusyDelay = 24;
  localparam int unsigned MaxWordReports = 4;
  // word 9 of a frame is read at R + 9 and word 9 of its result frame leaves at R + 49
  localparam int unsigned TowerRowDone = 10;
  localparam int unsigned ResultRowDone = BCP_WORD9_AFTER_RELEASE;
  // a jet row holds words 0 to 5 of the jet frame, and word 5 leaves at R + 45
  localparam int unsigned JetRowDone = BCP_WORD0_AFTER_RELEASE + 5;
  localparam int unsigned JetSliceWords = 6;
  localparam int unsigned SideSliceWords = 9;
  // kinds of truncated accept
  localparam int unsigned JetTruncationNone = 0;
  localparam int unsigned JetTruncationWith = 1;
  localparam int unsigned JetTruncationShortByJets = 2;

  // dut busy by cycle, and the model's value for it
  bit busy_seen[HistoryDepth];
  bit busy_expected[HistoryDepth];
  int unsigned free_history[HistoryDepth][3];
  bcp_busy_setting settings[$];
  longint unsigned busy_checked_until;
  longint unsigned last_cycle;
  bit after_reset;
  longint unsigned last_reset_cycle;

  bcp_ro_seen_event seen[$];
  bcp_ro_log log[$];

  // counts
  int unsigned events_compared, events_failed, busy_checked, busy_errors;
  int unsigned waiting_cycles, waiting_ready_cycles, waiting_transfers;
  int unsigned busy_cycles, busy_cycles_since_reset, truncated_seen, unchecked_at_reset;
  int unsigned empty_events, accepts_while_busy;
  int unsigned jet_marker_slices, jet_empty_slices, truncated_with_jets, truncated_by_jets;
  int unsigned strip_written_slices, strip_empty_slices, truncated_with_strips, truncated_by_strips;
  int unsigned earlier_accepts, earlier_decided, earlier_truncated, earlier_lost;
  int unsigned side_written_slices, side_empty_slices, side_dropped_slices;
  int unsigned truncated_with_sides, truncated_by_sides, side_port_errors;

  // sampled per decided accept
  bit cov_truncated, cov_lost, cov_busy, cov_empty;
  int unsigned cov_tower_slices, cov_result_slices, cov_tower_offset, cov_result_offset;
  int unsigned cov_jet_slices, cov_jet_truncation;

  covergroup ro_cg;
    truncated: coverpoint cov_truncated;
    lost: coverpoint cov_lost;
    busy_at_accept: coverpoint cov_busy;
    empty_slices: coverpoint cov_empty;
    tower_slices: coverpoint cov_tower_slices {bins count[] = {[1 : 5]};}
    result_slices: coverpoint cov_result_slices {bins count[] = {[1 : 5]};}
    tower_offset: coverpoint cov_tower_offset {
      bins zero = {0}; bins top = {255}; bins between = {[1 : 254]};
    }
    result_offset: coverpoint cov_result_offset {
      bins zero = {0}; bins top = {255}; bins between = {[1 : 254]};
    }
  endgroup

  covergroup ro_jet_cg;
    jet_slices: coverpoint cov_jet_slices {bins count[] = {[0 : 5]};}
    truncation: coverpoint cov_jet_truncation iff (cov_truncated) {
      bins without_jet_slices = {JetTruncationNone};
      bins with_jet_slices = {JetTruncationWith};
      bins short_by_jet_slices = {JetTruncationShortByJets};
    }
  endgroup

  // counts of the busy cases
  int unsigned
      arm_refused_short, arm_accepted_near, busy_events_changes, arm_changes, target_changes;
  int unsigned cancel_changes, busy_rises_armed, busy_falls_at_target;
  bit arm_near;

  function new(bcp_ro_model model, bcp_ro_monitor monitor);
    this.model = model;
    this.monitor = monitor;
    monitor.scoreboard = this;
    ro_cg = new();
    ro_jet_cg = new();
    reset_settings();
  endfunction

  function void reset_settings();
    bcp_busy_setting first = new();
    first.cycle = 0;
    first.busy_events = 2;
    first.tower_slices = 1;
    first.result_slices = 1;
    first.jet_slices = 0;
    first.strip_slices = 0;
    first.side_slices = 0;
    settings.delete();
    settings.push_back(first);
  endfunction

  // settings as they are in cycle c
  function bcp_busy_setting setting_at(longint unsigned c);
    bcp_busy_setting found = settings[0];
    foreach (settings[i]) if (settings[i].cycle <= c) found = settings[i];
    return found;
  endfunction

  // a change from cycle c on; later entries already in the list change with it
  function bcp_busy_setting change_from(longint unsigned c, string what);
    bcp_busy_setting entry;
    int at = settings.size();
    if (c < busy_checked_until)
      bcp_error($sformatf(
                "testbench: %s acts from cycle %0d, busy is already checked up to cycle %0d",
                what,
                c,
                busy_checked_until
                ));
    foreach (settings[i])
    if (settings[i].cycle > c) begin
      at = i;
      break;
    end
    if (at > 0 && settings[at-1].cycle == c) return settings[at-1];
    entry = setting_at(c).copy(c);
    settings.insert(at, entry);
    return entry;
  endfunction

  function void busy_events_write(int unsigned value, longint unsigned handshake,
                                  longint unsigned response);
    bcp_busy_setting entry = change_from(handshake + 2, "a BUSY_EVENTS write");
    busy_events_changes++;
    for (int i = 0; i < settings.size(); i++)
    if (settings[i].cycle >= entry.cycle) settings[i].busy_events = value;
  endfunction

  function void commit_armed(longint unsigned handshake, longint unsigned response,
                             bcp_ro_strip_settings shadow);
    bcp_busy_setting entry = change_from(handshake + 1, "an ARM");
    arm_changes++;
    for (int i = 0; i < settings.size(); i++)
    if (settings[i].cycle >= entry.cycle) begin
      settings[i].armed = 1;
      settings[i].shadow_tower = shadow.tower_slices;
      settings[i].shadow_result = shadow.result_slices;
      settings[i].shadow_jet = shadow.jet_slices;
      settings[i].shadow_strip = shadow.strip_slices;
      settings[i].shadow_side = shadow.side_slices;
    end
  endfunction

  function void commit_cancelled(longint unsigned handshake, longint unsigned response);
    bcp_busy_setting entry = change_from(handshake + 1, "a CANCEL");
    cancel_changes++;
    for (int i = 0; i < settings.size(); i++)
    if (settings[i].cycle >= entry.cycle) settings[i].armed = 0;
  endfunction

  // the target crossing ends the armed state and brings the new counts in cycle P0 + 7
  function void target_begins(longint unsigned p0, bcp_ro_strip_settings shadow);
    bcp_busy_setting entry = change_from(p0 + 7, "a target crossing");
    target_changes++;
    for (int i = 0; i < settings.size(); i++)
    if (settings[i].cycle >= entry.cycle) begin
      settings[i].armed = 0;
      settings[i].tower_slices = shadow.tower_slices;
      settings[i].result_slices = shadow.result_slices;
      settings[i].jet_slices = shadow.jet_slices;
      settings[i].strip_slices = shadow.strip_slices;
      settings[i].side_slices = shadow.side_slices;
    end
  endfunction

  // entries per accept, the larger of the active and shadow counts while armed. The counts are
  // compared as Nt + Nf and Nr + Nj + Nx, never field by field.
  function void busy_counts(bcp_busy_setting c, output int unsigned nt, output int unsigned ns);
    nt = c.tower_slices + c.strip_slices;
    ns = c.result_slices + c.jet_slices + c.side_slices;
    if (c.armed) begin
      if (c.shadow_tower + c.shadow_strip > nt) nt = c.shadow_tower + c.shadow_strip;
      if (c.shadow_result + c.shadow_jet + c.shadow_side > ns)
        ns = c.shadow_result + c.shadow_jet + c.shadow_side;
    end
  endfunction

  // busy of cycle t from the free entries at the end of t - 1 and the settings of t - 1
  function bit busy_of(longint unsigned t);
    bcp_busy_setting c = setting_at(t - 1);
    int unsigned nt, ns;
    busy_counts(c, nt, ns);
    return model.busy_rule(
        free_history[t%HistoryDepth][0],
        free_history[t%HistoryDepth][1],
        free_history[t%HistoryDepth][2],
        c.busy_events,
        nt,
        ns
    );
  endfunction

  // ARM with handshake H: the busy rule of cycle H with the larger of the active and shadow counts
  function bit stores_short(longint unsigned handshake, bcp_ro_strip_settings shadow);
    bcp_busy_setting c;
    int unsigned nt, ns;
    bit short;
    if (handshake <= last_reset_cycle || last_cycle < handshake || last_cycle - handshake >= HistoryDepth
        || handshake < busy_checked_until) begin
      bcp_error($sformatf(
                "testbench: ARM handshake in cycle %0d is outside the busy history", handshake));
      return 0;
    end
    c  = setting_at(handshake - 1);
    nt = c.tower_slices + c.strip_slices;
    if (shadow.tower_slices + shadow.strip_slices > nt)
      nt = shadow.tower_slices + shadow.strip_slices;
    ns = c.result_slices + c.jet_slices + c.side_slices;
    if (shadow.result_slices + shadow.jet_slices + shadow.side_slices > ns)
      ns = shadow.result_slices + shadow.jet_slices + shadow.side_slices;
    short = model.busy_rule(
        free_history[handshake%HistoryDepth][0],
        free_history[handshake%HistoryDepth][1],
        free_history[handshake%HistoryDepth][2],
        c.busy_events,
        nt,
        ns
    );
    // near: the stores hold the margin for the larger counts with less than one more event to spare
    if (!short && model.busy_rule(
            free_history[handshake%HistoryDepth][0],
            free_history[handshake%HistoryDepth][1],
            free_history[handshake%HistoryDepth][2],
            c.busy_events + 1,
            nt,
            ns
        ))
      arm_near = 1;
    else arm_near = 0;
    return short;
  endfunction

  function void arm_outcome(bit short, bit ok);
    if (short && !ok) arm_refused_short++;
    if (!short && arm_near && ok) arm_accepted_near++;
  endfunction

  task run();
  endtask

  // the cycles still owed a busy check, once no response is on its way
  function void flush_busy();
    longint unsigned first = busy_checked_until > last_reset_cycle + 1 ? busy_checked_until :
        last_reset_cycle + 1;
    for (longint unsigned c = first; c <= last_cycle; c++) check_busy(c + BusyDelay);
  endfunction

  function void check_busy(longint unsigned cycle);
    longint unsigned checked;
    if (cycle < BusyDelay) return;
    checked = cycle - BusyDelay;
    if (checked < last_reset_cycle + 1) return;
    if (checked < busy_checked_until) return;
    busy_checked_until = checked + 1;
    busy_expected[checked%HistoryDepth] = busy_of(checked);
    busy_checked++;
    if (busy_seen[checked%HistoryDepth] != busy_expected[checked%HistoryDepth]) begin
      bcp_busy_setting c = setting_at(checked - 1);
      int unsigned nt, ns;
      busy_counts(c, nt, ns);
      busy_errors++;
      if (busy_errors <= 10)
        bcp_error($sformatf(
                  "readout_busy in cycle %0d: expected %0d, seen %0d (free tower %0d, result %0d, queue %0d, BUSY_EVENTS %0d, entries per accept %0d tower and %0d result%s)",
                  checked,
                  busy_expected[checked%HistoryDepth],
                  busy_seen[checked%HistoryDepth],
                  free_history[checked%HistoryDepth][0],
                  free_history[checked%HistoryDepth][1],
                  free_history[checked%HistoryDepth][2],
                  c.busy_events,
                  nt,
                  ns,
                  c.armed ? ", armed" : ""
                  ));
    end
    if (checked > 0 && busy_seen[checked%HistoryDepth] && !busy_seen[(checked-1)%HistoryDepth] &&
        setting_at(
            checked - 1
        ).armed && !setting_at(
            checked - 2
        ).armed)
      busy_rises_armed++;
    if (checked > 1 && !busy_seen[checked%HistoryDepth] && busy_seen[(checked-1)%HistoryDepth] &&
        !setting_at(
            checked - 1
        ).armed && setting_at(
            checked - 2
        ).armed)
      busy_falls_at_target++;
    while (settings.size() > 1 && settings[1].cycle + 2 * HistoryDepth < checked)
    void'(settings.pop_front());
  endfunction

  function void on_reset(longint unsigned cycle);
    if (!after_reset && last_cycle > last_reset_cycle + 1) flush_busy();
    while (seen.size() > 0 && model.expected.size() > 0 && model.resolved(
        model.expected[0]
    ))
    compare_next();
    if (seen.size() > 0) begin
      unchecked_at_reset += seen.size();
      bcp_error($sformatf("%0d complete events could not be checked before reset", seen.size()));
      seen.delete();
    end
    earlier_accepts += model.accepts;
    earlier_decided += model.decided;
    earlier_truncated += model.truncated;
    earlier_lost += model.lost;
    model.reset();
    reset_settings();
    busy_checked_until = 0;
    busy_cycles_since_reset = 0;

    // the environment and the monitor both report the first reset cycle, and the second report must
    // not flush the busy history again
    last_reset_cycle = cycle;
    after_reset = 1;
  endfunction

  function void on_cycle(bcp_ro_sample s);
    bcp_ro_event done[$];
    last_cycle = s.cycle;
    if (s.side_problem != "") side_port_error(s.side_problem);

    if (s.in_reset) begin
      if (s.reset_first) on_reset(s.cycle);
      last_reset_cycle = s.cycle;
      after_reset = 1;
      return;
    end
    if (after_reset) begin
      after_reset = 0;
      if (s.busy)
        bcp_error($sformatf("readout_busy still high in cycle %0d, the first after reset", s.cycle
                  ));
    end

    // side rows before the events that read them
    if (s.side_driven) model.side_port_seen = 1;
    if (s.side_done) on_side_frame(s.side_words, s.side_start);
    begin
      string problem = model.side_overdue(s.cycle);
      if (problem != "") side_port_error(problem);
    end

    // busy from the free entries at the end of the previous cycle
    busy_seen[s.cycle%HistoryDepth] = s.busy;
    free_history[s.cycle%HistoryDepth] = '{model.tower_free, model.result_free, model.queue_free};
    if (s.busy) begin
      busy_cycles++;
      busy_cycles_since_reset++;
    end
    check_busy(s.cycle);

    if (model.queued.size() > 0) begin
      waiting_cycles++;
      if (s.ready) waiting_ready_cycles++;
      if (s.transfer) waiting_transfers++;
    end

    // accept decisions of this cycle
    model.decide(s.cycle, done);
    foreach (done[i]) on_decided(done[i], s.cycle);

    // trailer frees the oldest queued event
    if (s.trailer) begin
      if (!model.on_trailer(s.cycle))
        bcp_error($sformatf("event trailer in cycle %0d with no accepted event queued", s.cycle));
      seen.push_back(s.finished);
    end

    while (seen.size() > 0 && model.expected.size() > 0 && model.resolved(
        model.expected[0]
    ))
    compare_next();
    if (seen.size() > 0 && model.expected.size() == 0) begin
      bcp_error($sformatf("unexpected event in cycle %0d, header %h", s.cycle, seen[0].words[0]));
      void'(seen.pop_front());
    end
  endfunction

  function void on_decided(bcp_ro_event e, longint unsigned cycle);
    bit busy_at_strobe = 1;
    if (e.p0_cycle + HistoryDepth > cycle && e.p0_cycle > last_reset_cycle)
      busy_at_strobe = busy_seen[e.p0_cycle%HistoryDepth];
    e.busy_at_strobe = busy_at_strobe;
    if (busy_at_strobe) accepts_while_busy++;
    if ((e.truncated || e.order == ~0) && !busy_at_strobe)
      bcp_error($sformatf(
                "accept of crossing %0d (event %0d) %s although readout_busy was low at its strobe",
                e.seq,
                e.event_number,
                e.truncated ? "truncated" : "lost"
                ));
    if (e.order == ~0) begin
      cov_lost = 1;
      cov_truncated = 0;
      cov_busy = busy_at_strobe;
      cov_empty = 0;
      cov_tower_slices = e.tower_slices;
      cov_result_slices = e.result_slices;
      cov_tower_offset = e.tower_offset;
      cov_result_offset = e.result_offset;
      ro_cg.sample();
    end
  endfunction

  // structure of a seen event, independent of the model words
  function void check_structure(bcp_ro_seen_event s, bcp_ro_event e);
    int unsigned index = 1;
    int unsigned tower_slices, result_slices, jet_slices, strip_slices, side_slices;
    bcp_word_t head = s.words[0];
    bcp_word_t tail = s.words[s.words.size()-1];
    string tag = $sformatf("event %0d (crossing %0d)", e.event_number, e.seq);

    if (head[63:56] != 8'hB1) bcp_error($sformatf("%s: header marker %h", tag, head[63:56]));
    if (head[35:24] != e.bunch)
      bcp_error($sformatf(
                "%s: header bunch %0d, accepted crossing has bunch %0d", tag, head[35:24], e.bunch
                ));
    if (tail[63:56] != 8'hE0) bcp_error($sformatf("%s: trailer marker %h", tag, tail[63:56]));
    if (tail[15:0] != s.words.size())
      bcp_error($sformatf(
                "%s: trailer counts %0d words, event has %0d", tag, tail[15:0], s.words.size()));
    if (tail[39:16] != head[23:0])
      bcp_error($sformatf("%s: trailer event number %0d, header %0d", tag, tail[39:16], head[23:0]
                ));

    tower_slices  = head[38:36];
    result_slices = head[41:39];
    jet_slices    = head[47:45];
    strip_slices  = head[50:48];
    side_slices   = head[53:51];
    if (jet_slices > 5) bcp_error($sformatf("%s: header claims %0d jet slices", tag, jet_slices));
    if (strip_slices > 5)
      bcp_error($sformatf("%s: header claims %0d strip slices", tag, strip_slices));
    if (side_slices > result_slices || (head[42] && side_slices != 0))
      bcp_error($sformatf(
                "%s: header claims %0d side slices with %0d result slices%s",
                tag,
                side_slices,
                result_slices,
                head[42] ? ", truncated" : ""
                ));
    if (head[55:54] != 0) bcp_error($sformatf("%s: header bits 55:54 are %h", tag, head[55:54]));
    for (int k = 0; k < tower_slices; k++) begin
      longint seq = longint'(e.seq) - e.tower_offset + k;
      bcp_word_t slice_head;
      if (index >= s.words.size()) begin
        bcp_error($sformatf("%s: ends inside tower slice %0d", tag, k));
        return;
      end
      slice_head = s.words[index];
      if (slice_head[63:56] != 8'hC5)
        bcp_error($sformatf("%s: tower slice %0d marker %h", tag, k, slice_head[63:56]));
      if (!slice_head[20] && model.xing_bunch.exists(
              seq
          ) && slice_head[11:0] != model.xing_bunch[seq])
        bcp_error($sformatf(
                  "%s: tower slice %0d claims bunch %0d, crossing %0d has bunch %0d",
                  tag,
                  k,
                  slice_head[11:0],
                  seq,
                  model.xing_bunch[seq]
                  ));
      index += 5 + slice_head[38:32];
    end

    // a strip slice packs at most the 160 groups, two to a word
    for (int k = 0; k < strip_slices; k++) begin
      longint seq = longint'(e.seq) - e.tower_offset + k;
      bcp_word_t slice_head;
      if (index >= s.words.size()) begin
        bcp_error($sformatf("%s: ends inside strip slice %0d", tag, k));
        return;
      end
      slice_head = s.words[index];
      if (slice_head[63:56] != 8'hF5)
        bcp_error($sformatf("%s: strip slice %0d marker %h", tag, k, slice_head[63:56]));
      if (slice_head[38:32] > 80)
        bcp_error($sformatf("%s: strip slice %0d claims %0d group words", tag, k, slice_head[38:32]
                  ));
      if (slice_head[20] && slice_head[38:32] != 0)
        bcp_error($sformatf(
                  "%s: empty strip slice %0d claims %0d group words", tag, k, slice_head[38:32]));
      if (!slice_head[20] && model.xing_bunch.exists(
              seq
          ) && slice_head[11:0] != model.xing_bunch[seq])
        bcp_error($sformatf(
                  "%s: strip slice %0d claims bunch %0d, crossing %0d has bunch %0d",
                  tag,
                  k,
                  slice_head[11:0],
                  seq,
                  model.xing_bunch[seq]
                  ));
      if (model.row_state(seq) == 1) strip_written_slices++;
      else strip_empty_slices++;
      index += 5 + slice_head[38:32];
    end
    for (int k = 0; k < result_slices; k++) begin
      longint seq = longint'(e.seq) - e.result_offset + k;
      if (index + 10 > s.words.size()) begin
        bcp_error($sformatf("%s: ends inside result slice %0d", tag, k));
        return;
      end
      if (model.row_state(
              seq
          ) == 1 && model.xing_bunch.exists(
              seq
          ) && s.words[index][11:0] != model.xing_bunch[seq])
        bcp_error($sformatf(
                  "%s: result slice %0d claims bunch %0d, crossing %0d has bunch %0d",
                  tag,
                  k,
                  s.words[index][11:0],
                  seq,
                  model.xing_bunch[seq]
                  ));
      index += 10;
    end

    // a written jet row always carries the frame marker, so only an empty one is all zero
    for (int k = 0; k < jet_slices; k++) begin
      longint seq = longint'(e.seq) - e.result_offset + k;
      int state = model.row_state(seq);
      bit all_zero = 1;
      if (index + JetSliceWords > s.words.size()) begin
        bcp_error($sformatf("%s: ends inside jet slice %0d", tag, k));
        return;
      end
      for (int i = 0; i < JetSliceWords; i++) if (s.words[index+i] != 0) all_zero = 0;
      if (state == 1 && s.words[index][63:56] != 8'h1E)
        bcp_error(
            $sformatf(
            "%s: jet slice %0d of crossing %0d has marker %h", tag, k, seq, s.words[index][63:56]));
      if (state == 1 && model.xing_bunch.exists(
              seq
          ) && s.words[index][11:0] != model.xing_bunch[seq])
        bcp_error($sformatf(
                  "%s: jet slice %0d claims bunch %0d, crossing %0d has bunch %0d",
                  tag,
                  k,
                  s.words[index][11:0],
                  seq,
                  model.xing_bunch[seq]
                  ));
      if (state == 0 && !all_zero)
        bcp_error($sformatf("%s: jet slice %0d of empty crossing %0d is not all zero", tag, k, seq
                  ));
      if (state == 1) jet_marker_slices++;
      if (state == 0) jet_empty_slices++;
      index += JetSliceWords;
    end

    // side slices follow the jet slices, each on the crossing of the result slice of its index
    for (int k = 0; k < side_slices; k++) begin
      longint seq = longint'(e.seq) - e.result_offset + k;
      int state = model.side_row_state(seq);
      bit all_zero = 1;
      if (index + SideSliceWords > s.words.size()) begin
        bcp_error($sformatf("%s: ends inside side slice %0d", tag, k));
        return;
      end
      for (int i = 0; i < SideSliceWords; i++) if (s.words[index+i] != 0) all_zero = 0;
      if (state == 1 && model.xing_bunch.exists(
              seq
          ) && s.words[index][11:0] != model.xing_bunch[seq])
        bcp_error($sformatf(
                  "%s: side slice %0d claims bunch %0d, crossing %0d has bunch %0d",
                  tag,
                  k,
                  s.words[index][11:0],
                  seq,
                  model.xing_bunch[seq]
                  ));
      if (state == 0 && !all_zero)
        bcp_error($sformatf(
                  "%s: side slice %0d of crossing %0d, which has no side row, is not all zero",
                  tag,
                  k,
                  seq
                  ));
      if (state == 1) side_written_slices++;
      if (state == 0) side_empty_slices++;
      if (state == 0 && model.side_dropped.exists(seq)) side_dropped_slices++;
      index += SideSliceWords;
    end
    if (index + 1 != s.words.size())
      bcp_error($sformatf(
                "%s: slices end at word %0d, trailer is word %0d", tag, index, s.words.size() - 1));
  endfunction

  // the header may leave only after every slice row of its event can be complete
  function void check_header_time(bcp_ro_seen_event s, bcp_ro_event e);
    longint unsigned earliest = 0;
    if (e.truncated) return;
    for (int k = 0; k < e.tower_slices; k++) begin
      longint seq = longint'(e.seq) - e.tower_offset + k;
      if (model.row_state(seq) == 1 && model.rows[seq].release_cycle + TowerRowDone > earliest)
        earliest = model.rows[seq].release_cycle + TowerRowDone;
    end
    for (int k = 0; k < e.strip_slices; k++) begin
      longint seq = longint'(e.seq) - e.tower_offset + k;
      if (model.row_state(seq) == 1 && model.rows[seq].release_cycle + TowerRowDone > earliest)
        earliest = model.rows[seq].release_cycle + TowerRowDone;
    end
    for (int k = 0; k < e.result_slices; k++) begin
      longint seq = longint'(e.seq) - e.result_offset + k;
      if (model.row_state(seq) == 1 && model.rows[seq].release_cycle + ResultRowDone > earliest)
        earliest = model.rows[seq].release_cycle + ResultRowDone;
    end
    for (int k = 0; k < e.jet_slices; k++) begin
      longint seq = longint'(e.seq) - e.result_offset + k;
      if (model.row_state(seq) == 1 && model.rows[seq].release_cycle + JetRowDone > earliest)
        earliest = model.rows[seq].release_cycle + JetRowDone;
    end
    for (int k = 0; k < e.side_slices; k++) begin
      longint seq = longint'(e.seq) - e.result_offset + k;
      if (model.side_row_state(seq) == 1 && model.side_rows[seq].written > earliest)
        earliest = model.side_rows[seq].written;
    end
    if (s.header_cycle < earliest)
      bcp_error($sformatf(
                "event %0d (crossing %0d): header left in cycle %0d, before its last slice row (cycle %0d)",
                e.event_number,
                e.seq,
                s.header_cycle,
                earliest
                ));
  endfunction

  function void compare_next();
    bcp_ro_seen_event s = seen.pop_front();
    bcp_ro_event e = model.expected.pop_front();
    int unsigned wrong = 0;
    int unsigned length;
    string tag;

    model.build(e);
    tag = $sformatf(
        "event %0d (crossing %0d, bunch %0d, offsets %0d/%0d, slices %0d/%0d/%0d/%0d/%0d%s)",
        e.event_number,
        e.seq,
        e.bunch,
        e.tower_offset,
        e.result_offset,
        e.tower_slices,
        e.strip_slices,
        e.result_slices,
        e.jet_slices,
        e.side_slices,
        e.truncated ? ", truncated" : ""
    );
    check_structure(s, e);
    check_header_time(s, e);
    if (s.words.size() != e.words.size())
      bcp_error($sformatf("%s: %0d words expected, %0d seen", tag, e.words.size(), s.words.size()));
    length = s.words.size() < e.words.size() ? s.words.size() : e.words.size();
    for (int i = 0; i < length; i++)
    if (s.words[i] != e.words[i]) begin
      wrong++;
      if (wrong <= MaxWordReports)
        bcp_error($sformatf("%s word %0d: expected %h, seen %h", tag, i, e.words[i], s.words[i]));
    end
    if (wrong > MaxWordReports) bcp_error($sformatf("%s: %0d words differ in all", tag, wrong));
    if (wrong != 0 || s.words.size() != e.words.size()) events_failed++;

    events_compared++;
    begin
      bcp_ro_log entry = new();
      entry.seen = s;
      entry.expected = e;
      log.push_back(entry);
    end
    if (s.words[0][42]) truncated_seen++;
    if (e.has_empty) empty_events++;
    cov_lost = 0;
    cov_truncated = e.truncated;
    cov_busy = e.busy_at_strobe;
    cov_empty = e.has_empty;
    cov_tower_slices = e.tower_slices;
    cov_result_slices = e.result_slices;
    cov_tower_offset = e.tower_offset;
    cov_result_offset = e.result_offset;
    ro_cg.sample();

    cov_jet_slices = e.truncated ? 0 : e.jet_slices;
    if (e.jet_slices == 0) cov_jet_truncation = JetTruncationNone;
    else if (e.short_by_jets) cov_jet_truncation = JetTruncationShortByJets;
    else cov_jet_truncation = JetTruncationWith;
    if (e.truncated && e.jet_slices > 0) truncated_with_jets++;
    if (e.truncated && e.short_by_jets) truncated_by_jets++;
    ro_jet_cg.sample();

    if (e.truncated && e.strip_slices > 0) truncated_with_strips++;
    if (e.truncated && e.strip_slices > 0 && e.short_by_strips) truncated_by_strips++;
    if (e.truncated && e.side_slices > 0) truncated_with_sides++;
    if (e.truncated && e.side_slices > 0 && e.short_by_sides) truncated_by_sides++;
    if (coverage != null) sample_strips(e);
  endfunction

  function void sample_strips(bcp_ro_event e);
    int unsigned truncation = 0;
    if (e.strip_slices > 0) truncation = e.short_by_strips ? 2 : 1;
    coverage.sample_ro_event(e.strip_slices, e.truncated, truncation);
    if (e.truncated) return;
    for (int k = 0; k < e.strip_slices; k++) begin
      longint seq = longint'(e.seq) - e.tower_offset + k;
      bit empty = model.row_state(seq) != 1;
      coverage.sample_ro_strip_slice(empty, empty ? 0 : model.enabled_groups(seq));
    end
  endfunction

  function int unsigned events_checked();
    return events_compared;
  endfunction

  function real utilization();
    return waiting_cycles == 0 ? 0.0 : real'(waiting_transfers) / waiting_cycles;
  endfunction

  function int unsigned total_truncated();
    return earlier_truncated + model.truncated;
  endfunction

  function int unsigned total_lost();
    return earlier_lost + model.lost;
  endfunction

  function int unsigned total_queued();
    return earlier_decided + model.decided - total_lost();
  endfunction

  function real truncated_fraction();
    return total_queued() == 0 ? 0.0 : real'(total_truncated()) / total_queued();
  endfunction

  // events still owed at the end of a test
  function void final_check();
    while (seen.size() > 0 && model.expected.size() > 0 && model.resolved(
        model.expected[0]
    ))
    compare_next();
    if (seen.size() > 0)
      bcp_error($sformatf("%0d events seen but not checked at the end", seen.size()));
    if (model.expected.size() > 0)
      bcp_error($sformatf(
                "%0d accepted events never left the port, first is event %0d",
                model.expected.size(),
                model.expected[0].event_number
                ));
    if (model.undecided.size() > 0)
      bcp_error($sformatf("%0d accepts not yet decided at the end", model.undecided.size()));
    if (model.side_slice_events > 0 && !model.side_port_seen)
      bcp_error($sformatf(
                "%0d events carry side slices, but the side port never showed a driven value",
                model.side_slice_events
                ));
  endfunction

  // a complete side frame from the side port, or the owed frames checked each cycle
  function void on_side_frame(bcp_word_t words[10], longint unsigned start);
    string problem = model.on_side_frame(words, start);
    if (problem != "") side_port_error(problem);
  endfunction

  function void side_port_error(string problem);
    side_port_errors++;
    if (side_port_errors <= 10) bcp_error($sformatf("side rows:%s", problem));
  endfunction

  function void report();
    flush_busy();
    $display("readout: %0d accepts, %0d events compared (%0d failed), %0d truncated, %0d lost",
             earlier_accepts + model.accepts, events_compared, events_failed, total_truncated(),
             total_lost());
    $display("readout: %0d events seen, %0d cut by reset, %0d with empty slices",
             monitor.events_seen, monitor.cut_events, empty_events);
    $display("readout: busy checked in %0d cycles, %0d wrong", busy_checked, busy_errors);
    $display(
        "readout: %0d jet slices with the frame marker, %0d empty; %0d truncated with jet slices, %0d of them short only by the jet entries",
        jet_marker_slices, jet_empty_slices, truncated_with_jets, truncated_by_jets);
    $display(
        "readout: %0d strip slices of written rows, %0d empty; %0d truncated with strip slices, %0d of them short only by the strip entries",
        strip_written_slices, strip_empty_slices, truncated_with_strips, truncated_by_strips);
    $display(
        "readout: %0d side slices of written side rows, %0d empty (%0d of dropped side releases); %0d truncated with side slices, %0d of them short only by the side entries",
        side_written_slices, side_empty_slices, side_dropped_slices, truncated_with_sides,
        truncated_by_sides);
    $display(
        "readout: %0d side frames taken as side rows, %0d matched no crossing, %0d missing, %0d side releases dropped",
        model.side_frames - model.side_frames_unmatched, model.side_frames_unmatched,
        model.side_frames_missing, model.side_drops);
    $display(
        "readout: busy across %0d BUSY_EVENTS writes, %0d ARMs, %0d CANCELs, %0d target crossings; ARM refused short %0d, accepted near the margin %0d",
        busy_events_changes, arm_changes, cancel_changes, target_changes, arm_refused_short,
        arm_accepted_near);
    $display(
        "readout: port utilization %0.4f (%0d transfers in %0d cycles with events waiting, tready high in %0d)",
        utilization(), waiting_transfers, waiting_cycles, waiting_ready_cycles);
    $display("readout: truncated fraction %0.6f (%0d of %0d queued events), busy in %0d cycles",
             truncated_fraction(), total_truncated(), total_queued(), busy_cycles);
  endfunction
endclass
