localparam longint unsigned BCP_NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
localparam int BCP_TOWER_LINKS = 12;
localparam int BCP_STRIP_LINKS = 10;
localparam int BCP_ALL_LINKS = 22;
localparam int BCP_STRIP_POSITIONS = 153;

// frame timing from the release of a crossing
localparam int unsigned BCP_WORD0_AFTER_RELEASE = 40;
localparam int unsigned BCP_WORD9_AFTER_RELEASE = BCP_WORD0_AFTER_RELEASE + 9;
localparam int unsigned BCP_WORD0_AFTER_WORD8 = 35;
localparam bit [31:0] BCP_VERSION_VALUE = 32'h00010400;

typedef class bcp_jet_model;
typedef class bcp_jet_info;

class bcp_rx_frame;
  int unsigned tag;
  bcp_word_t words[10];
  longint unsigned arrival[10];
  int count;
  bit crc_ok;
  bit bcn_ok;
  bit complete;
endclass

class bcp_tables;
  bit slot_enable[576];
  int slot_pos[576];
  bit mask[418];
  int unsigned cluster[16][25];
  int unsigned em_iso[16][25];
  int unsigned had_iso[16][25];
  int unsigned had_core[16][25];
  bit tau_mode[16];
  int unsigned col_bin[8];
  int unsigned latency;
  int unsigned skew_limit;
  int unsigned tower_offset, result_offset, tower_slices, result_slices, jet_slices;
  int unsigned jet_thr[8][25];
  bit [7:0] jet_size;
  int unsigned noise_em[25], noise_had[25];
  int weight_cos[16], weight_sin[16];
  bit [9:0] strip_enable;
  bit group_enable[160];
  int group_pos[160];
  int unsigned min_conc[16][25], max_width[16][25], max_hadf[16][25];
  bit [2:0] shape_enable[16];
  int unsigned pu_ceil[2][25], pu_scale[2][25], pu_offset[2][25];

  function new();
    foreach (slot_enable[s]) begin
      slot_enable[s] = s < 418;
      slot_pos[s] = s < 418 ? s : 0;
    end
    foreach (mask[p]) mask[p] = 0;
    foreach (cluster[k, b]) begin
      cluster[k][b]  = 12'hFFF;
      em_iso[k][b]   = 10'h3FF;
      had_iso[k][b]  = 10'h3FF;
      had_core[k][b] = 10'h3FF;
    end
    foreach (tau_mode[k]) tau_mode[k] = 0;
    foreach (col_bin[c]) col_bin[c] = c;
    latency = 40;
    skew_limit = 64;
    tower_offset = 0;
    result_offset = 0;
    tower_slices = 1;
    result_slices = 1;
    jet_slices = 0;
    foreach (jet_thr[j, b]) jet_thr[j][b] = 15'h7FFF;
    jet_size = 0;
    foreach (noise_em[b]) begin
      noise_em[b]  = 0;
      noise_had[b] = 0;
    end
    foreach (weight_cos[p]) begin
      weight_cos[p] = 0;
      weight_sin[p] = 0;
    end
    strip_enable = 0;
    foreach (group_enable[g]) begin
      group_enable[g] = g < BCP_STRIP_POSITIONS;
      group_pos[g] = g < BCP_STRIP_POSITIONS ? g : 0;
    end
    foreach (min_conc[k, b]) begin
      min_conc[k][b]  = 0;
      max_width[k][b] = 255;
      max_hadf[k][b]  = 255;
    end
    foreach (shape_enable[k]) shape_enable[k] = 0;
    foreach (pu_ceil[l, b]) begin
      pu_ceil[l][b]   = 0;
      pu_scale[l][b]  = 0;
      pu_offset[l][b] = 0;
    end
  endfunction

  function bcp_tables copy();
    bcp_tables t = new();
    t.slot_enable = slot_enable;
    t.slot_pos = slot_pos;
    t.mask = mask;
    t.cluster = cluster;
    t.em_iso = em_iso;
    t.had_iso = had_iso;
    t.had_core = had_core;
    t.tau_mode = tau_mode;
    t.col_bin = col_bin;
    t.latency = latency;
    t.skew_limit = skew_limit;
    t.tower_offset = tower_offset;
    t.result_offset = result_offset;
    t.tower_slices = tower_slices;
    t.result_slices = result_slices;
    t.jet_slices = jet_slices;
    t.jet_thr = jet_thr;
    t.jet_size = jet_size;
    t.noise_em = noise_em;
    t.noise_had = noise_had;
    t.weight_cos = weight_cos;
    t.weight_sin = weight_sin;
    t.strip_enable = strip_enable;
    t.group_enable = group_enable;
    t.group_pos = group_pos;
    t.min_conc = min_conc;
    t.max_width = max_width;
    t.max_hadf = max_hadf;
    t.shape_enable = shape_enable;
    t.pu_ceil = pu_ceil;
    t.pu_scale = pu_scale;
    t.pu_offset = pu_offset;
    return t;
  endfunction
endclass

// what one processed crossing showed, for coverage and the invariant checks
class bcp_rt_info;
  int unsigned seq;
  bit hit_em[16];
  bit hit_tau[16];
  bit bin_used[25];
  bit tie_direction[8];
  bit key_tie;
  bit sat_core;
  bit sat_ring;
  bit overflow;
  int objects;
  // shape tests of local maxima: per set and code, below, at and above the threshold while enabled
  bit shape_seen[16][3][3];
  bit [7:0] enables_seen[16];
  bit tie_rule[4];
  bit strip_sat_hit;
  bit strip_sat_shape_fail;
  int unsigned code_range[3][4];
endclass

// ring estimates of one processed crossing, for coverage and the directed tests
class bcp_pu_info;
  int unsigned seq;
  int unsigned estimate[2][11];
  int unsigned live_count[2][11];
  int unsigned ring_sum[2][11];
  int unsigned ring_bin[2][11];
  bit clamped[2];
  bit floored[2];
  bit saturated_kept[2];
  bit changed;
  bit maxima_moved;
