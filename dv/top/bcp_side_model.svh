localparam int BCP_SIDE_INPUTS = 2;
localparam int BCP_FIRST_SIDE_LINK = 22;
localparam int unsigned BCP_SIDE_AFTER_RELEASE = 39;
localparam int unsigned BCP_SIDE_WORD0_AFTER_SIDE_RELEASE = 16;
localparam int unsigned BCP_SIDE_LANE_WORDS = 64 + 24;

class bcp_side_tables;
  bit [1:0] enable;
  int unsigned delay;
  bit [7:0] chip_id;

  function bcp_side_tables copy();
    bcp_side_tables t = new();
    t.enable  = enable;
    t.delay   = delay;
    t.chip_id = chip_id;
    return t;
  endfunction
endclass

// a released crossing on its way to its side release
class bcp_side_item;
  int unsigned seq;
  int unsigned bunch;
  longint unsigned p0_cycle;
  longint unsigned release_cycle;
  longint unsigned side_release;
  int unsigned latency;
  bcp_side_tables tables;
  bit token;
  bit have_list;
  bcp_word_t result[10];
  bcp_word_t own[$];
  bcp_rx_frame head[BCP_SIDE_INPUTS];
  bit [7:0] status[BCP_SIDE_INPUTS];
endclass

class bcp_side_expected;
  int unsigned seq;
  int unsigned bunch;
  bcp_word_t words[10];
  longint unsigned word0_cycle;
  longint unsigned side_release;
  bit [7:0] status[BCP_SIDE_INPUTS];
  bit used[BCP_SIDE_INPUTS];
  // which input filled each word, and which rule ranked it below the word before (0 key, 1 chip
  // ID, 2 group, 3 input, 4 position)
  int source[8];
  int rule[8];
  bit overflow_source[4];
  bit token;
endclass

class bcp_side_candidate;
  bcp_word_t word;
  int unsigned key;
  int unsigned chip;
  int unsigned group;
  int source;
  int position;
endclass

