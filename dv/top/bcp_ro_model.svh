class bcp_ro_strip_settings extends bcp_ro_settings;
  int unsigned strip_slices;
  int unsigned side_slices;
  int unsigned side_delay;
endclass

// words 0 to 8 of a side frame seen on the side port, and the cycle its row is written
class bcp_side_row;
  int unsigned seq;
  bcp_word_t words[9];
  longint unsigned written;
endclass

class bcp_ro_event;
  int unsigned order;
  int unsigned seq;
  int unsigned bunch;
  int unsigned event_number;
  longint unsigned p0_cycle;
  longint unsigned decision_cycle;
  int unsigned tower_offset, result_offset, tower_slices, result_slices, jet_slices;
  int unsigned strip_slices;
  int unsigned side_slices;
  bit truncated;
  bit short_by_jets;
  bit short_by_strips;
  bit short_by_sides;
  bit lost_flag;
  bit busy_at_strobe;
  int unsigned tower_entries, result_entries;
  bit has_empty;
  bcp_word_t words[$];
endclass

class bcp_ro_model;
  localparam int unsigned TowerStoreDepth = 64;
  localparam int unsigned ResultStoreDepth = 256;
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned NumLinks = 12;
  localparam int unsigned SlotsPerLink = 48;
  localparam int unsigned JetSliceWords = 6;
  localparam int unsigned StripLinks = 10;
  localparam int unsigned GroupsPerLink = 16;
  localparam int unsigned SideSliceWords = 9;
  localparam int unsigned SideReleaseOffset = 39;
  localparam int unsigned SideWord0Delay = 16;

  // pipeline rows by sequence number
  bcp_released rows[longint];
  bit skipped[longint];
  longint highest_written;
  int unsigned xing_bunch[longint];
  // group-enable bits of the strip rows, group n of strip link j in bit 16j + n
  bit [159:0] strip_groups[longint];

  // readout settings of accepts, and the FINE_SLICES, SIDE_SLICES and SIDE_DELAY shadows
  bcp_ro_strip_settings active;
  bcp_ro_strip_settings next_settings;
  int unsigned strip_shadow;
  int unsigned side_shadow;
  int unsigned side_delay_shadow;

  // side schedule: the side delay each crossing carries, the cycle word 0 of its side frame is due
  // on the side port, and the crossings whose side release a SIDE_DELAY change dropped
  int unsigned xing_side_delay[longint];
  longint unsigned side_release[longint];
  int unsigned side_due_seq[$];
  longint unsigned side_due_cycle[$];
  bit side_dropped[longint];
  bcp_side_row side_rows[longint];
  longint highest_side_written;
  bit side_port_seen;
  int unsigned side_frames, side_frames_unmatched, side_frames_missing, side_drops;
  int unsigned side_slice_events;

  // the real-time model holds the commit state and the shadow settings
  bcp_rt_model rt;

  // derandomizer state
  bcp_ro_event undecided[$];
  bcp_ro_event queued[$];
  bcp_ro_event expected[$];
  int unsigned tower_free, result_free, queue_free;
  bit lost_since_event;
  int unsigned event_order;

  // counts since reset
  int unsigned accepts, decided, truncated, lost, freed;

  function new();
    active = new();
    reset();
  endfunction

  function void reset();
    rows.delete();
    skipped.delete();
    xing_bunch.delete();
    strip_groups.delete();
    highest_written = -1;
    xing_side_delay.delete();
    side_release.delete();
    side_due_seq.delete();
    side_due_cycle.delete();
    side_dropped.delete();
    side_rows.delete();
    highest_side_written = -1;
    active.tower_offset = 0;
    active.result_offset = 0;
    active.tower_slices = 1;
    active.result_slices = 1;
    active.jet_slices = 0;
    active.strip_slices = 0;
    active.side_slices = 0;
    active.side_delay = 0;
    strip_shadow = 0;
    side_shadow = 0;
    side_delay_shadow = 0;
    next_settings = null;
    undecided.delete();
    queued.delete();
    expected.delete();
    tower_free = TowerStoreDepth;
    result_free = ResultStoreDepth;
    queue_free = QueueDepth;
    lost_since_event = 0;
    accepts = 0;
    decided = 0;
    truncated = 0;
    lost = 0;
    freed = 0;
  endfunction

  function bcp_ro_strip_settings copy_settings(bcp_ro_strip_settings s);
    bcp_ro_strip_settings c = new();
    c.tower_offset  = s.tower_offset;
    c.result_offset = s.result_offset;
    c.tower_slices  = s.tower_slices;
    c.result_slices = s.result_slices;
    c.jet_slices    = s.jet_slices;
    c.strip_slices  = s.strip_slices;
    c.side_slices   = s.side_slices;
    c.side_delay    = s.side_delay;
    return c;
  endfunction

  function void set_settings(bcp_ro_strip_settings s);
    next_settings = copy_settings(s);
  endfunction

  // every local crossing, at its record cycle
  function void on_crossing(bcp_xing x);
    bcp_ro_event e;
    if (next_settings != null) begin
      active = next_settings;
      next_settings = null;
    end
    xing_bunch[x.seq] = x.bunch;
    xing_side_delay[x.seq] = active.side_delay;
    if (!x.accept) return;

    accepts++;
    e = new();
    e.seq = x.seq;
    e.bunch = x.bunch;
    e.event_number = x.event_number;
    e.p0_cycle = x.p0_cycle;
    e.decision_cycle = x.p0_cycle + 8;
    e.tower_offset = active.tower_offset;
    e.result_offset = active.result_offset;
    e.tower_slices = active.tower_slices;
    e.result_slices = active.result_slices;
    e.jet_slices = active.jet_slices;
    e.strip_slices = active.strip_slices;
    e.side_slices = active.side_slices;
    undecided.push_back(e);
  endfunction

  // the tables are those the crossing was processed with
  function void on_released(bcp_released r, bcp_tables tables);
    bit [159:0] groups = 0;
    for (int g = 0; g < StripLinks * GroupsPerLink; g++)
    groups[g] = tables.group_enable[g] && tables.strip_enable[g/GroupsPerLink];
    strip_groups[r.seq] = groups;
    rows[r.seq] = r;
    if (longint'(r.seq) > highest_written) highest_written = r.seq;
    plan_side_release(r);
  endfunction

  function int unsigned side_delay_of(longint seq);
    return xing_side_delay.exists(seq) ? xing_side_delay[seq] : active.side_delay;
  endfunction

  // S(B) = R(B) + 39 + SIDE_DELAY of B. An older crossing whose side release would come less than
  // ten cycles before this one's is dropped; with one SIDE_DELAY for all that never happens.
  function void plan_side_release(bcp_released r);
    longint unsigned side_cycle = r.release_cycle + SideReleaseOffset + side_delay_of(r.seq);
    int keep = side_due_seq.size();
    while (keep > 0 && side_due_cycle[keep-1] - SideWord0Delay + 10 > side_cycle) keep--;
    while (side_due_seq.size() > keep) begin
      int unsigned dropped = side_due_seq.pop_back();
      void'(side_due_cycle.pop_back());
      side_dropped[dropped] = 1;
      side_drops++;
    end
    side_release[r.seq] = side_cycle;
    side_due_seq.push_back(r.seq);
    side_due_cycle.push_back(side_cycle + SideWord0Delay);
  endfunction

  // a side frame whose word 0 left in cycle start; returns an error text, empty when it fits
  function string on_side_frame(bcp_word_t words[10], longint unsigned start);
    bcp_side_row row;
    string problem = "";
    side_frames++;
    while (side_due_seq.size() > 0 && side_due_cycle[0] < start) begin
      problem = {
        problem,
        $sformatf(
            " no side frame for crossing %0d, due in cycle %0d;", side_due_seq[0], side_due_cycle[0]
        )
      };
      side_frames_missing++;
      void'(side_due_seq.pop_front());
      void'(side_due_cycle.pop_front());
    end
    if (side_due_seq.size() == 0 || side_due_cycle[0] != start) begin
      side_frames_unmatched++;
      return {
        problem,
        $sformatf(" side frame of bunch %0d in cycle %0d is no crossing's", words[0][11:0], start)
      };
    end
    row = new();
    row.seq = side_due_seq.pop_front();
    void'(side_due_cycle.pop_front());
    for (int w = 0; w < SideSliceWords; w++) row.words[w] = words[w];
    row.written = start + 9;
    side_rows[row.seq] = row;
    if (longint'(row.seq) > highest_side_written) highest_side_written = row.seq;
    if (xing_bunch.exists(row.seq) && words[0][11:0] != xing_bunch[row.seq])
      problem = {
        problem,
        $sformatf(
            " side frame of crossing %0d carries bunch %0d, expected %0d",
            row.seq,
            words[0][11:0],
            xing_bunch[row.seq]
        )
      };
    return problem;
  endfunction

  // side frames that should have ended before cycle now
  function string side_overdue(longint unsigned now);
    string problem = "";
    while (side_port_seen && side_due_seq.size() > 0 && side_due_cycle[0] + 10 < now) begin
      problem = {
        problem,
        $sformatf(
            " no side frame for crossing %0d, due in cycle %0d;", side_due_seq[0], side_due_cycle[0]
        )
      };
      side_frames_missing++;
      void'(side_due_seq.pop_front());
      void'(side_due_cycle.pop_front());
    end
    return problem;
  endfunction

  // side slice sources: 1 row, 0 empty, -1 not known yet. A side row settles once it or a later
  // crossing's side row is written.
  function int side_row_state(longint seq);
    if (seq < 0) return 0;
    if (side_rows.exists(seq)) return 1;
    if (skipped.exists(seq) || side_dropped.exists(seq) || seq <= highest_side_written) return 0;
    return -1;
  endfunction

  function void on_skipped(int unsigned seq);
    skipped[seq] = 1;
  endfunction

  function bit busy_rule(int unsigned tower, int unsigned result, int unsigned queue,
                         int unsigned events, int unsigned nt, int unsigned ns);
    return tower < (events + 1) * nt || result < (events + 1) * ns || queue < events + 1;
  endfunction

  // decide every accept whose decision cycle has come; returns the decided events
  function void decide(longint unsigned cycle, ref bcp_ro_event done[$]);
    while (undecided.size() > 0 && undecided[0].decision_cycle <= cycle) begin
      bcp_ro_event e = undecided.pop_front();
      decided++;
      if (queue_free == 0) begin
        lost++;
        lost_since_event = 1;
        e.order = ~0;
        done.push_back(e);
        continue;
      end
      e.order = event_order++;
      e.lost_flag = lost_since_event;
      lost_since_event = 0;
      queue_free--;
      if (tower_free < e.tower_slices + e.strip_slices ||
          result_free < e.result_slices + e.jet_slices + e.side_slices) begin
        e.truncated = 1;
        e.short_by_jets = tower_free >= e.tower_slices + e.strip_slices &&
            result_free >= e.result_slices + e.side_slices;
        e.short_by_strips = tower_free >= e.tower_slices &&
            result_free >= e.result_slices + e.jet_slices + e.side_slices;
        e.short_by_sides = tower_free >= e.tower_slices + e.strip_slices &&
            result_free >= e.result_slices + e.jet_slices;
        truncated++;
      end else begin
        e.tower_entries  = e.tower_slices + e.strip_slices;
        e.result_entries = e.result_slices + e.jet_slices + e.side_slices;
        tower_free -= e.tower_entries;
        result_free -= e.result_entries;
      end
      if (!e.truncated && e.side_slices > 0) side_slice_events++;
      queued.push_back(e);
      expected.push_back(e);
      done.push_back(e);
    end
  endfunction

  // the trailer of the oldest queued event left the port; returns 0 if nothing was queued
  function bit on_trailer(longint unsigned cycle);
    bcp_ro_event e;
    if (queued.size() == 0) return 0;
    e = queued.pop_front();
    tower_free += e.tower_entries;
    result_free += e.result_entries;
    queue_free++;
    freed++;
    return 1;
  endfunction

  // slice sources: 1 row, 0 empty, -1 not known yet
  function int row_state(longint seq);
    if (seq < 0) return 0;
    if (rows.exists(seq)) return 1;
    if (skipped.exists(seq) || seq <= highest_written) return 0;
    return -1;
  endfunction

  function bit resolved(bcp_ro_event e);
    if (e.truncated) return 1;
    for (int k = 0; k < e.tower_slices; k++)
    if (row_state(longint'(e.seq) - e.tower_offset + k) < 0) return 0;
    for (int k = 0; k < e.strip_slices; k++)
    if (row_state(longint'(e.seq) - e.tower_offset + k) < 0) return 0;
    for (int k = 0; k < e.result_slices; k++)
    if (row_state(longint'(e.seq) - e.result_offset + k) < 0) return 0;
    for (int k = 0; k < e.jet_slices; k++)
    if (row_state(longint'(e.seq) - e.result_offset + k) < 0) return 0;
    for (int k = 0; k < e.side_slices; k++)
    if (side_row_state(longint'(e.seq) - e.result_offset + k) < 0) return 0;
    return 1;
  endfunction

  function void pack_tower_slice(longint seq, ref bcp_word_t words[$], ref bit empty);
    bcp_word_t head = 0;
    bcp_word_t status_words[4];
    bcp_word_t packed_word = 0;
    int fill = 0;
    int count = 0;
    bcp_released r;

    head[63:56] = 8'hC5;
    foreach (status_words[i]) status_words[i] = 0;
    if (row_state(seq) != 1) begin
      empty = 1;
      head[20] = 1;
      words.push_back(head);
      foreach (status_words[i]) words.push_back(status_words[i]);
      return;
    end

    r = rows[seq];
    head[11:0] = r.bunch[11:0];
    head[19:12] = r.map_version;
    for (int link = 0; link < NumLinks; link++) begin
      bit [19:0] field = {r.status[link], r.frame[link][0][11:0]};
      status_words[link/3][20*(link%3)+:20] = field;
    end

    // towers of enabled slots, six to a word
    for (int link = 0; link < NumLinks; link++)
    for (int slot = 0; slot < SlotsPerLink; slot++)
    if (r.enable[link][slot]) begin
      packed_word[10*fill+:10] = r.frame[link][1+slot/6][10*(slot%6)+:10];
      fill++;
      if (fill == 6) begin
        words.push_back(packed_word);
        packed_word = 0;
        fill = 0;
        count++;
      end
    end
    if (fill != 0) begin
      words.push_back(packed_word);
      count++;
    end

    head[38:32] = count;
    for (int i = 3; i >= 0; i--) words.push_front(status_words[i]);
    words.push_front(head);
  endfunction

  function void pack_strip_slice(longint seq, ref bcp_word_t words[$], ref bit empty);
    bcp_word_t head = 0;
    bcp_word_t status_words[4];
    bcp_word_t packed_word = 0;
    int fill = 0;
    int count = 0;
    bcp_released r;

    head[63:56] = 8'hF5;
    foreach (status_words[i]) status_words[i] = 0;
    if (row_state(seq) != 1) begin
      empty = 1;
      head[20] = 1;
      words.push_back(head);
      foreach (status_words[i]) words.push_back(status_words[i]);
      return;
    end

    r = rows[seq];
    head[11:0] = r.bunch[11:0];
    head[19:12] = r.map_version;
    for (int link = 0; link < StripLinks; link++) begin
      bit [19:0] field = {r.strip_status[link], r.strip_frame[link][0][11:0]};
      status_words[link/3][20*(link%3)+:20] = field;
    end

    // groups of the row's enable bits, two to a word
    for (int g = 0; g < StripLinks * GroupsPerLink; g++)
    if (strip_groups[seq][g]) begin
      int link = g / GroupsPerLink;
      int n = g % GroupsPerLink;
      packed_word[32*fill+:32] = r.strip_frame[link][1+n/2][32*(n%2)+:32];
      fill++;
      if (fill == 2) begin
        words.push_back(packed_word);
        packed_word = 0;
        fill = 0;
        count++;
      end
    end
    if (fill != 0) begin
      words.push_back(packed_word);
      count++;
    end

    head[38:32] = count;
    for (int i = 3; i >= 0; i--) words.push_front(status_words[i]);
    words.push_front(head);
  endfunction

  // enabled groups of a written strip row
  function int unsigned enabled_groups(longint seq);
    if (row_state(seq) != 1 || !strip_groups.exists(seq)) return 0;
    return $countones(strip_groups[seq]);
  endfunction

  // expected words of an event, built once every slice row is known
  function void build(bcp_ro_event e);
    bcp_word_t head = 0;
    bcp_word_t tail = 0;
    bit empty = 0;

    e.words.delete();
    if (!e.truncated) begin
      for (int k = 0; k < e.tower_slices; k++) begin
        bcp_word_t slice[$];
        pack_tower_slice(longint'(e.seq) - e.tower_offset + k, slice, empty);
        foreach (slice[i]) e.words.push_back(slice[i]);
      end
      for (int k = 0; k < e.strip_slices; k++) begin
        bcp_word_t slice[$];
        pack_strip_slice(longint'(e.seq) - e.tower_offset + k, slice, empty);
        foreach (slice[i]) e.words.push_back(slice[i]);
      end
      for (int k = 0; k < e.result_slices; k++) begin
        longint seq = longint'(e.seq) - e.result_offset + k;
        if (row_state(seq) == 1) begin
          foreach (rows[seq].result[i]) e.words.push_back(rows[seq].result[i]);
        end else begin
          empty = 1;
          repeat (10) e.words.push_back(0);
        end
      end
      for (int k = 0; k < e.jet_slices; k++) begin
        longint seq = longint'(e.seq) - e.result_offset + k;
        if (row_state(seq) == 1) begin
          for (int i = 0; i < JetSliceWords; i++) e.words.push_back(rows[seq].jet[i]);
        end else begin
          empty = 1;
          repeat (JetSliceWords) e.words.push_back(0);
        end
      end
      for (int k = 0; k < e.side_slices; k++) begin
        longint seq = longint'(e.seq) - e.result_offset + k;
        if (side_row_state(seq) == 1) begin
          foreach (side_rows[seq].words[i]) e.words.push_back(side_rows[seq].words[i]);
        end else begin
          empty = 1;
          repeat (SideSliceWords) e.words.push_back(0);
        end
      end
    end
    e.has_empty = empty;

    head[23:0] = e.event_number[23:0];
    head[35:24] = e.bunch[11:0];
    head[38:36] = e.truncated ? 0 : e.tower_slices;
    head[41:39] = e.truncated ? 0 : e.result_slices;
    head[42] = e.truncated;
    head[43] = e.lost_flag;
    head[44] = empty;
    head[47:45] = e.truncated ? 0 : e.jet_slices;
    head[50:48] = e.truncated ? 0 : e.strip_slices;
    head[53:51] = e.truncated ? 0 : e.side_slices;
    head[63:56] = 8'hB1;
    e.words.push_front(head);

    tail[15:0]  = e.words.size() + 1;
    tail[39:16] = e.event_number[23:0];
    tail[63:56] = 8'hE0;
    e.words.push_back(tail);
  endfunction
endclass
