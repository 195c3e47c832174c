// expected behaviour of the pulse processor at its ports, advanced one clock cycle at a time
class pulse_model;
  // outputs of the cycle being compared
  bit [63:0] out_data;
  bit out_valid;
  bit out_sof;

  int frames_sent;
  int frames_marked;
  int frames_dropped;
  int hits[string];

  // coverage items for the bench's covergroups: {kind, value}
  int cover_et[$];
  int cover_bad[$];
  int cover_commit[$];

  // timing
  bit phase_set;
  int phase;
  bit resync_wanted;
  bit cur_seen;
  bit cur_bcr;
  bit next_seen;
  bit next_bcr;
  bit numbered;
  int last_bunch;
  bit after_restart;
  bit record_due;
  int closed_bunch;
  bit inherit;
  int inherit_bunch;
  longint arm_cycle;
  longint spy_arm_cycle;
  pulse_crossing open;
  pulse_crossing xing[$];

  // sample slots
  pulse_crossing slot;
  pulse_crossing slot_next[$];
  bit any_slot;
  bit last_played;
  int play_index;
  int pattern;
  bit play_active;

  // frame slots
  longint frame_start[$];
  int frame_index[$];
  longint last_sent;
  longint out_start;
  bit [63:0] out_frame[10];
  bit count_marked;
  bit count_dropped;

  // tables and commit
  pulse_tables shadow;
  pulse_tables active;
  bit phase_bad_next;
  bit armed;
  bit pending;
  bit [11:0] commit_target;
  int target;
  int target_index;
  int commits;

  // registers and counters
  bit [31:0] scratch;
  int timing_errors;
  int bad_crossings;
  int marked_frames;
  int dropped_frames;
  bit [3:0] error_status;
  int count_timing;
  bit count_bad;

  // playback and spy
  bit play_ctrl;
  int play_length;
  bit [63:0] play_buf[PLAY_WORDS];
  bit [31:0] hold;
  spy_state_t spy_state;
  int spy_start;
  int spy_crossings;
  int spy_first;
  int spy_last;
  bit spy_done;
  int spy_count;
  int spy_bunch;
  bit [63:0] spy_sample[SPY_SAMPLE_WORDS];
  bit [63:0] spy_frame[SPY_FRAME_WORDS];

  model_event_t events[$];
  longint now;

  function new();
    reset();
  endfunction

  function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function int hit_count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  function void reset();
    phase_set = 0;
    phase = 0;
    resync_wanted = 0;
    cur_seen = 0;
    cur_bcr = 0;
    next_seen = 0;
    next_bcr = 0;
    numbered = 0;
    last_bunch = 0;
    after_restart = 0;
    record_due = 0;
    closed_bunch = 0;
    inherit = 0;
    inherit_bunch = 0;
    arm_cycle = 0;
    spy_arm_cycle = 0;
    open = null;
    xing.delete();
    slot = null;
    slot_next.delete();
    any_slot = 0;
    last_played = 0;
    play_index = 0;
    pattern = 0;
    play_active = 0;
    frame_start.delete();
    frame_index.delete();
    last_sent = -1000;
    out_start = -1000;
    count_marked = 0;
    count_dropped = 0;
    shadow = new();
    active = new();
    phase_bad_next = 0;
    armed = 0;
    pending = 0;
    commit_target = 0;
    target = 0;
    target_index = -1;
    commits = 0;
    scratch = 0;
    timing_errors = 0;
    bad_crossings = 0;
    marked_frames = 0;
    dropped_frames = 0;
    error_status = 0;
    play_ctrl = 0;
    play_length = 1;
    foreach (play_buf[i]) play_buf[i] = 0;
    hold = 0;
    spy_state = SPY_IDLE;
    spy_start = 0;
    spy_crossings = 1;
    spy_first = 0;
    spy_last = 0;
    spy_done = 0;
    spy_count = 0;
    spy_bunch = 0;
    foreach (spy_sample[i]) spy_sample[i] = 0;
    foreach (spy_frame[i]) spy_frame[i] = 0;
    events.delete();
    out_data  = 0;
    out_valid = 0;
    out_sof   = 0;
  endfunction

  function void schedule(longint cycle, int kind, int index);
    model_event_t entry;
    entry.cycle = cycle;
    entry.kind  = kind;
    entry.index = index;
    events.push_back(entry);
  endfunction

  function longint filter_at(int k, int channel);
    pulse_tables t = xing[k].tables;
    longint f = 0;
    for (int tap = 0; tap < 5; tap++)
    f += longint'(t.tap(channel, tap)) * xing[k-2+tap].sample(channel);
    return f;
  endfunction

  // channel et of output crossing n, whose window n - 4 to n + 3 is clean and in one run
  function int channel_et(int n, int channel);
    int x[8];
    longint f[3];
    bit sat[8];
    bit chosen;
    bit at_start;
    bit near;
    bit peak;
    longint excess;
    longint q;
    int et;
    pulse_tables t;

    for (int k = 0; k < 8; k++) begin
      x[k]   = xing[n-4+k].sample(channel);
      sat[k] = x[k] == 1023;
    end
    // f(n - 1), f(n), f(n + 1), each with the coefficients of its own output crossing
    for (int d = 0; d < 3; d++) f[d] = filter_at(n - 1 + d, channel);
    peak = f[1] > f[0] && f[1] >= f[2];

    // x index of crossing n + d is 4 + d
    chosen = 0;
    at_start = 0;
    if (sat[4] && !sat[3] && !sat[2] && !sat[1]) begin
      t = xing[n].tables;
      chosen = x[3] > t.sat_high[channel] && x[2] > t.sat_low[channel];
      at_start = chosen;
      if (chosen) hit("sat_chosen_at_start");
    end
    if (sat[3] && !sat[2] && !sat[1] && !sat[0]) begin
      t = xing[n-1].tables;
      if (!(x[2] > t.sat_high[channel] && x[1] > t.sat_low[channel])) begin
        chosen = 1;
        hit("sat_chosen_after_start");
      end
    end
    near = sat[2] || sat[3] || sat[4] || sat[5] || sat[6];

    t = xing[n].tables;
    if (!t.enable[channel]) begin
      if (chosen || (peak && !near)) hit("masked_pulse");
      cover_et.push_back(6);
      return 0;
    end
    if (chosen) begin
      cover_et.push_back(at_start ? 3 : 4);
      return 1023;
    end
    if (near) begin
      if (peak) begin
        hit("peak_suppressed_by_sat");
        cover_et.push_back(5);
      end
      return 0;
    end
    if (!peak) return 0;

    if (f[1] == f[2]) hit("flat_top");
    excess = f[1] - longint'($signed(t.pedestal[channel]));
    if (excess < 0) begin
      excess = 0;
      hit("f_below_pedestal");
    end
    q  = (excess * t.gain[channel]) >> 12;
    et = q > 1023 ? 1023 : int'(q);
    if (q == 1023) hit("et_at_1023");
    if (q > 1023) hit("et_above_1023");
    if (et != 0 && et == t.noise_cut[channel]) hit("noise_cut_at");
    if (et != 0 && et + 1 == t.noise_cut[channel]) hit("noise_cut_above");
    if (et != 0 && et == t.noise_cut[channel] + 1) hit("noise_cut_below");
    if (et < t.noise_cut[channel]) begin
      cover_et.push_back(2);
      return 0;
    end
    cover_et.push_back(q > 1023 ? 7 : 1);
    hit("peak");
    return et;
  endfunction

  function bit same_run(int k, int n);
    int low = k < n ? k : n;
    int high = k < n ? n : k;
    if (k < 0) return 0;
    for (int i = low + 1; i <= high; i++) if (xing[i].run_start) return 0;
    return 1;
  endfunction

  function void compute_frame(int n);
    pulse_crossing c = xing[n];
    bit marked = c.coef_mark;
    int et;
    bit [31:0] crc;

    for (int k = n - 4; k <= n + 3; k++) begin
      if (k < 0 || !same_run(k, n)) marked = 1;
      else if (xing[k].bad) marked = 1;
    end
    for (int k = n - 5; k <= n + 4; k++) begin
      if (k >= 0 && k < xing.size() && xing[k].bad) cover_bad.push_back(k - n);
    end

    foreach (c.frame[w]) c.frame[w] = 0;
    c.frame[0] = 64'(c.bunch);
    if (!marked) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        et = channel_et(n, ch);
        c.frame[1+ch/6][10*(ch%6)+:10] = 10'(et);
        if (et != 0 && target_index >= 0 && n - target_index >= -2 && n - target_index <= 1)
          cover_commit.push_back(n - target_index);
      end
    end
    crc = frame_crc(c.frame);
    c.frame[9] = {32'd0, marked ? ~crc : crc};
    c.frame_marked = marked;
    c.frame_known = 1;
  endfunction

  // link outputs of cycle t, from the state at the end of cycle t - 1
  function void predict(longint t, output bit [63:0] data, output bit valid, output bit sof);
    int m;
    int n;

    count_marked  = 0;
    count_dropped = 0;
    if (frame_start.size() != 0 && frame_start[0] == t) begin
      m = frame_index.pop_front();
      void'(frame_start.pop_front());
      if (m >= 3) begin
        n = m - 3;
        compute_frame(n);
        if (t - last_sent < 10) begin
          xing[n].frame_dropped = 1;
          count_dropped = 1;
          frames_dropped++;
          hit("slot_dropped");
          if (!xing[n].frame_marked) hit("model_dropped_unmarked");
        end else begin
          last_sent = t;
          out_start = t;
          out_frame = xing[n].frame;
          count_marked = xing[n].frame_marked;
          frames_sent++;
          if (count_marked) frames_marked++;
        end
      end
    end
    out_valid = t - out_start >= 0 && t - out_start < 10;
    out_sof = out_valid && t == out_start;
    out_data = out_valid ? out_frame[t-out_start] : 64'd0;
    data = out_data;
    valid = out_valid;
    sof = out_sof;
  endfunction

  // a read returns what the register holds in its handshake cycle. A counter that counts in
  // cycle t, or a flag that is set there, reads the new value from cycle t + 1
  function void read_reg(bit [15:0] addr_in, output bit [1:0] resp, output bit [31:0] data);
    bit [15:0] addr = {addr_in[15:2], 2'b00};
    int channel;
    int word;

    resp = OKAY;
    data = 0;
    if (addr >= CHANNEL_BASE && addr < CHANNEL_BASE + 16'h600) begin
      channel = (addr - CHANNEL_BASE) / 32;
      case (addr[4:0])
        5'h00:   data = {2'b00, shadow.coef[channel]};
        5'h04:   data = {13'd0, shadow.pedestal[channel]};
        5'h08:   data = {6'd0, shadow.noise_cut[channel], 4'd0, shadow.gain[channel]};
        5'h0C:   data = {6'd0, shadow.sat_high[channel], 6'd0, shadow.sat_low[channel]};
        5'h10:   data = {31'd0, shadow.enable[channel]};
        default: resp = SLVERR;
      endcase
      return;
    end
    if (addr >= PLAY_BUF && addr < PLAY_BUF + 16'(8 * PLAY_WORDS)) begin
      if (play_ctrl || play_active) begin
        resp = SLVERR;
        hit("play_buf_refused");
      end else begin
        word = (addr - PLAY_BUF) / 8;
        data = addr[2] ? play_buf[word][63:32] : play_buf[word][31:0];
      end
      return;
    end
    if ((addr >= SPY_SAMPLE && addr < SPY_SAMPLE + 16'(8 * SPY_SAMPLE_WORDS))
        || (addr >= SPY_FRAME && addr < SPY_FRAME + 16'(8 * SPY_FRAME_WORDS))) begin
      if (spy_state == SPY_RUNNING) begin
        resp = SLVERR;
        hit("spy_read_refused");
      end else if (addr < SPY_FRAME) begin
        word = (addr - SPY_SAMPLE) / 8;
        data = addr[2] ? spy_sample[word][63:32] : spy_sample[word][31:0];
      end else begin
        word = (addr - SPY_FRAME) / 8;
        data = addr[2] ? spy_frame[word][63:32] : spy_frame[word][31:0];
      end
      return;
    end
    case (addr)
      ID: data = 32'h42435050;
      VERSION: data = 32'h00010000;
      CONTROL, COMMIT_CTRL, SPY_CTRL: data = 0;
      STATUS: data = {29'd0, pending, armed, phase_set};
      BUNCH: data = 32'(last_bunch);
      TIMING_ERRORS: data = 32'(timing_errors);
      COMMIT_TARGET: data = {20'd0, commit_target};
      COMMIT_STATUS: data = {16'd0, 8'(commits), 6'd0, pending, armed};
      ERROR_STATUS: data = {28'd0, error_status};
      BAD_CROSSINGS: data = 32'(bad_crossings);
      MARKED_FRAMES: data = 32'(marked_frames);
      DROPPED_FRAMES: data = 32'(dropped_frames);
      SAMPLE_PHASE: data = {28'd0, shadow.sample_phase};
      SCRATCH: data = scratch;
      PLAY_CTRL: data = {31'd0, play_ctrl};
      PLAY_STATUS: data = {31'd0, play_active};
      PLAY_LENGTH: begin
        if (play_ctrl || play_active) resp = SLVERR;
        else data = 32'(play_length);
      end
      SPY_START: data = 32'(spy_start);
      SPY_CROSSINGS: data = 32'(spy_crossings);
      SPY_STATUS:
      data = {
        4'd0,
        12'(spy_bunch),
        3'd0,
        5'(spy_count),
        5'd0,
        spy_done,
        spy_state == SPY_RUNNING,
        spy_state == SPY_ARMED || spy_state == SPY_FOUND
      };
      default: resp = SLVERR;
    endcase
  endfunction

  // answer of a register write, against the state of the cycle; the effect is applied later
  function bit [1:0] write_resp(bit [15:0] addr_in, bit [31:0] data);
    bit [15:0] addr = {addr_in[15:2], 2'b00};
    bit spy_busy = spy_state != SPY_IDLE;

    if (addr >= CHANNEL_BASE && addr < CHANNEL_BASE + 16'h600) begin
      if (addr[4:0] > 5'h10) return SLVERR;
      if (pending) begin
        hit("shadow_write_refused");
        return SLVERR;
      end
      return OKAY;
    end
    if (addr >= PLAY_BUF && addr < PLAY_BUF + 16'(8 * PLAY_WORDS)) begin
      if (play_ctrl || play_active) begin
        hit("play_buf_refused");
        return SLVERR;
      end
      return OKAY;
    end
    if ((addr >= SPY_SAMPLE && addr < SPY_SAMPLE + 16'(8 * SPY_SAMPLE_WORDS))
        || (addr >= SPY_FRAME && addr < SPY_FRAME + 16'(8 * SPY_FRAME_WORDS)))
      return SLVERR;
    case (addr)
      CONTROL, ERROR_STATUS, SCRATCH, PLAY_CTRL: return OKAY;
      TIMING_ERRORS, BAD_CROSSINGS, MARKED_FRAMES, DROPPED_FRAMES: return OKAY;
      COMMIT_TARGET: return pending ? SLVERR : OKAY;
      COMMIT_CTRL: begin
        case (data[1:0])
          2'b01: begin
            if (pending) hit("arm_refused_pending");
            else if (!phase_set) hit("arm_refused_phase");
            else if (commit_target > BUNCHES - 1) hit("arm_refused_range");
            else if ((int'(commit_target) - last_bunch + BUNCHES) % BUNCHES < 2)
              hit("arm_refused_near");
            else return OKAY;
            return SLVERR;
          end
          2'b10: begin
            if (!pending) return OKAY;
            if (armed) return OKAY;
            hit("cancel_refused");
            return SLVERR;
          end
          2'b11:   return SLVERR;
          default: return OKAY;
        endcase
      end
      SAMPLE_PHASE: begin
        if (pending) return SLVERR;
        return data <= 9 ? OKAY : SLVERR;
      end
      PLAY_LENGTH: begin
        if (play_ctrl || play_active) return SLVERR;
        return data >= 1 && data <= 25 ? OKAY : SLVERR;
      end
      SPY_CTRL: begin
        if (data[1:0] == 2'b11) return SLVERR;
        if (data[0] && spy_busy) begin
          hit("spy_arm_refused");
          return SLVERR;
        end
        return OKAY;
      end
      SPY_START: return !spy_busy && data <= BUNCHES - 1 ? OKAY : SLVERR;
      SPY_CROSSINGS: return !spy_busy && data >= 1 && data <= 25 ? OKAY : SLVERR;
      default: return SLVERR;
    endcase
  endfunction

  function void write_apply(longint t, bit [15:0] addr_in, bit [31:0] data);
    bit [15:0] addr = {addr_in[15:2], 2'b00};
    int channel;
    int word;

    if (addr >= CHANNEL_BASE && addr < CHANNEL_BASE + 16'h600) begin
      channel = (addr - CHANNEL_BASE) / 32;
      case (addr[4:0])
        5'h00:   shadow.coef[channel] = data[29:0];
        5'h04:   shadow.pedestal[channel] = data[18:0];
        5'h08: begin
          shadow.gain[channel] = data[11:0];
          shadow.noise_cut[channel] = data[25:16];
        end
        5'h0C: begin
          shadow.sat_low[channel]  = data[9:0];
          shadow.sat_high[channel] = data[25:16];
        end
        default: shadow.enable[channel] = data[0];
      endcase
      return;
    end
    if (addr >= PLAY_BUF && addr < PLAY_BUF + 16'(8 * PLAY_WORDS)) begin
      word = (addr - PLAY_BUF) / 8;
      if (addr[2]) play_buf[word] = {data, hold};
      else hold = data;
      return;
    end
    case (addr)
      CONTROL: if (data[0]) resync_wanted = 1;
      TIMING_ERRORS: timing_errors = 0;
      BAD_CROSSINGS: bad_crossings = 0;
      MARKED_FRAMES: marked_frames = 0;
      DROPPED_FRAMES: dropped_frames = 0;
      ERROR_STATUS: error_status &= ~data[3:0];
      SCRATCH: scratch = data;
      COMMIT_TARGET: commit_target = data[11:0];
      COMMIT_CTRL:
      if (data[1:0] == 2'b01) begin
        armed = 1;
        pending = 1;
        arm_cycle = t;
        target = commit_target;
        hit("commit_armed");
      end
      SAMPLE_PHASE: shadow.sample_phase = data[3:0];
      PLAY_CTRL: play_ctrl = data[0];
      PLAY_LENGTH: play_length = data;
      SPY_START: spy_start = data;
      SPY_CROSSINGS: spy_crossings = data;
      SPY_CTRL:
      if (data[0]) begin
        spy_state = SPY_ARMED;
        spy_arm_cycle = t;
        spy_done = 0;
        spy_count = 0;
        spy_bunch = 0;
        hit("spy_armed");
      end else if (data[1]) begin
        spy_stop(t);
      end
      default: ;
    endcase
  endfunction

  // STOP with handshake t, acting in t + 1. The first sample word of crossing x is taken as
  // stored in cycle P0(x) + 11, where a capture starts running, so crossings that began by
  // cycle t - 10 are kept.
  function void spy_stop(longint t);
    int last = -1;

    if (spy_state == SPY_ARMED || spy_state == SPY_FOUND) begin
      spy_state = SPY_IDLE;
      hit("spy_stop_armed");
      return;
    end
    if (spy_state != SPY_RUNNING) return;
    foreach (xing[i]) if (i >= spy_first && xing[i].p0 + 11 <= t + 1) last = i;
    if (last >= spy_first && last < spy_last) spy_last = last;
    hit("spy_stop_running");
  endfunction

  // the crossing's spy words, stored with its frame
  function void spy_store(int x);
    int i = x - spy_first;
    pulse_crossing c = xing[x];

    for (int w = 0; w < 8; w++) begin
      spy_sample[8*i+w] = {1'b0, c.played, c.sof[w] && c.valid[w], c.valid[w], c.word[w][59:0]};
    end
    for (int j = 0; j < 10; j++) spy_frame[10*i+j] = c.frame_dropped ? 64'd0 : c.frame[j];
    if (c.frame_marked || c.frame_dropped) spy_frame[10*i+9][32] = 1;
    if (c.frame_dropped) spy_frame[10*i+9][33] = 1;
    spy_count = i + 1;
    if (x == spy_last) begin
      spy_state = SPY_IDLE;
      spy_done  = 1;
      hit("spy_done");
    end
  endfunction

  function void commit(pulse_crossing c);
    pulse_tables next = shadow.copy();

    if (!next.same_coefs(active)) begin
      c.coef_mark = 1;
      if (c.index > 0) xing[c.index-1].coef_mark = 1;
      hit("commit_coef_change");
    end
    if (next.sample_phase != active.sample_phase) begin
      c.bad = 1;
      c.bad_phase = 1;
      phase_bad_next = 1;
      hit("commit_phase_change");
    end
    active = next;
    c.tables = active;
    armed = 0;
    target_index = c.index;
    hit("commit_target");
  endfunction

  // a crossing is closed at the end of P0 + 5, where its timing errors count
  function void close_crossing();
    if (!cur_seen) begin
      count_timing++;
      hit("missing_strobe");
    end
    closed_bunch = cur_bcr ? 0 :
        (inherit ? inherit_bunch : (numbered ? (last_bunch + 1) % BUNCHES : 0));
    if (cur_bcr && numbered && last_bunch != BUNCHES - 1) begin
      if (after_restart) hit("bcr_move_after_restart");
      else begin
        count_timing++;
        hit("bcr_move");
      end
    end
    after_restart = 0;
    record_due = 1;
  endfunction

  // and recorded in cycle P0 + 6 unless a restarting strobe comes there
  function void record(longint t);
    pulse_crossing c = open;
    int bunch = closed_bunch;

    open = null;
    record_due = 0;
    inherit = 0;
    numbered = 1;
    last_bunch = bunch;

    c.index = xing.size();
    c.bunch = bunch;
    c.tables = active;
    xing.push_back(c);
    if (phase_bad_next) begin
      c.bad = 1;
      c.bad_phase = 1;
      phase_bad_next = 0;
    end
    if (armed && bunch == target && t >= arm_cycle + 2) commit(c);
    if (pending && !armed && c.index == target_index + 3) schedule(c.p0 + 31, EV_COMMIT_DONE, 0);
    if (spy_state == SPY_ARMED && bunch == spy_start && t >= spy_arm_cycle + 2) begin
      spy_state = SPY_FOUND;
      spy_first = c.index;
      spy_last  = c.index + spy_crossings - 1;
      schedule(c.p0 + 10, EV_SPY_RUN, c.index);
    end
    if ((spy_state == SPY_FOUND || spy_state == SPY_RUNNING) && c.index - 3 >= spy_first)
      schedule(c.p0 + 31, EV_SPY_STORE, c.index - 3);
    schedule(c.p0 + 20, EV_BAD_COUNT, c.index);
    frame_start.push_back(c.p0 + 22);
    frame_index.push_back(c.index);
  endfunction

  function void begin_crossing(longint t, bit run_start);
    open = new();
    open.p0 = t;
    open.run_start = run_start;
    open.sp = active.sample_phase;
    open.slot_start = t + open.sp;
    slot_next.push_back(open);
  endfunction

  // port slot words that never came are missing
  function void end_slot(longint t);
    int seen = int'(t - slot.slot_start);
    if (!slot.played && seen < 8) begin
      slot.bad = 1;
      slot.bad_missing = 1;
    end
    slot = null;
  endfunction

  // a stray strobe counts a timing error in its own cycle, a missing strobe and a bcr that moves
  // the count in cycle P0 + 5, as in Burnisher-CP's timing
  function void timing_step(longint t, bit strobe, bit bcr);
    bit restart = strobe && (!phase_set || resync_wanted);
    int ph;
    pulse_crossing last;

    if (restart) begin
      if (phase_set) begin
        after_restart = 1;
        hit($sformatf("resync_phase%0d", phase));
        // a crossing ended in phases 1 to 6 is never recorded, and the new one takes its number
        if (phase >= 1 && phase <= 6) begin
          if (open.slot_started) hit("resync_drops_started_slot");
          if (phase == 6) begin
            inherit = 1;
            inherit_bunch = closed_bunch;
            record_due = 0;
            hit("resync_drops_closed");
          end
          if (slot == open) slot = null;
          open = null;
        end
        if (phase >= 7) begin
          last = xing[xing.size()-1];
          last.bad = 1;
          last.bad_shortened = 1;
          hit("resync_shortens");
        end
        // the slot in progress ends at the restarting strobe
        if (slot != null) begin
          if (t <= slot.slot_start + 7) begin
            slot.bad = 1;
            slot.bad_cut = 1;
            hit($sformatf("resync_cuts_slot_sp%0d", slot.sp));
          end
          slot = null;
        end
        foreach (slot_next[i]) begin
          if (slot_next[i].index >= 0) begin
            slot_next[i].bad = 1;
            slot_next[i].bad_cut = 1;
          end
        end
        slot_next.delete();
      end
      cur_seen = 0;
      cur_bcr = 0;
      next_seen = 0;
      next_bcr = 0;
      ph = 0;
      begin_crossing(t, 1);
    end else begin
      ph = phase;
      if (phase_set && ph == 0) begin
        cur_seen  = next_seen;
        cur_bcr   = next_bcr;
        next_seen = 0;
        next_bcr  = 0;
        begin_crossing(t, 0);
      end
    end

    if (phase_set || restart) begin
      if (strobe) begin
        if (ph <= 5) begin
          cur_seen = 1;
          cur_bcr |= bcr;
        end else begin
          next_seen = 1;
          next_bcr |= bcr;
        end
        if (!restart && ph != 0) begin
          count_timing++;
          hit($sformatf("strobe_phase%0d", ph));
        end
      end
      if (ph == 5) close_crossing();
      phase_set = 1;
      phase = (ph + 1) % 10;
    end
    if (strobe) resync_wanted = 0;
  endfunction

  function void sample_step(longint t, bit [63:0] data, bit valid, bit sof);
    int i;
    bit [63:0] word;

    if (slot_next.size() != 0 && slot_next[0].slot_start == t) begin
      if (slot != null) end_slot(t);
      slot = slot_next.pop_front();
      slot.slot_started = 1;
      slot.played = play_ctrl;
      if (any_slot && slot.played != last_played) begin
        slot.run_start = 1;
        hit(slot.played ? "play_switch_on" : "play_switch_off");
      end
      if (slot.played && !(any_slot && last_played)) play_index = 0;
      if (slot.played) begin
        pattern = play_index;
        play_index = (play_index + 1) % play_length;
      end
      any_slot = 1;
      last_played = slot.played;
      play_active = slot.played;
    end
    if (slot == null) return;

    i = int'(t - slot.slot_start);
    if (slot.played) begin
      if (i < 8) begin
        slot.word[i]  = play_buf[8*pattern+i];
        slot.valid[i] = 1;
        slot.sof[i]   = i == 0;
      end
    end else if (i < 8) begin
      slot.valid[i] = valid;
      slot.sof[i]   = valid && sof;
      slot.word[i]  = valid ? {4'd0, data[59:0]} : 64'd0;
      if (!valid) begin
        slot.bad = 1;
        slot.bad_missing = 1;
      end else if (sof != (i == 0)) begin
        slot.bad = 1;
        slot.bad_sof = 1;
      end
    end else if (valid) begin
      slot.bad = 1;
      slot.bad_extra = 1;
    end
    if (i == 9) slot = null;
  endfunction

  function void event_step(longint t);
    model_event_t  due[$];
    pulse_crossing c;

    for (int i = 0; i < events.size(); i++) begin
      if (events[i].cycle == t) begin
        due.push_back(events[i]);
        events.delete(i);
        i--;
      end
    end
    foreach (due[i]) begin
      case (due[i].kind)
        EV_BAD_COUNT: begin
          c = xing[due[i].index];
          if (c.bad) begin
            count_bad = 1;
            if (c.bad_missing) hit("bad_missing");
            if (c.bad_sof) hit("bad_sof");
            if (c.bad_extra) hit("bad_extra");
            if (c.bad_shortened) hit("bad_shortened");
            if (c.bad_cut) hit("bad_cut");
            if (c.bad_phase) hit("bad_phase");
          end
        end
        EV_COMMIT_DONE: begin
          if (pending && !armed) begin
            pending = 0;
            commits = (commits + 1) % 256;
            hit("commit_done");
          end
        end
        EV_SPY_RUN: begin
          if (spy_state == SPY_FOUND && spy_first == due[i].index) begin
            spy_state = SPY_RUNNING;
            spy_bunch = xing[spy_first].bunch;
          end
        end
        EV_SPY_STORE: begin
          if (spy_state == SPY_RUNNING && due[i].index >= spy_first && due[i].index <= spy_last)
            spy_store(due[i].index);
        end
        default: ;
      endcase
    end
  endfunction

  // one clock cycle: reset or the timing, sample and register inputs sampled at its edge
  function void step(longint t, bit rst_n, bit strobe, bit bcr, bit [63:0] sample_data,
                     bit sample_valid, bit sample_sof, bit write, bit [15:0] waddr,
                     bit [31:0] wdata, bit read, bit [15:0] raddr, output bit [1:0] wresp,
                     output bit [1:0] rresp, output bit [31:0] rdata);
    bit [15:0] wa = {waddr[15:2], 2'b00};

    now   = t;
    wresp = OKAY;
    rresp = OKAY;
    rdata = 0;
    if (!rst_n) begin
      reset();
      return;
    end
    count_timing = 0;
    count_bad = 0;

    if (record_due && !(strobe && resync_wanted)) record(t);
    if (read) read_reg(raddr, rresp, rdata);
    if (write) begin
      wresp = write_resp(waddr, wdata);
      // a cancel acts before the record of this cycle
      if (wresp == OKAY && wa == COMMIT_CTRL && wdata[1:0] == 2'b10 && armed) begin
        armed   = 0;
        pending = 0;
        hit("cancel");
      end
    end

    timing_step(t, strobe, bcr);
    if (phase_set) sample_step(t, sample_data, sample_valid, sample_sof);
    event_step(t);

    if (write && wresp == OKAY) write_apply(t, waddr, wdata);

    repeat (count_timing) if (timing_errors < 65535) timing_errors++;
    if (count_bad && bad_crossings < 65535) bad_crossings++;
    if (count_marked && marked_frames < 65535) marked_frames++;
    if (count_dropped && dropped_frames < 65535) dropped_frames++;
    error_status |= {count_dropped, count_marked, count_bad, count_timing != 0};
  endfunction
endclass