class bcp_side_model;
  bcp_side_tables shadow, active;
  bcp_link_state lanes[BCP_SIDE_INPUTS];
  bit lane_in[BCP_SIDE_INPUTS];
  bcp_side_item waiting[$];
  bcp_side_item releasing[$];
  bcp_side_item own_log[$];
  bcp_side_expected expected_q[$];
  bcp_side_expected sent_q[$];
  int unsigned sent_count, dropped_count, released_count;
  int unsigned dropped_seq[$];
  bit trace;

  // schedule
  longint unsigned last_side_release;
  int unsigned last_side_latency;
  bit side_released_once;
  int unsigned last_release_delay;
  // every flush pending on the side schedule, its cycle F and its cycle Fs, oldest first
  longint unsigned flush_f[$];
  longint unsigned side_flush_cycle[$];
  longint unsigned current_cycle;
  bit drop_due;
  longint unsigned drop_cycle;
  bcp_side_item drop_token;
  bit [7:0] last_map_version;
  bit delay_commit;
  longint unsigned delay_commit_done;

  // bcr inside the orbit
  bit bcr_resync_due;
  longint unsigned bcr_p0;
  longint unsigned bcr_resync_cycle;
  int unsigned bcr_delay;
  int unsigned bcr_resyncs;

  // SIDE_STATUS as the register shows it, and the last cycle any field moved
  bit [31:0] status_value;
  bit status_update_due;
  longint unsigned status_update_cycle;
  bcp_side_tables status_tables;
  longint unsigned status_changed;

  // start-of-frame words at the port, for timing checks
  longint unsigned sof_cycle[BCP_SIDE_INPUTS][$];
  int unsigned sof_bunch[BCP_SIDE_INPUTS][$];

  // errors of enabled inputs since the last clear
  bit rx_error[BCP_SIDE_INPUTS];
  bit lane_error[BCP_SIDE_INPUTS];
  int unsigned error_counts[BCP_SIDE_INPUTS][8];

  function new();
    reset();
  endfunction

  function void reset();
    shadow = new();
    active = new();
    status_tables = new();
    foreach (lanes[k]) begin
      lanes[k] = new();
      lanes[k].probation = 2;
      lane_in[k] = 0;
      rx_error[k] = 0;
      lane_error[k] = 0;
      for (int e = 0; e < 8; e++) error_counts[k][e] = 0;
    end
    waiting.delete();
    releasing.delete();
    own_log.delete();
    foreach (sof_cycle[k]) begin
      sof_cycle[k].delete();
      sof_bunch[k].delete();
    end
    expected_q.delete();
    side_released_once = 0;
    last_release_delay = 0;
    flush_f.delete();
    side_flush_cycle.delete();
    drop_due = 0;
    last_map_version = 0;
    delay_commit = 0;
    bcr_resync_due = 0;
    status_value = 32'h0000000C;
    status_update_due = 0;
    status_changed = 0;
  endfunction

  // receivers of links 22 and 23

  // a receiver error counts while the lane keeps words, from S(x) - 1 of the enabling token x to
  // S(x) - 1 of the disabling one; lane errors happen only then
  function bit keeps_words(int k);
    foreach (waiting[i])
    if (waiting[i].side_release <= current_cycle + 1) return waiting[i].tables.enable[k];
    return lane_in[k];
  endfunction

  function void lane_error_seen(int k, int kind);
    error_counts[k][kind]++;
    if (kind >= 3) lane_error[k] = 1;
    else if (keeps_words(k)) rx_error[k] = 1;
  endfunction

  function void trim_out(int k, longint unsigned earliest);
    bcp_rx_frame keep[$];
    foreach (lanes[k].buffer[i])
    if (lanes[k].buffer[i].arrival[0] >= earliest) keep.push_back(lanes[k].buffer[i]);
    lanes[k].buffer = keep;
  endfunction

  // words presented before cycle now - 2 go, from the first word 0 after them on everything stays
  function void empty_lane(int k, longint unsigned now, bit count_restart = 1);
    bcp_rx_frame keep[$];
    foreach (lanes[k].buffer[i])
    if (lanes[k].buffer[i].arrival[0] + 2 >= now) keep.push_back(lanes[k].buffer[i]);
    lanes[k].buffer = keep;
    if (count_restart) lanes[k].restart = 1;
  endfunction

  function bit cut_release(int k, longint unsigned now);
    bit cut = 0;
    foreach (releasing[r])
    if (releasing[r].head[k] != null)
      for (int w = 0; w < 10; w++)
      if (releasing[r].side_release + w >= now) begin
        releasing[r].head[k].arrival[w] = BCP_NEVER;
        cut = 1;
      end
    return cut;
  endfunction

  function void lose_lock(int k, longint unsigned now, bit counted);
    bcp_link_state ls = lanes[k];
    if (trace) $display("side model: input %0d loses lock at cycle %0d", k, now);
    if (counted) begin
      if (ls.lock_losses < 16'hFFFF) ls.lock_losses++;
      lane_error_seen(k, 2);
    end
    if (ls.current != null && !ls.current.complete && lane_in[k]) begin
      if (ls.aborts < 16'hFFFF) ls.aborts++;
      lane_error_seen(k, 6);
    end
    ls.locked = 0;
    ls.current = null;
    ls.empty_due = 1;
    ls.empty_cycle = now + 3;
  endfunction

  function void finish_frame(int k);
    bcp_link_state ls = lanes[k];
    bcp_rx_frame   f = ls.current;
    int unsigned   header = f.words[0][11:0];
    f.complete = 1;
    f.crc_ok   = bcp_crc9(f.words) == f.words[9][31:0];
    if (!f.crc_ok) begin
      if (ls.crc_errors < 16'hFFFF) ls.crc_errors++;
      lane_error_seen(k, 0);
      f.bcn_ok = header == f.tag;
      if (ls.expected_valid) ls.expected = bcp_bunch_add(ls.expected, 1);
      ls.mismatch_run = 0;
    end else if (!ls.expected_valid) begin
      ls.expected_valid = 1;
      ls.expected = bcp_bunch_add(header, 1);
      ls.mismatch_run = 0;
      f.bcn_ok = header == f.tag;
    end else if (header == ls.expected) begin
      f.bcn_ok = 1;
      ls.mismatch_run = 0;
      ls.expected = bcp_bunch_add(ls.expected, 1);
    end else begin
      f.bcn_ok = 0;
      if (ls.bcn_errors < 16'hFFFF) ls.bcn_errors++;
      lane_error_seen(k, 1);
      ls.mismatch_run++;
      if (ls.mismatch_run == 2) begin
        ls.mismatch_run = 0;
        ls.expected = bcp_bunch_add(header, 1);
      end else ls.expected = bcp_bunch_add(ls.expected, 1);
    end
    ls.current = null;
  endfunction

  function void start_frame(int k, bcp_word_t data, longint unsigned now);
    bcp_link_state ls = lanes[k];
    bcp_rx_frame   f = new();
    f.tag = ls.expected_valid ? ls.expected : data[11:0];
    foreach (f.arrival[w]) f.arrival[w] = BCP_NEVER;
    f.words[0] = data;
    f.arrival[0] = now;
    f.count = 1;
    ls.current = f;
    ls.position = 1;
    ls.buffer.push_back(f);
  endfunction

  function void receive(int k, bcp_word_t data, bit sof, longint unsigned now);
    bcp_link_state ls = lanes[k];
    if (!ls.locked) begin
      if (sof) begin
        if (ls.hunt_sof && ls.hunt_count == 10) begin
          ls.locked = 1;
          ls.expected_valid = 0;
          ls.mismatch_run = 0;
          start_frame(k, data, now);
        end else begin
          ls.hunt_sof   = 1;
          ls.hunt_count = 1;
        end
      end else if (ls.hunt_sof) ls.hunt_count++;
      return;
    end
    if (ls.position == 0) begin
      if (!sof) begin
        lose_lock(k, now, 1);
        ls.hunt_sof = 0;
      end else start_frame(k, data, now);
      return;
    end
    if (sof) begin
      lose_lock(k, now, 1);
      ls.hunt_sof   = 1;
      ls.hunt_count = 1;
      return;
    end
    ls.current.words[ls.position]   = data;
    ls.current.arrival[ls.position] = now;
    ls.current.count++;
    ls.position++;
    if (ls.position == 10) begin
      finish_frame(k);
      ls.position = 0;
    end
  endfunction

  // LINK_RESYNC bit 22 + k, from the word presented in cycle now on
  function void link_resync(int k, longint unsigned now);
    if (lanes[k].locked) lose_lock(k, now, 0);
    lanes[k].hunt_sof = 0;
    lanes[k].expected_valid = 0;
  endfunction

  function int occupancy(int k, longint unsigned now);
    int words = 0;
    foreach (lanes[k].buffer[i])
    foreach (lanes[k].buffer[i].arrival[w]) if (lanes[k].buffer[i].arrival[w] + 2 <= now) words++;
    foreach (releasing[r])
    if (releasing[r].head[k] != null)
      for (int w = 0; w < 10; w++)
      if (releasing[r].side_release + w >= now && releasing[r].head[k].arrival[w] + 2 <= now)
        words++;
    return words;
  endfunction

  // tables and schedule

  // the crossing whose release starts in cycle now; the token is the first release after a commit
  function void on_release_start(bcp_xing x, longint unsigned now, bit [7:0] map_version);
    bcp_side_item item = new();
    bit token = map_version != last_map_version;
    last_map_version = map_version;
    item.seq = x.seq;
    item.bunch = x.bunch;
    item.p0_cycle = x.p0_cycle;
    item.release_cycle = now;
    item.latency = now - x.p0_cycle;
    item.token = token;
    if (token) begin
      delay_commit = shadow.delay != active.delay;
      active = shadow.copy();
      status_update_due = 1;
      status_update_cycle = now + 3;
      status_tables = active.copy();
      if (delay_commit) begin
        drop_due   = 1;
        drop_cycle = now + 2;
        drop_token = item;
      end
    end
    item.tables = active.copy();
    item.side_release = now + BCP_SIDE_AFTER_RELEASE + item.tables.delay;
    if (token && delay_commit) delay_commit_done = item.side_release + 25;
    // a lowered delay whose token is released from F on, but side released before Fs, moves the
    // flush to S(T)
    if (token && item.tables.delay < last_release_delay)
      foreach (side_flush_cycle[i])
      if (now >= flush_f[i] && item.side_release < side_flush_cycle[i]) begin
        side_flush_cycle[i] = item.side_release;
        if (trace)
          $display("side model: side lanes emptied at S(T) = %0d instead", item.side_release);
      end
    last_release_delay = item.tables.delay;
    waiting.push_back(item);
    released_count++;
  endfunction

  // the chip's own list of a crossing, from its result frame
  function void on_released(bcp_released r, bcp_tables t);
    bit [15:0] tau_sets = 0;
    for (int s = 8; s < 16; s++) tau_sets[s] = t.tau_mode[s];
    foreach (waiting[i])
    if (waiting[i].seq == r.seq && !waiting[i].have_list) begin
      bcp_side_item item = waiting[i];
      item.result = r.result;
      item.have_list = 1;
      for (int w = 1; w <= 8; w++)
      if (r.result[w][0]) begin
        bcp_word_t word = r.result[w];
        word[61:48] = 0;
        word[55:48] = item.tables.chip_id;
        word[56] = (word[23:8] & tau_sets) != 0;
        item.own.push_back(word);
      end
      own_log.push_back(item);
      if (own_log.size() > 80) void'(own_log.pop_front());
      return;
    end
    bcp_error($sformatf("side model: result of seq %0d without its release", r.seq));
  endfunction

  function longint unsigned sof_cycle_of(int k, int unsigned bunch);
    for (int i = sof_bunch[k].size() - 1; i >= 0; i--)
    if (sof_bunch[k][i] == bunch) return sof_cycle[k][i];
    return BCP_NEVER;
  endfunction

  // the own list alone, as a side frame with both inputs off would carry it
  function bit own_frame(int unsigned bunch, output bcp_word_t words[10]);
    for (int i = own_log.size() - 1; i >= 0; i--)
    if (own_log[i].bunch == bunch) begin
      bcp_side_item item = own_log[i];
      foreach (words[w]) words[w] = 0;
      words[0][11:0] = bunch;
      words[0][12] = item.result[9][32];
      words[0][13] = item.result[9][54:33] != 0;
      words[0][63:16] = item.result[0][59:12];
      foreach (item.own[n]) words[1+n] = item.own[n];
      return 1;
    end
    return 0;
  endfunction

  // flush cycle F of a latency change or timing resync
  function void on_flush(longint unsigned f);
    flush_f.push_back(f);
    side_flush_cycle.push_back(f + BCP_SIDE_AFTER_RELEASE + last_release_delay);
    if (trace)
      $display("side model: flush at %0d, side lanes emptied at %0d", f, side_flush_cycle[$]);
  endfunction

  // crossings released before the token keep their side release only ten cycles before the token's
  function void apply_drops();
    bcp_side_item keep[$];
    drop_due = 0;
    foreach (waiting[i]) begin
      bcp_side_item item = waiting[i];
      if (item.seq != drop_token.seq && item.release_cycle < drop_token.release_cycle &&
          item.side_release + 10 > drop_token.side_release) begin
        dropped_count++;
        dropped_seq.push_back(item.seq);
        if (dropped_seq.size() > 128) void'(dropped_seq.pop_front());
        if (trace) $display("side model: seq %0d dropped by the SIDE_DELAY change", item.seq);
      end else keep.push_back(item);
    end
    waiting = keep;
  endfunction

  function void bcr_resync(longint unsigned p0);
    bcr_resync_due = 1;
    bcr_p0 = p0;
  endfunction

  // both inputs resync in the first cycle P0(n) + d, d of 6 or more, with d >= As - 22
  function void bcr_resync_step(longint unsigned now, int unsigned latency);
    int unsigned d = now - bcr_p0;
    int unsigned as_latency;
    if (side_released_once && last_side_release + 1 == now) as_latency = last_side_latency;
    else if (waiting.size() > 0) as_latency = waiting[0].side_release - waiting[0].p0_cycle;
    else as_latency = latency + BCP_SIDE_AFTER_RELEASE + active.delay;
    if (d < 6 || d + 22 < as_latency) return;
    bcr_resync_due = 0;
    bcr_resync_cycle = now;
    bcr_delay = d;
    bcr_resyncs++;
    if (trace)
      $display("side model: bcr at %0d, side inputs resync in cycle %0d (Ds %0d)", bcr_p0, now, d);
    for (int k = 0; k < BCP_SIDE_INPUTS; k++) link_resync(k, now);
  endfunction

  function void start_side_release(bcp_side_item item, longint unsigned now);
    if (side_released_once && now < last_side_release + 10)
      bcp_error($sformatf("side model: side releases in cycles %0d and %0d", last_side_release, now
                ));
    for (int k = 0; k < BCP_SIDE_INPUTS; k++) begin
      bcp_link_state ls = lanes[k];
      bcp_rx_frame head = null;
      bit [7:0] status = 0;
      bit enabled = item.tables.enable[k];
      if (!enabled) begin
        if (lane_in[k]) ls.buffer.delete();
        lane_in[k] = 0;
        ls.restart = 0;
        ls.overflow_due = 0;
        trim_out(k, now - 1);
        item.status[k] = 0;
        continue;
      end
      if (!lane_in[k]) begin
        lane_in[k] = 1;
        ls.restart = 0;
        trim_out(k, now - 1);
        item.status[k] = 8'h50;
        continue;
      end
      if (ls.buffer.size() > 0 && ls.buffer[0].arrival[0] + 3 <= now) head = ls.buffer[0];
      if (ls.restart) status[6] = 1;
      ls.restart = 0;
      if (head == null) status[4] = 1;
      else begin
        int unsigned d = (head.tag + 3564 - item.bunch) % 3564;
        if (d == 0) begin
          status[0] = 1;
          item.head[k] = head;
          void'(ls.buffer.pop_front());
        end else if (d <= 1781) begin
          status[4] = 1;
          if (ls.tag_errors < 16'hFFFF) ls.tag_errors++;
          lane_error_seen(k, 3);
        end else begin
          status[5] = 1;
          status[6] = 1;
          if (ls.tag_errors < 16'hFFFF) ls.tag_errors++;
          lane_error_seen(k, 3);
          empty_lane(k, now, 0);
        end
      end
      item.status[k] = status;
    end
    releasing.push_back(item);
    last_side_release  = now;
    last_side_latency  = item.side_release - item.p0_cycle;
    side_released_once = 1;
  endfunction

  static function int unsigned object_key(bcp_word_t word);
    return word[56] ? word[47:36] : word[35:24];
  endfunction

  static function int unsigned object_group(bcp_word_t word);
    return word[4:1] / 2 + 8 * (word[7:5] / 2);
  endfunction

  // 0 to 4: the rule of the side order that puts a before b, 5 when they tie on every rule
  static function int deciding_rule(bcp_side_candidate a, bcp_side_candidate b);
    if (a.key != b.key) return 0;
    if (a.chip != b.chip) return 1;
    if (a.group != b.group) return 2;
    if (a.source != b.source) return 3;
    if (a.position != b.position) return 4;
    return 5;
  endfunction

  static function bit ranks_before(bcp_side_candidate a, bcp_side_candidate b);
    case (deciding_rule(
        a, b
    ))
      0: return a.key > b.key;
      1: return a.chip < b.chip;
      2: return a.group < b.group;
      3: return a.source < b.source;
      4: return a.position < b.position;
      default: return 0;
    endcase
  endfunction

  function bcp_side_candidate candidate(bcp_word_t word, int source, int position);
    bcp_side_candidate c = new();
    c.word = word;
    c.key = object_key(word);
    c.chip = word[55:48];
    c.group = object_group(word);
    c.source = source;
    c.position = position;
    return c;
  endfunction

  // lanes read out, probation, then the merge of the used lists
  function void finish_side_release(bcp_side_item item);
    bcp_side_expected e = new();
    bcp_side_candidate all[$];
    bcp_word_t lists[BCP_SIDE_INPUTS][10];
    bit used[BCP_SIDE_INPUTS];
    bit [2:0] mult[16];
    bit overflow, tree_error;
    int valid_objects = 0;
    e.seq = item.seq;
    e.bunch = item.bunch;
    e.side_release = item.side_release;
    e.word0_cycle = item.side_release + BCP_SIDE_WORD0_AFTER_SIDE_RELEASE;
    e.token = item.token;
    for (int k = 0; k < BCP_SIDE_INPUTS; k++) begin
      bcp_link_state ls = lanes[k];
      bcp_rx_frame f = item.head[k];
      bit [7:0] status = item.status[k];
      bit clean = 0;
      used[k] = 0;
      foreach (lists[k][w]) lists[k][w] = 0;
      if (!item.tables.enable[k]) begin
        ls.probation = 2;
        e.status[k]  = 0;
        continue;
      end
      if (f != null) begin
        int under = 10;
        for (int w = 0; w < 10; w++)
        if (f.arrival[w] == BCP_NEVER || f.arrival[w] + 3 > item.side_release + w) begin
          under = w;
          break;
        end
        for (int w = 0; w < under; w++) lists[k][w] = f.words[w];
        if (under < 10) begin
          status[3] = 1;
          status[6] = 1;
          if (ls.underflows < 16'hFFFF) ls.underflows++;
          lane_error_seen(k, 4);
          empty_lane(k, item.side_release + under, 0);
        end else begin
          status[1] = f.crc_ok;
          status[2] = f.bcn_ok;
          clean = f.crc_ok && f.bcn_ok;
        end
      end
      if (status[6]) ls.probation = 2;
      if (clean && ls.probation == 0) used[k] = 1;
      else begin
        status[7] = 1;
        if (clean) ls.probation--;
      end
      e.status[k] = status;
      e.used[k]   = used[k];
      if (trace && status != 8'h07)
        $display(
            "side model: bunch %0d (S %0d) input %0d status %08b probation %0d",
            item.bunch,
            item.side_release,
            k,
            status,
            ls.probation
        );
    end

    foreach (item.own[n]) all.push_back(candidate(item.own[n], 0, n + 1));
    for (int k = 0; k < BCP_SIDE_INPUTS; k++)
    if (used[k])
      for (int w = 1; w <= 8; w++)
      if (lists[k][w][0]) all.push_back(candidate(lists[k][w], k + 1, w));
    valid_objects = all.size();
    for (int a = 1; a < all.size(); a++) begin
      bcp_side_candidate c = all[a];
      int b = a - 1;
      while (b >= 0 && ranks_before(
          c, all[b]
      )) begin
        all[b+1] = all[b];
        b--;
      end
      all[b+1] = c;
    end

    for (int s = 0; s < 16; s++) begin
      int unsigned sum = item.result[0][12+3*s+:3];
      for (int k = 0; k < BCP_SIDE_INPUTS; k++) if (used[k]) sum += lists[k][0][16+3*s+:3];
      mult[s] = sum > 7 ? 7 : sum;
    end
    e.overflow_source[0] = item.result[9][32];
    for (int k = 0; k < BCP_SIDE_INPUTS; k++) e.overflow_source[1+k] = used[k] && lists[k][0][12];
    e.overflow_source[3] = valid_objects > 8;
    overflow = e.overflow_source[0] || e.overflow_source[1] || e.overflow_source[2] || e.overflow_source[3];
    tree_error = item.result[9][54:33] != 0;
    for (int k = 0; k < BCP_SIDE_INPUTS; k++) begin
      if (item.tables.enable[k] && !used[k]) tree_error = 1;
      if (used[k] && lists[k][0][13]) tree_error = 1;
    end

    foreach (e.words[w]) e.words[w] = 0;
    e.words[0][11:0] = item.bunch;
    e.words[0][12]   = overflow;
    e.words[0][13]   = tree_error;
    e.words[0][14]   = item.tables.enable[0] && !used[0];
    e.words[0][15]   = item.tables.enable[1] && !used[1];
    for (int s = 0; s < 16; s++) e.words[0][16+3*s+:3] = mult[s];
    for (int n = 0; n < 8; n++) begin
      e.source[n] = -1;
      e.rule[n]   = -1;
      if (n >= all.size()) continue;
      e.words[1+n] = all[n].word;
      e.source[n]  = all[n].source;
      if (n > 0) e.rule[n] = deciding_rule(all[n-1], all[n]);
    end
    e.words[9][31:0] = bcp_crc9(e.words);
    expected_q.push_back(e);
    sent_q.push_back(e);
    if (sent_q.size() > 300) void'(sent_q.pop_front());
    sent_count++;
  endfunction

  // one cycle: side words in, lane emptyings, side releases and their readout
  function void step(longint unsigned now, bcp_word_t data[BCP_SIDE_INPUTS], bit [1:0] valid,
                     bit [1:0] sof, int unsigned latency);
    current_cycle = now;
    if (bcr_resync_due) bcr_resync_step(now, latency);
    if (drop_due && now >= drop_cycle) apply_drops();
    for (int k = 0; k < BCP_SIDE_INPUTS; k++)
    if (valid[k]) begin
      receive(k, data[k], sof[k], now);
      if (sof[k]) begin
        sof_cycle[k].push_back(now);
        sof_bunch[k].push_back(data[k][11:0]);
        if (sof_cycle[k].size() > 100) begin
          void'(sof_cycle[k].pop_front());
          void'(sof_bunch[k].pop_front());
        end
      end
    end

    begin
      bit flush = 0;
      for (int i = side_flush_cycle.size() - 1; i >= 0; i--)
      if (side_flush_cycle[i] <= now) begin
        flush |= side_flush_cycle[i] == now;
        side_flush_cycle.delete(i);
        flush_f.delete(i);
      end
      if (flush) for (int k = 0; k < BCP_SIDE_INPUTS; k++) empty_lane(k, now);
    end

    for (int k = 0; k < BCP_SIDE_INPUTS; k++)
    if (!lane_in[k]) lanes[k].overflow_due = 0;
    else if (lanes[k].overflow_due && now >= lanes[k].overflow_cycle) begin
      if (trace) $display("side model: input %0d overflows, emptied in cycle %0d", k, now);
      lanes[k].overflow_due = 0;
      empty_lane(k, now, !cut_release(k, now));
      if (lanes[k].overflows < 16'hFFFF) lanes[k].overflows++;
      lane_error_seen(k, 5);
    end else if (!lanes[k].overflow_due && occupancy(k, now) > BCP_SIDE_LANE_WORDS) begin
      lanes[k].overflow_due   = 1;
      lanes[k].overflow_cycle = now + 1;
    end

    for (int k = 0; k < BCP_SIDE_INPUTS; k++)
    if (lanes[k].empty_due && now >= lanes[k].empty_cycle) begin
      lanes[k].empty_due = 0;
      lanes[k].buffer.delete();
      if (!cut_release(k, now)) lanes[k].restart = 1;
    end

    while (waiting.size() > 0 && waiting[0].side_release <= now) begin
      bcp_side_item item = waiting.pop_front();
      if (!item.have_list)
        bcp_error($sformatf("side model: seq %0d has no own list at its side release", item.seq));
      if (item.side_release < now)
        bcp_error(
            $sformatf(
            "side model: side release of seq %0d in cycle %0d passed", item.seq, item.side_release
            ));
      start_side_release(item, now);
    end
    for (int k = 0; k < BCP_SIDE_INPUTS; k++) if (!lane_in[k]) trim_out(k, now - 1);

    while (releasing.size() > 0 && releasing[0].side_release + 9 <= now) begin
      bcp_side_item item = releasing.pop_front();
      finish_side_release(item);
      update_probation_bits(now);
    end

    if (status_update_due && now >= status_update_cycle) begin
      status_update_due = 0;
      status_value[1:0] = status_tables.enable;
      status_value[16:8] = status_tables.delay;
      status_value[31:24] = status_tables.chip_id;
      status_changed = now;
    end
  endfunction

  function void update_probation_bits(longint unsigned now);
    bit [1:0] bits;
    bits[0] = lanes[0].probation > 0;
    bits[1] = lanes[1].probation > 0;
    if (bits != status_value[3:2]) status_changed = now;
    status_value[3:2] = bits;
  endfunction

  // registers of the side region: 1 when listed, with the value and whether it is known
  function bit register_value(bit [17:0] a, output bit [31:0] value, output bit known);
    known = 1;
    value = 0;
    case (a)
      18'h03000: value = shadow.enable;
      18'h03004: value = shadow.delay;
      18'h03008: value = shadow.chip_id;
      18'h0300C: value = status_value;
      default: begin
        int k = (a - 18'h03100) / 18'h20;
        int r = (a - 18'h03100) % 18'h20;
        if (a < 18'h03100 || k > 1 || r > 16) return 0;
        case (r)
          0: value = lanes[k].tag_errors;
          4: value = lanes[k].underflows;
          8: value = lanes[k].overflows;
          12: value = lanes[k].aborts;
          default: known = 0;
        endcase
      end
    endcase
    return 1;
  endfunction

  static function bit side_listed(bit [17:0] a);
    if (a == 18'h03000 || a == 18'h03004 || a == 18'h03008 || a == 18'h0300C) return 1;
    if (a >= 18'h03100 && a < 18'h03140) return (a - 18'h03100) % 18'h20 <= 16;
    return 0;
  endfunction

  static function bit side_write_allowed(bit [17:0] a, bit [31:0] d);
    case (a)
      18'h03000: return d <= 3;
      18'h03004: return d <= 511;
      18'h03008: return d <= 255;
      default:   return 1;
    endcase
  endfunction

  function void apply_shadow(bit [17:0] a, bit [31:0] d);
    case (a)
      18'h03000: shadow.enable = d[1:0];
      18'h03004: shadow.delay = d[8:0];
      18'h03008: shadow.chip_id = d[7:0];
      default:   ;
    endcase
  endfunction

  function void align_clear(int k);
    lanes[k].tag_errors = 0;
    lanes[k].underflows = 0;
    lanes[k].overflows  = 0;
    lanes[k].aborts     = 0;
  endfunction

  function void rx_clear(int k);
    lanes[k].crc_errors  = 0;
    lanes[k].bcn_errors  = 0;
    lanes[k].lock_losses = 0;
  endfunction
endclass