endclass

class bcp_expected;
  bcp_released released;
  bit [9:0] image[418];
  bit [9:0] raw[418];
  bit live[418];
  bcp_pu_info pu_info;
  bit fed_by_zeroed[418];
  bit [11:0] zeroed;
  bit [7:0] strips[BCP_STRIP_POSITIONS][4];
  bit strip_flag[BCP_STRIP_POSITIONS];
  bit [9:0] strip_zeroed;
  longint unsigned word0_cycle;
  longint unsigned word8_latest;
  bit all_present;
  bit token;
  bcp_jet_info jet_info;
endclass

class bcp_link_state;
  bit locked;
  bit hunt_sof;
  int hunt_count;
  int position;
  bcp_rx_frame current;
  bit expected_valid;
  int unsigned expected;
  int mismatch_run;
  int unsigned crc_errors, bcn_errors, lock_losses;
  int unsigned tag_errors, underflows, overflows, aborts;
  bcp_rx_frame buffer[$];
  bit restart;
  bit empty_due;
  bit overflow_due;
  longint unsigned overflow_cycle;
  longint unsigned empty_cycle;
  int probation;
endclass

class bcp_release;
  bcp_xing xing;
  longint unsigned cycle;
  bit token;
  bcp_rx_frame head[BCP_ALL_LINKS];
  bit [7:0] status[BCP_ALL_LINKS];
endclass

class bcp_rt_model;
  bcp_tables shadow, active, previous;
  bcp_link_state links[BCP_ALL_LINKS];
  bcp_xing waiting[$];
  bcp_release releasing[$];
  bcp_expected expected_q[$];
  bcp_expected jet_expected_q[$];
  bcp_jet_model jet_model;
  bcp_released released_q[$];
  int unsigned skipped_q[$];
  bcp_xing release_started_q[$];
  bcp_rt_info info_q[$];
  longint unsigned last_release;
  bit released_once;
  longint unsigned flush_cycle;
  bit flush_due;
  bit token_due;
  int unsigned token_seq;
  longint unsigned latency_switch_cycle;
  int unsigned next_latency;
  bit latency_switch_due;
  int unsigned map_version;
  int unsigned commits_done;
  bit commit_armed, commit_pending;
  int unsigned commit_target;
  longint unsigned commit_done_cycle;
  bit commit_done_due;
  bit ro_settings_due;
  int unsigned released_count, skipped_count;
  bit trace;

  // bcr inside the orbit: one pending resync of every link, and the last few releases, by sequence
  // number and cycle
  bit bcr_resync_due;
  longint unsigned bcr_p0;
  bit bcr_early_release;
  longint unsigned bcr_resync_cycle;
  int unsigned bcr_resyncs, bcr_resyncs_replaced;
  int unsigned recorded_seq;
  int unsigned recent_release_seq[$];
  longint unsigned recent_release_cycle[$];
  int unsigned bcr_latency;
  int unsigned bcr_delay;
  int unsigned bcr_short_delay;
  int resync_word[BCP_ALL_LINKS];
  int unsigned strip_enables_seen, strip_disables_seen;
  int unsigned resync_word_count[10];

  function new();
    jet_model = new();
    reset();
  endfunction

  function void reset();
    shadow   = new();
    active   = new();
    previous = null;
    foreach (links[i]) begin
      links[i] = new();
      links[i].probation = 2;
    end
    waiting.delete();
    releasing.delete();
    expected_q.delete();
    jet_expected_q.delete();
    released_q.delete();
    skipped_q.delete();
    release_started_q.delete();
    info_q.delete();
    released_once = 0;
    flush_due = 0;
    token_due = 0;
    latency_switch_due = 0;
    map_version = 0;
    commits_done = 0;
    commit_armed = 0;
    commit_pending = 0;
    commit_done_due = 0;
    ro_settings_due = 0;
    bcr_resync_due = 0;
    recent_release_seq.delete();
    recent_release_cycle.delete();
  endfunction

  // receiver

  // the aligner keeps the words of the tower links and the enabled strip links only
  function bit link_in(int link);
    return link < BCP_TOWER_LINKS || active.strip_enable[link-BCP_TOWER_LINKS];
  endfunction

  // a disabled strip link keeps nothing, but the frames it would keep from R(x) - 1 on must be at
  // hand when a commit enables it at R(x)
  function void trim_disabled(int link, longint unsigned earliest);
    bcp_rx_frame keep[$];
    foreach (links[link].buffer[i])
    if (links[link].buffer[i].arrival[0] >= earliest) keep.push_back(links[link].buffer[i]);
    links[link].buffer = keep;
  endfunction

  function void empty_link(int link, longint unsigned cycle, bit count_restart = 1);
    bcp_rx_frame keep[$];
    foreach (links[link].buffer[i])
    if (links[link].buffer[i].arrival[0] + 2 >= cycle) keep.push_back(links[link].buffer[i]);
    links[link].buffer = keep;
    if (count_restart) links[link].restart = 1;
  endfunction

  function void lose_lock(int link, longint unsigned now, bit counted);
    bcp_link_state ls = links[link];
    if (trace) $display("model: link %0d loses lock at cycle %0d", link, now);
    if (counted && ls.lock_losses < 16'hFFFF) ls.lock_losses++;
    if (ls.current != null && !ls.current.complete && ls.aborts < 16'hFFFF && link_in(link))
      ls.aborts++;
    ls.locked = 0;
    ls.current = null;
    ls.empty_due = 1;
    ls.empty_cycle = now + 3;
  endfunction

  // words of a frame being released that are read from cycle now on are lost
  function bit cut_release(int link, longint unsigned now);
    bit cut = 0;
    foreach (releasing[r])
    if (releasing[r].head[link] != null)
      for (int w = 0; w < 10; w++)
      if (releasing[r].cycle + w >= now) begin
        releasing[r].head[link].arrival[w] = BCP_NEVER;
        cut = 1;
      end
    return cut;
  endfunction

  // the emptying reaches the buffer reads three cycles after the word that caused it, like any
  // word does; a frame being released then is cut and reports the restart itself
  function void empty_after_lock_loss(int link, longint unsigned now);
    bcp_link_state ls = links[link];
    ls.empty_due = 0;
    ls.buffer.delete();
    if (!cut_release(link, now)) ls.restart = 1;
  endfunction

  function void finish_frame(int link);
    bcp_link_state ls = links[link];
    bcp_rx_frame f = ls.current;
    bit [31:0] crc = bcp_crc9(f.words);
    int unsigned header = f.words[0][11:0];
    f.complete = 1;
    f.crc_ok   = crc == f.words[9][31:0];
    if (!f.crc_ok) begin
      if (ls.crc_errors < 16'hFFFF) ls.crc_errors++;
      // not compared for the expected number, but BCN_OK still reports whether header and tag agree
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
      ls.mismatch_run++;
      if (ls.mismatch_run == 2) begin
        ls.mismatch_run = 0;
        ls.expected = bcp_bunch_add(header, 1);
      end else ls.expected = bcp_bunch_add(ls.expected, 1);
    end
    ls.current = null;
  endfunction

  function void start_frame(int link, bcp_word_t data, longint unsigned now);
    bcp_link_state ls = links[link];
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

  function void receive(int link, bcp_word_t data, bit sof, longint unsigned now);
    bcp_link_state ls = links[link];
    if (!ls.locked) begin
      if (sof) begin
        if (ls.hunt_sof && ls.hunt_count == 10) begin
          ls.locked = 1;
          ls.expected_valid = 0;
          ls.mismatch_run = 0;
          start_frame(link, data, now);
        end else begin
          ls.hunt_sof   = 1;
          ls.hunt_count = 1;
        end
      end else if (ls.hunt_sof) ls.hunt_count++;
      return;
    end
    if (ls.position == 0) begin
      if (!sof) begin
        lose_lock(link, now, 1);
        ls.hunt_sof = 0;
      end else start_frame(link, data, now);
      return;
    end
    if (sof) begin
      lose_lock(link, now, 1);
      ls.hunt_sof   = 1;
      ls.hunt_count = 1;
      return;
    end
    ls.current.words[ls.position]   = data;
    ls.current.arrival[ls.position] = now;
    ls.current.count++;
    ls.position++;
    if (ls.position == 10) begin
      finish_frame(link);
      ls.position = 0;
    end
  endfunction

  function void link_resync(int link, longint unsigned now);
    // the word of the frame presented in the handshake cycle, or -1 while hunting
    resync_word[link] = links[link].locked ? links[link].position : -1;
    if (resync_word[link] >= 0) resync_word_count[resync_word[link]]++;
    // a hunting receiver has nothing buffered, so only its hunt starts again
    if (links[link].locked) lose_lock(link, now, 0);
    links[link].hunt_sof = 0;
    links[link].expected_valid = 0;
  endfunction

  // buffer words presented by cycle now-2 that are not yet read
  function int occupancy(int link, longint unsigned now);
    int words = 0;
    foreach (links[link].buffer[i])
    foreach (links[link].buffer[i].arrival[w])
    if (links[link].buffer[i].arrival[w] + 2 <= now) words++;
    foreach (releasing[r])
    if (releasing[r].head[link] != null)
      for (int w = 0; w < 10; w++)
      if (releasing[r].cycle + w >= now && releasing[r].head[link].arrival[w] + 2 <= now) words++;
    return words;
  endfunction

  // crossing n, the last recorded, with phase 0 in cycle p0 moved the bunch count. Called in p0 + 6,
  // before that cycle's step, so the releases up to p0 + 5 are known.
  function void bcr_resync(longint unsigned p0);
    if (bcr_resync_due) bcr_resyncs_replaced++;
    bcr_resync_due = 1;
    bcr_p0 = p0;
    bcr_early_release = 0;
    foreach (recent_release_seq[i])
    if (recent_release_seq[i] + 2 >= recorded_seq && recent_release_cycle[i] <= p0 + 4)
      bcr_early_release = 1;
  endfunction

  // every link resyncs in the first cycle p0 + d, d of 6 or more, for which d >= A - 22 with A the
  // latency active in the cycle before, or in p0 + 6 when crossing n - 2 or n - 1 was released by
  // p0 + 4. The step runs before this cycle's latency change, so active.latency is still A.
  function void bcr_resync_step(longint unsigned now);
    int unsigned delay = now - bcr_p0;
    if (!bcr_early_release && delay + 22 < active.latency) return;
    bcr_resync_due = 0;
    bcr_latency = active.latency;
    bcr_delay = delay;
    bcr_resync_cycle = now;
    if (bcr_delay == 6) bcr_short_delay++;
    bcr_resyncs++;
    if (trace)
      $display(
          "model: bcr at cycle %0d, latency %0d, every link resyncs in cycle %0d",
          bcr_p0,
          bcr_latency,
          now
      );
    for (int link = 0; link < BCP_ALL_LINKS; link++) link_resync(link, now);
  endfunction

  // timing and schedule

  function void on_xing(bcp_xing x);
    waiting.push_back(x);
    recorded_seq = x.seq;
    if (x.is_commit_target) begin
      token_due = 1;
      token_seq = x.seq;
    end
  endfunction

  function void on_resync(longint unsigned now);
    while (waiting.size() > 0) begin
      bcp_xing x = waiting.pop_front();
      skipped_q.push_back(x.seq);
      skipped_count++;
    end
    flush_cycle = released_once && last_release + 10 > now ? last_release + 10 : now;
    flush_due   = 1;
  endfunction

  function int unsigned tag_distance(int unsigned tag, int unsigned bunch);
    return (tag + 3564 - bunch) % 3564;
  endfunction

  function void start_release(bcp_xing x, longint unsigned now);
    bcp_release r = new();
    r.xing  = x;
    r.cycle = now;
    // the token rides the target crossing, or the first one released after it when it was skipped
    r.token = token_due && x.seq >= token_seq;
    if (r.token) begin
      token_due = 0;
      if (shadow.latency != active.latency) begin
        latency_switch_due = 1;
        latency_switch_cycle = now + 1;
        next_latency = shadow.latency;
        flush_cycle = now + 10;
        flush_due = 1;
      end
      begin
        int unsigned old_latency = active.latency;
        previous = active;
        active   = shadow.copy();
        if (latency_switch_due) active.latency = old_latency;
      end
      map_version = (map_version + 1) % 256;
      commit_done_cycle = now + BCP_WORD9_AFTER_RELEASE;
      commit_done_due = 1;
    end
    for (int link = 0; link < BCP_ALL_LINKS; link++) begin
      bcp_link_state ls = links[link];
      bcp_rx_frame head = null;
      bit [7:0] status = 0;
      if (link >= BCP_TOWER_LINKS) begin
        int j = link - BCP_TOWER_LINKS;
        bit was_in = r.token ? previous.strip_enable[j] : active.strip_enable[j];
        if (!active.strip_enable[j]) begin
          if (was_in) strip_disables_seen++;
          ls.restart = 0;
          trim_disabled(link, now - 1);
          r.status[link] = 0;
          continue;
        end
        if (!was_in) begin
          // the enabling release finds the buffer empty, which then fills from R(x) - 1 on
          strip_enables_seen++;
          ls.restart = 0;
          trim_disabled(link, now - 1);
          r.status[link] = 8'h50;
          continue;
        end
      end
      if (ls.buffer.size() > 0 && ls.buffer[0].arrival[0] + 3 <= now) head = ls.buffer[0];
      if (ls.restart) status[6] = 1;
      ls.restart = 0;
      if (head == null) status[4] = 1;
      else begin
        int unsigned d = tag_distance(head.tag, x.bunch);
        if (d == 0) begin
          status[0] = 1;
          r.head[link] = head;
          void'(ls.buffer.pop_front());
        end else if (d <= 1781) status[4] = 1;
        else begin
          status[5] = 1;
          status[6] = 1;
          if (ls.tag_errors < 16'hFFFF) ls.tag_errors++;
          empty_link(link, now, 0);
        end
      end
      if (status[4] && head != null && ls.tag_errors < 16'hFFFF) ls.tag_errors++;
      r.status[link] = status;
    end
    releasing.push_back(r);
    release_started_q.push_back(x);
    recent_release_seq.push_back(x.seq);
    recent_release_cycle.push_back(now);
    if (recent_release_seq.size() > 4) begin
      void'(recent_release_seq.pop_front());
      void'(recent_release_cycle.pop_front());
    end
    last_release  = now;
    released_once = 1;
    released_count++;
  endfunction

  function void schedule(longint unsigned now);
    while (waiting.size() > 0) begin
      bcp_xing x = waiting[0];
      longint unsigned due = x.p0_cycle + active.latency;
      if (due > now) break;
      void'(waiting.pop_front());
      if (due < now || (released_once && due < last_release + 10) || (flush_due && due < flush_cycle)) begin
        skipped_q.push_back(x.seq);
        skipped_count++;
      end else start_release(x, now);
    end
  endfunction

  // one cycle: link words in, releases, and finished crossings out
  function void step(longint unsigned now, bcp_word_t data[BCP_ALL_LINKS], bit [21:0] valid,
                     bit [21:0] sof);
    if (bcr_resync_due) bcr_resync_step(now);
    for (int link = 0; link < BCP_ALL_LINKS; link++)
    if (valid[link]) receive(link, data[link], sof[link], now);

    if (latency_switch_due && now >= latency_switch_cycle) begin
      latency_switch_due = 0;
      active.latency = next_latency;
    end
    if (flush_due && now == flush_cycle) begin
      for (int link = 0; link < BCP_ALL_LINKS; link++) empty_link(link, now);
    end
    if (flush_due && now > flush_cycle + 300) flush_due = 0;

    // an overflow found when its word is written empties the buffer one cycle later, which is
    // where a release first sees it
    for (int link = 0; link < BCP_ALL_LINKS; link++)
    if (!link_in(link)) links[link].overflow_due = 0;
    else if (links[link].overflow_due && now >= links[link].overflow_cycle) begin
      if (trace) $display("model: link %0d overflows, emptied in cycle %0d", link, now);
      links[link].overflow_due = 0;
      // like every emptying it cuts a release that reads the link from this cycle on, and that
      // release reports the restart itself
      empty_link(link, now, !cut_release(link, now));
      if (links[link].overflows < 16'hFFFF) links[link].overflows++;
    end else if (!links[link].overflow_due && occupancy(link, now) > active.skew_limit + 24) begin
      links[link].overflow_due   = 1;
      links[link].overflow_cycle = now + 1;
    end

    for (int link = 0; link < BCP_ALL_LINKS; link++)
    if (links[link].empty_due && now >= links[link].empty_cycle) empty_after_lock_loss(link, now);

    schedule(now);
    for (int link = BCP_TOWER_LINKS; link < BCP_ALL_LINKS; link++)
    if (!link_in(link)) trim_disabled(link, now - 1);

    while (releasing.size() > 0 && releasing[0].cycle + 9 <= now)
    finish_release(releasing.pop_front());

    if (commit_done_due && now >= commit_done_cycle) begin
      commit_done_due = 0;
      commit_pending = 0;
      commits_done = (commits_done + 1) % 256;
    end
  endfunction

  // processing of one released crossing

  function void finish_release(bcp_release r);
    bcp_released out = new();
    bcp_expected e = new();
    bit [11:0] zeroed = 0;
    bit [9:0] strip_zeroed = 0;
    bit [9:0] raw[418], image[418];
    bit live[418];
    bit fed_by_zeroed[418];
    bcp_pu_info pu_info;
    bit [7:0] strips[BCP_STRIP_POSITIONS][4];
    bit strip_flag[BCP_STRIP_POSITIONS];
    longint unsigned word8 = 0;
    bit all_present = 1;
    out.seq = r.xing.seq;
    out.bunch = r.xing.bunch;
    out.release_cycle = r.cycle;
    out.map_version = map_version;
    for (int link = 0; link < BCP_ALL_LINKS; link++) begin
      bcp_link_state ls = links[link];
      bcp_rx_frame f = r.head[link];
      bit [7:0] status = r.status[link];
      bit clean = 0;
      bcp_word_t words[10];
      bit strip = link >= BCP_TOWER_LINKS;
      int j = link - BCP_TOWER_LINKS;
      for (int w = 0; w < 10; w++) words[w] = 0;
      // a disabled strip link releases zeros with a status byte of 0 and holds its count at 2
      if (strip && !active.strip_enable[j]) begin
        ls.probation = 2;
        out.strip_frame[j] = words;
        out.strip_status[j] = 0;
        continue;
      end
      if (f != null) begin
        int under = 10;
        for (int w = 0; w < 10; w++)
        if (f.arrival[w] == BCP_NEVER || f.arrival[w] + 3 > r.cycle + w) begin
          under = w;
          break;
        end
        for (int w = 0; w < under; w++) words[w] = f.words[w];
        if (under < 10) begin
          status[3] = 1;
          status[6] = 1;
          if (ls.underflows < 16'hFFFF) ls.underflows++;
          empty_link(link, r.cycle + under, 0);
          all_present = 0;
        end else begin
          status[1] = f.crc_ok;
          status[2] = f.bcn_ok;
          clean = f.crc_ok && f.bcn_ok;
          if (f.arrival[8] > word8) word8 = f.arrival[8];
        end
      end else all_present = 0;
      if (status[6]) ls.probation = 2;
      if (clean && ls.probation == 0) status[7] = 0;
      else begin
        status[7] = 1;
        if (clean) ls.probation--;
      end
      if (strip) begin
        strip_zeroed[j] = status[7];
        out.strip_frame[j] = words;
        out.strip_status[j] = status;
      end else begin
        zeroed[link] = status[7];
        out.frame[link] = words;
        out.status[link] = status;
      end
      if (trace && (status != 8'h07 || f == null))
        $display(
            "model: bunch %0d (R %0d) link %0d status %08b probation %0d%s",
            r.xing.bunch,
            r.cycle,
            link,
            status,
            ls.probation,
            f == null ? "" : $sformatf(
                " tag %0d header %0d word 0 at R%0d",
                f.tag,
                f.words[0][11:0],
                longint'(f.arrival[0]) - longint'(r.cycle)
            )
        );
      if (!strip) for (int s = 0; s < 48; s++) out.enable[link][s] = active.slot_enable[48*link+s];
    end

    foreach (raw[p]) begin
      raw[p] = 0;
      live[p] = 0;
      fed_by_zeroed[p] = 0;
    end
    for (int s = 0; s < 576; s++)
    if (active.slot_enable[s]) begin
      int link = s / 48;
      int j = s % 48;
      int p = active.slot_pos[s];
      bit [9:0] tower = out.frame[link][1+j/6][10*(j%6)+:10];
      // a masked position reads zero whatever its link does, so it raises no link error either
      if (active.mask[p]) continue;
      if (zeroed[link]) fed_by_zeroed[p] = 1;
      else begin
        raw[p]  = tower;
        live[p] = 1;
      end
    end

    pu_info = new();
    pu_info.seq = r.xing.seq;
    pileup(active, raw, live, image, pu_info);
    pu_info.maxima_moved = maxima_differ(raw, image);

    map_strips(out, strip_zeroed, strips, strip_flag);
    compute_result(r.xing.bunch, r.xing.seq, image, raw, fed_by_zeroed, zeroed, strips, strip_flag,
                   strip_zeroed, out.result);
    e.jet_info = jet_model.compute(active, r.xing.bunch, r.xing.seq, image, raw, fed_by_zeroed,
                                   zeroed, out.jet);
    e.jet_info.token = r.token;
    e.released = out;
    e.image = image;
    e.raw = raw;
    e.live = live;
    e.pu_info = pu_info;
    e.fed_by_zeroed = fed_by_zeroed;
    e.zeroed = zeroed;
    e.strips = strips;
    e.strip_flag = strip_flag;
    e.strip_zeroed = strip_zeroed;
    e.word0_cycle = r.cycle + BCP_WORD0_AFTER_RELEASE;
    e.word8_latest = word8;
    e.all_present = all_present;
    e.token = r.token;
    expected_q.push_back(e);
    jet_expected_q.push_back(e);
    released_q.push_back(out);
  endfunction

  // the same crossing computed with the tables before the last commit, to help triage
  function bit matches_previous(bcp_expected e, bcp_word_t seen[10]);
    bcp_tables keep = active;
    bcp_word_t result[10];
    bit [9:0] image[418];
    int unsigned infos = info_q.size();
    if (previous == null) return 0;
    active = previous;
    pileup(active, e.raw, e.live, image);
    compute_result(e.released.bunch, e.released.seq, image, e.raw, e.fed_by_zeroed, e.zeroed,
                   e.strips, e.strip_flag, e.strip_zeroed, result);
    active = keep;
    while (info_q.size() > infos) void'(info_q.pop_back());
    for (int w = 0; w < 9; w++) if (result[w] != seen[w]) return 0;
    return 1;
  endfunction

  // strips of every strip position after the group table, the enables, zeroing and the em masks
  function void map_strips(bcp_released out, bit [9:0] strip_zeroed,
                           output bit [7:0] strips[BCP_STRIP_POSITIONS][4],
                           output bit strip_flag[BCP_STRIP_POSITIONS]);
    foreach (strips[q, k]) strips[q][k] = 0;
    foreach (strip_flag[q]) strip_flag[q] = 0;
    for (int g = 0; g < 160; g++)
    if (active.group_enable[g]) begin
      int j = g / 16;
      int n = g % 16;
      int q = active.group_pos[g];
      bit [31:0] group = out.strip_frame[j][1+n/2][32*(n%2)+:32];
      if (!active.strip_enable[j]) continue;
      if (active.mask[env_pos(0, q / 9 + 1, q % 9 + 1)]) continue;
      if (strip_zeroed[j]) strip_flag[q] = 1;
      else for (int k = 0; k < 4; k++) strips[q][k] = group[8*k+:8];
    end
  endfunction

  static function int env_pos(int layer, int phi, int eta);
    return (layer * 19 + phi) * 11 + eta;
  endfunction

  static function int unsigned reciprocal(int unsigned n);
    return n == 0 ? 0 : (65536 + n - 1) / n;
  endfunction

  static function int unsigned ring_bin(bcp_tables t, int column);
    return t.col_bin[column < 1 ? 0 : column > 8 ? 7 : column - 1];
  endfunction

  // estimate of ring (layer, column) from its live core rows
  static function int unsigned ring_estimate(bcp_tables t, bit [9:0] raw[418], bit live[418],
                                             int layer, int column, output int unsigned sum,
                                             output int unsigned n);
    int unsigned bin = ring_bin(t, column);
    int unsigned ceiling = t.pu_ceil[layer][bin];
    longint unsigned scaled;
    sum = 0;
    n = 0;
    for (int y = 1; y <= 16; y++) begin
      int pos = env_pos(layer, y, column);
      sum += raw[pos] < ceiling ? raw[pos] : ceiling;
      n += live[pos];
    end
    scaled = (longint'(sum) * reciprocal(n) * t.pu_scale[layer][bin]) >> 23;
    scaled += t.pu_offset[layer][bin];
    return scaled > 1023 ? 1023 : scaled;
  endfunction

  // the corrected image: every tower of a ring less its estimate, saturated towers kept
  static function void pileup(bcp_tables t, bit [9:0] raw[418], bit live[418],
                              output bit [9:0] corrected[418], input bcp_pu_info info = null);
    for (int layer = 0; layer < 2; layer++)
    for (int column = 0; column < 11; column++) begin
      int unsigned sum, n;
      int unsigned estimate = ring_estimate(t, raw, live, layer, column, sum, n);
      for (int y = 0; y < 19; y++) begin
        int pos = env_pos(layer, y, column);
        int unsigned tower = raw[pos];
        corrected[pos] = tower == 1023 ? 1023 : tower > estimate ? tower - estimate : 0;
        if (info == null) continue;
        if (y >= 1 && y <= 16 && live[pos] && tower > t.pu_ceil[layer][ring_bin(t, column)] &&
            t.pu_scale[layer][ring_bin(t, column)] > 0)
          info.clamped[layer] = 1;
        if (tower > 0 && tower < estimate) info.floored[layer] = 1;
        if (tower == 1023 && estimate > 0) info.saturated_kept[layer] = 1;
        if (corrected[pos] != tower) info.changed = 1;
      end
      if (info == null) continue;
      info.estimate[layer][column] = estimate;
      info.live_count[layer][column] = n;
      info.ring_sum[layer][column] = sum;
      info.ring_bin[layer][column] = ring_bin(t, column);
    end
  endfunction

  // 1 when the corrected sums would pick other local maxima than the raw ones
  static function bit maxima_differ(bit [9:0] raw[418], bit [9:0] corrected[418]);
    int unsigned rroi[-1:16][-1:8], roi[-1:16][-1:8];
    bit raw_max[16][8], corrected_max[16][8];
    window_roi(raw, rroi);
    window_roi(corrected, roi);
    local_maxima(rroi, raw_max);
    local_maxima(roi, corrected_max);
    foreach (raw_max[p, e]) if (raw_max[p][e] != corrected_max[p][e]) return 1;
    return 0;
  endfunction

  // roi of every window of the environment, p = -1 to 16 and e = -1 to 8
  static function void window_roi(bit [9:0] image[418], output int unsigned roi[-1:16][-1:8]);
    for (int p = -1; p <= 16; p++)
    for (int e = -1; e <= 8; e++) begin
      int unsigned sum = 0;
      for (int dp = 0; dp < 2; dp++)
      for (int de = 0; de < 2; de++)
      for (int layer = 0; layer < 2; layer++) sum += image[env_pos(layer, p+1+dp, e+1+de)];
      roi[p][e] = sum;
    end
  endfunction

  // declustering: strict towards +phi and +eta, and on the (+1, -1) corner
  static function void local_maxima(int unsigned roi[-1:16][-1:8], output bit local_max[16][8]);
    for (int p = 0; p < 16; p++)
    for (int e = 0; e < 8; e++)
    local_max[p][e] = roi[p][e] > roi[p+1][e-1] && roi[p][e] > roi[p+1][e] &&
        roi[p][e] > roi[p+1][e+1] && roi[p][e] > roi[p][e+1] && roi[p][e] >= roi[p-1][e-1] &&
        roi[p][e] >= roi[p-1][e] && roi[p][e] >= roi[p-1][e+1] && roi[p][e] >= roi[p][e-1];
  endfunction

  // k* by the four rules, then E8, E3, W and the three codes
  static function void shape_codes(int unsigned s[8], int unsigned c, int unsigned h,
                                   output int peak, output int unsigned e8, output int unsigned e3,
                                   output int unsigned width_sum, output int unsigned codes[3],
                                   output int rule);
    int unsigned largest = 0, best_neighbors = 0, best_w = 0;
    int unsigned neighbors[8], w_of[8];
    bit candidate[8];
    int count;
    e8 = 0;
    foreach (s[k]) begin
      e8 += s[k];
      if (s[k] > largest) largest = s[k];
    end
    foreach (s[k]) begin
      neighbors[k] = (k > 0 ? s[k-1] : 0) + (k < 7 ? s[k+1] : 0);
      w_of[k] = 0;
      foreach (s[m]) w_of[k] += int'(s[m]) * (m - k) * (m - k);
    end
    // rule 1, the largest value
    count = 0;
    foreach (s[k]) begin
      candidate[k] = s[k] == largest;
      count += candidate[k];
    end
    rule = 1;
    // rule 2, the larger neighbor sum
    if (count > 1) begin
      rule = 2;
      foreach (s[k]) if (candidate[k] && neighbors[k] > best_neighbors) best_neighbors = neighbors[k];
      count = 0;
      foreach (s[k]) begin
        candidate[k] = candidate[k] && neighbors[k] == best_neighbors;
        count += candidate[k];
      end
    end
    // rule 3, the smaller W
    if (count > 1) begin
      rule = 3;
      best_w = 1 << 30;
      foreach (s[k]) if (candidate[k] && w_of[k] < best_w) best_w = w_of[k];
      count = 0;
      foreach (s[k]) begin
        candidate[k] = candidate[k] && w_of[k] == best_w;
        count += candidate[k];
      end
    end
    // rule 4, the lower k
    if (count > 1) rule = 4;
    peak = 0;
    for (int k = 7; k >= 0; k--) if (candidate[k]) peak = k;
    e3 = s[peak] + (peak > 0 ? s[peak-1] : 0) + (peak < 7 ? s[peak+1] : 0);
    width_sum = w_of[peak];
    codes[0] = e8 == 0 ? 255 : (256 * e3 / e8 > 255 ? 255 : 256 * e3 / e8);
    codes[1] = e8 == 0 ? 0 : (width_sum >= 4 * e8 ? 255 : 64 * width_sum / e8);
    codes[2] = c + h == 0 ? 0 : (256 * h / (c + h) > 255 ? 255 : 256 * h / (c + h));
  endfunction

  function void compute_result(int unsigned bunch, int unsigned seq, bit [9:0] image[418],
                               bit [9:0] raw[418], bit fed_by_zeroed[418], bit [11:0] zeroed,
                               bit [7:0] strips[BCP_STRIP_POSITIONS][4],
                               bit strip_flag[BCP_STRIP_POSITIONS], bit [9:0] strip_zeroed,
                               output bcp_word_t result[10]);
    int unsigned roi[-1:16][-1:8], rroi[-1:16][-1:8];
    int unsigned em_et[16][8], tau_et[16][8];
    bit local_max[16][8], sat[16][8], link_err[16][8];
    bit [15:0] hits[16][8];
    bit tau_hit[16][8];
    int unsigned mult[16];
    int group_obj[32];
    int order[$];
    int objects = 0;
    bcp_word_t word;
    bit [31:0] crc;
    bcp_rt_info info = new();
    info.seq = seq;

    window_roi(image, roi);
    window_roi(raw, rroi);
    local_maxima(rroi, local_max);

    foreach (mult[k]) mult[k] = 0;
    for (int p = 0; p < 16; p++)
    for (int e = 0; e < 8; e++) begin
      int unsigned em[2][2], had_sum = 0, em_ring = 0, had_ring = 0, pair[4], best = 0;
      int unsigned had_sat, em_ring_sat, had_ring_sat, tau_sum[4];
      int unsigned s_profile[8], e8, e3, width_sum, codes[3];
      int peak, tie_rule;
      bit strip_sat;
      bit shape_pass[3];
      int bin = active.col_bin[e];
      bit core_sat = 0, ring_sat = 0;
      sat[p][e] = 0;
      link_err[p][e] = 0;
      for (int dp = -1; dp <= 2; dp++)
      for (int de = -1; de <= 2; de++) begin
        bit in_core = dp >= 0 && dp <= 1 && de >= 0 && de <= 1;
        for (int layer = 0; layer < 2; layer++) begin
          int pos = env_pos(layer, p + 1 + dp, e + 1 + de);
          int unsigned t = image[pos];
          if (t == 1023) begin
            sat[p][e] = 1;
            if (in_core) core_sat = 1;
            else ring_sat = 1;
          end
          if (fed_by_zeroed[pos]) link_err[p][e] = 1;
          if (in_core) begin
            if (layer == 0) em[dp][de] = t;
            else had_sum += t;
          end else if (layer == 0) em_ring += t;
          else had_ring += t;
        end
      end
      // shower shape from the strips of the 2x2 core
      for (int k = 0; k < 8; k++) s_profile[k] = 0;
      strip_sat = 0;
      for (int dp = 0; dp < 2; dp++)
      for (int de = 0; de < 2; de++) begin
        int q = 9 * (p + dp) + e + de;
        if (strip_flag[q]) link_err[p][e] = 1;
        for (int k = 0; k < 4; k++) begin
          s_profile[4*de+k] += strips[q][k];
          if (strips[q][k] == 255) strip_sat = 1;
        end
      end
      shape_codes(s_profile, em[0][0] + em[0][1] + em[1][0] + em[1][1], had_sum, peak, e8, e3,
                  width_sum, codes, tie_rule);
      pair[0] = em[0][0] + em[1][0];
      pair[1] = em[0][1] + em[1][1];
      pair[2] = em[0][0] + em[0][1];
      pair[3] = em[1][0] + em[1][1];
      foreach (pair[q]) if (pair[q] > best) best = pair[q];
      em_et[p][e] = best;
      tau_et[p][e] = best + had_sum > 4095 ? 4095 : best + had_sum;
      had_sat = had_sum > 1023 ? 1023 : had_sum;
      em_ring_sat = em_ring > 1023 ? 1023 : em_ring;
      had_ring_sat = had_ring > 1023 ? 1023 : had_ring;
      foreach (pair[q]) tau_sum[q] = pair[q] + had_sum > 4095 ? 4095 : pair[q] + had_sum;

      hits[p][e] = 0;
      tau_hit[p][e] = 0;
      for (int k = 0; k < 16; k++) begin
        bit tau = k >= 8 && active.tau_mode[k];
        bit pass = 0;
        if (tau) begin
          foreach (tau_sum[q]) if (tau_sum[q] > active.cluster[k][bin]) pass = 1;
          pass = pass && em_ring_sat < active.em_iso[k][bin] && had_ring_sat < active.had_iso[k][bin];
        end else begin
          foreach (pair[q]) if (pair[q] > active.cluster[k][bin]) pass = 1;
          pass = pass && em_ring_sat < active.em_iso[k][bin] && had_ring_sat < active.had_iso[k][bin] &&
              had_sat < active.had_core[k][bin];
          shape_pass[0] = codes[0] >= active.min_conc[k][bin];
          shape_pass[1] = codes[1] <= active.max_width[k][bin];
          shape_pass[2] = codes[2] <= active.max_hadf[k][bin];
          for (int c = 0; c < 3; c++)
          if (active.shape_enable[k][c] && !strip_sat && !shape_pass[c]) pass = 0;
          if (local_max[p][e]) begin
            int unsigned thr[3] = '{
                active.min_conc[k][bin], active.max_width[k][bin], active.max_hadf[k][bin]
            };
            info.enables_seen[k][active.shape_enable[k]] = 1;
            for (int c = 0; c < 3; c++)
            if (active.shape_enable[k][c])
              info.shape_seen[k][c][codes[c] < thr[c] ? 0 : codes[c] == thr[c] ? 1 : 2] = 1;
            if (active.shape_enable[k] != 0 && strip_sat && !(shape_pass[0] && shape_pass[1] && shape_pass[2]))
              info.strip_sat_shape_fail = 1;
          end
        end
        if (sat[p][e]) pass = 1;
        if (pass && local_max[p][e]) begin
          hits[p][e][k] = 1;
          if (tau) tau_hit[p][e] = 1;
          if (mult[k] < 7) mult[k]++;
          if (tau) info.hit_tau[k] = 1;
          else info.hit_em[k] = 1;
          info.bin_used[bin] = 1;
        end
      end
      if (local_max[p][e])
        for (int c = 0; c < 3; c++)
        if (e8 > 0 || c == 2)
          info.code_range[c][codes[c] == 0 ? 0 : codes[c] < 128 ? 1 : codes[c] < 255 ? 2 : 3]++;
      if (local_max[p][e] && e8 > 0) info.tie_rule[tie_rule-1] = 1;
      if (hits[p][e] != 0 && strip_sat) info.strip_sat_hit = 1;
      if (hits[p][e] != 0) begin
        if (core_sat) info.sat_core = 1;
        if (ring_sat) info.sat_ring = 1;
      end
      if (rroi[p][e] > 0) begin
        if (rroi[p][e] == rroi[p+1][e-1]) info.tie_direction[0] = 1;
        if (rroi[p][e] == rroi[p+1][e]) info.tie_direction[1] = 1;
        if (rroi[p][e] == rroi[p+1][e+1]) info.tie_direction[2] = 1;
        if (rroi[p][e] == rroi[p][e+1]) info.tie_direction[3] = 1;
        if (rroi[p][e] == rroi[p-1][e-1]) info.tie_direction[4] = 1;
        if (rroi[p][e] == rroi[p-1][e]) info.tie_direction[5] = 1;
        if (rroi[p][e] == rroi[p-1][e+1]) info.tie_direction[6] = 1;
        if (rroi[p][e] == rroi[p][e-1]) info.tie_direction[7] = 1;
      end
    end

    // objects, one per group at most
    for (int g = 0; g < 32; g++) begin
      int i = g % 8;
      int j = g / 8;
      group_obj[g] = -1;
      for (int dp = 0; dp < 2; dp++)
      for (int de = 0; de < 2; de++)
      if (hits[2*i+dp][2*j+de] != 0) begin
        if (group_obj[g] >= 0) bcp_error($sformatf("model: two hitting windows in group %0d", g));
        group_obj[g] = (2 * i + dp) * 8 + 2 * j + de;
      end
      if (group_obj[g] >= 0) order.push_back(g);
    end
    objects = order.size();
    // stable sort by key, largest first, lower group first among equals
    for (int a = 1; a < order.size(); a++) begin
      int g = order[a];
      int b = a - 1;
      while (b >= 0 && sort_key(
          order[b], group_obj, em_et, tau_et, tau_hit
      ) < sort_key(
          g, group_obj, em_et, tau_et, tau_hit
      )) begin
        order[b+1] = order[b];
        b--;
      end
      order[b+1] = g;
    end
    for (int a = 1; a < order.size(); a++)
    if (sort_key(
            order[a], group_obj, em_et, tau_et, tau_hit
        ) == sort_key(
            order[a-1], group_obj, em_et, tau_et, tau_hit
        ))
      info.key_tie = 1;

    result[0] = 0;
    result[0][11:0] = bunch;
    for (int k = 0; k < 16; k++) result[0][12+3*k+:3] = mult[k];
    for (int n = 0; n < 8; n++) begin
      result[1+n] = 0;
      if (n < order.size()) begin
        int w = group_obj[order[n]];
        int p = w / 8;
        int e = w % 8;
        word = 0;
        word[0] = 1;
        word[4:1] = p;
        word[7:5] = e;
        word[23:8] = hits[p][e];
        word[35:24] = em_et[p][e];
        word[47:36] = tau_et[p][e];
        word[61:48] = roi[p][e];
        word[62] = sat[p][e];
        word[63] = link_err[p][e];
        result[1+n] = word;
      end
    end
    crc = bcp_crc9(result);
    result[9] = 0;
    result[9][31:0] = crc;
    result[9][32] = objects > 8;
    result[9][44:33] = zeroed;
    result[9][54:45] = strip_zeroed;
    info.overflow = objects > 8;
    info.objects = objects;
    info_q.push_back(info);
  endfunction

  static function int unsigned sort_key(int g, int group_obj[32], int unsigned em_et[16][8],
                                        int unsigned tau_et[16][8], bit tau_hit[16][8]);
    int p = group_obj[g] / 8;
    int e = group_obj[g] % 8;
    return tau_hit[p][e] ? tau_et[p][e] : em_et[p][e];
  endfunction
endclass
