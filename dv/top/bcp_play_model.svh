typedef class bcp_ro_model;

localparam int BCP_PLAY_LINKS = 24;
localparam int BCP_FIRST_SIDE_INPUT = 22;

class bcp_play_slot;
  longint unsigned cycle;
  int unsigned bunch;
  int unsigned seq;
  bit enable;
  bit raw;
  bit dropped;
  bit resync_after_drop;
endclass

// one switch of a link between its port and playback, for the tests
class bcp_play_switch;
  int link;
  bit to_play;
  int unsigned bunch;
  int unsigned seq;
  longint unsigned cycle;
endclass

typedef enum int {
  PLAY_COVER_SWITCH_ON,
  PLAY_COVER_SWITCH_OFF,
  PLAY_COVER_DROP,
  PLAY_COVER_DROP_RESYNC,
  PLAY_COVER_RAW_FRAME,
  PLAY_COVER_REFUSED,
  PLAY_COVER_SPY_STOP_ARMED,
  PLAY_COVER_SPY_STOP_RUNNING,
  PLAY_COVER_SPY_COMPLETE,
  PLAY_COVER_SPY_SKIPPED_START,
  PLAY_COVER_STRIP_PLAYED,
  PLAY_COVER_STRIP_RAW,
  PLAY_COVER_STRIP_SWITCH_OFF,
  PLAY_COVER_SPY_STRIPS
} bcp_play_cover_e;

// register of the playback and spy regions that an address reaches
typedef enum int {
  PLAY_REG_NONE,
  PLAY_REG_ENABLE,
  PLAY_REG_RAW,
  PLAY_REG_ACTIVE,
  PLAY_REG_LENGTH,
  PLAY_REG_DELAY,
  PLAY_REG_SPY_START,
  PLAY_REG_SPY_CROSSINGS,
  PLAY_REG_SPY_CTRL,
  PLAY_REG_SPY_STATUS,
  PLAY_REG_BUFFER,
  PLAY_REG_SPY_BUFFER
} bcp_play_reg_e;

class bcp_play_model;
  localparam bit [17:0] Base = 18'h10000;
  localparam bit [17:0] StripBase = 18'h20000;
  localparam bit [17:0] SideBase = 18'h30000;
  localparam int Links = BCP_PLAY_LINKS;
  localparam int SideInputs = 2;
  localparam int unsigned SideReleaseOffset = 39;

  // side delay of each crossing, from the readout model
  bcp_ro_model ro;

  // playback registers and buffers
  bcp_word_t buffer[Links][256];
  int unsigned length[Links];
  int unsigned delay[Links];
  bit [31:0] holding;
  bit [Links-1:0] enable, raw, active;

  // per-link playback state
  bit source[Links];
  bcp_play_slot slots[Links][$];
  longint unsigned last_kept[Links];
  bit have_kept[Links];
  longint unsigned last_played[Links];
  bit have_played[Links];
  int unsigned sampled_side_delay;
  bit resync_due[Links];
  int unsigned next_frame[Links];
  bcp_word_t frame[Links][10];
  int position[Links];
  bit [Links-1:0] active_set, active_clear;
  bcp_xing records[$];

  // transfers to the region: acting in H + 1, writing from H + 2
  bcp_axil_txn acting[$];
  bcp_axil_txn writing[$];

  // spy registers and state
  int unsigned spy_start, spy_crossings;
  bcp_word_t spy_buffer[Links][256];
  bit spy_armed;
  longint unsigned spy_arm_cycle;
  int unsigned spy_target;
  bit spy_start_known;
  int unsigned spy_start_seq;
  bit spy_capturing;
  bit spy_finished;
  int unsigned spy_seq[$];
  int unsigned spy_bunch[$];
  longint unsigned spy_release[$];
  bit spy_stopped;
  bit spy_start_skipped;
  bit [7:0] spy_version[$];
  longint unsigned side_spy_until;
  bit side_spy_hold;
  int unsigned side_spy_stored, side_spy_unmatched;

  // what happened, for the tests and coverage
  bcp_play_switch switch_log[$];
  int unsigned frame_index[Links][int unsigned];
  int unsigned played[Links], drops[Links], drop_resyncs[Links], raw_frames[Links];
  int unsigned enable_samples[Links];
  int unsigned drops_playing[Links], drops_switching[Links], discards[Links];
  longint unsigned active_change_cycle[$];
  bit [Links-1:0] active_change_value[$];
  int unsigned raw_bunches[Links][$];
  int unsigned spy_strip_crossings;
  int unsigned side_delay_drops[Links];
  int unsigned refusals, unchecked;
  longint unsigned p0_of_bunch[int unsigned];
  int unsigned cover_q[$];
  bit trace;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (buffer[i, a]) buffer[i][a] = 0;
    foreach (spy_buffer[i, a]) spy_buffer[i][a] = 0;
    foreach (length[i]) begin
      length[i] = 1;
      delay[i]  = 0;
      source[i] = 0;
      slots[i].delete();
      have_kept[i] = 0;
      have_played[i] = 0;
      resync_due[i] = 0;
      next_frame[i] = 0;
      position[i] = 10;
    end
    holding = 0;
    sampled_side_delay = 0;
    enable = 0;
    raw = 0;
    active = 0;
    active_set = 0;
    active_clear = 0;
    active_change_cycle.delete();
    active_change_value.delete();
    records.delete();
    acting.delete();
    writing.delete();
    spy_start = 0;
    spy_crossings = 1;
    spy_armed = 0;
    spy_start_known = 0;
    spy_capturing = 0;
    spy_finished = 0;
    spy_seq.delete();
    spy_bunch.delete();
    spy_release.delete();
    spy_version.delete();
    side_spy_hold = 0;
  endfunction

  function void on_handshake(bcp_axil_txn t);
    acting.push_back(t);
  endfunction

  function void on_record(bcp_xing x);
    records.push_back(x);
    p0_of_bunch[x.bunch] = x.p0_cycle;
    if (spy_armed && !spy_start_known && x.p0_cycle + 6 >= spy_arm_cycle + 2 && x.bunch == spy_target) begin
      spy_start_known = 1;
      spy_start_seq   = x.seq;
    end
  endfunction

  // writes accepted in H + 1 change the state from H + 2
  function void begin_cycle(longint unsigned now);
    bit [Links-1:0] next = (active & ~active_clear) | active_set;
    if (next != active) begin
      active_change_cycle.push_back(now);
      active_change_value.push_back(next);
    end
    active = next;
    active_set = 0;
    active_clear = 0;
    while (writing.size() > 0 && writing[0].accept_cycle + 2 <= now)
    apply_write(writing.pop_front());
  endfunction

  // strip link j has the per-link registers of a tower link at base 0x20000, as link 12 + j, and
  // side input k those at base 0x30000, as link 22 + k
  static function bcp_play_reg_e locate(bit [17:0] addr, output int link, output int word);
    bit side = addr >= SideBase;
    bit strip = addr >= StripBase && !side;
    bit [17:0] a = {addr[17:2], 2'b00} - (side ? SideBase : strip ? StripBase : Base);
    int count = side ? SideInputs : strip ? BCP_STRIP_LINKS : BCP_TOWER_LINKS;
    int first = side ? BCP_FIRST_SIDE_INPUT : strip ? BCP_TOWER_LINKS : 0;
    strip |= side;
    link = 0;
    word = 0;
    if (!strip && a == 18'h000) return PLAY_REG_ENABLE;
    if (!strip && a == 18'h004) return PLAY_REG_RAW;
    if (!strip && a == 18'h008) return PLAY_REG_ACTIVE;
    if (!strip && a == 18'h100) return PLAY_REG_SPY_START;
    if (!strip && a == 18'h104) return PLAY_REG_SPY_CROSSINGS;
    if (!strip && a == 18'h108) return PLAY_REG_SPY_CTRL;
    if (!strip && a == 18'h10C) return PLAY_REG_SPY_STATUS;
    if (a >= 18'h040 && a < 18'h040 + 4 * count) begin
      link = first + (a - 18'h040) / 4;
      return PLAY_REG_LENGTH;
    end
    if (a >= 18'h080 && a < 18'h080 + 4 * count) begin
      link = first + (a - 18'h080) / 4;
      return PLAY_REG_DELAY;
    end
    if (a >= 18'h4000 && a < 18'h4000 + 18'h800 * count) begin
      link = first + (a - 18'h4000) / 18'h800;
      word = ((a - 18'h4000) % 18'h800) / 8;
      return PLAY_REG_BUFFER;
    end
    if (a >= 18'hA000 && a < 18'hA000 + 18'h800 * count) begin
      link = first + (a - 18'hA000) / 18'h800;
      word = ((a - 18'hA000) % 18'h800) / 8;
      return PLAY_REG_SPY_BUFFER;
    end
    return PLAY_REG_NONE;
  endfunction

  function void apply_write(bcp_axil_txn t);
    int link, word;
    bit [31:0] d = t.data;
    case (locate(
        t.addr, link, word
    ))
      PLAY_REG_ENABLE: enable = d[Links-1:0];
      PLAY_REG_RAW: raw = d[Links-1:0];
      PLAY_REG_LENGTH: length[link] = d[4:0];
      PLAY_REG_DELAY: delay[link] = d[7:0];
      PLAY_REG_SPY_START: spy_start = d[11:0];
      PLAY_REG_SPY_CROSSINGS: spy_crossings = d[4:0];
      PLAY_REG_BUFFER:
      if (!t.addr[2]) holding = d;
      else buffer[link][word] = {d, holding};
      default: ;
    endcase
  endfunction

  // a kept slot is pending until its slot cycle, a dropped one until its drop is decided two cycles
  // before it
  function bit pending_enable_slot(int link, longint unsigned now);
    foreach (slots[link][k])
    if (slots[link][k].enable && (!slots[link][k].dropped || slots[link][k].cycle > now + 2))
      return 1;
    return 0;
  endfunction

  // a PLAY_DELAY write, decided in H + 1, discards the slots sampled up to then, so the ten-cycle
  // rule starts again with the new delay
  function void discard_slots(int link);
    discards[link] += slots[link].size();
    slots[link].delete();
    have_kept[link]   = 0;
    have_played[link] = 0;
  endfunction

  function void play_frame(int link, bcp_play_slot s);
    int unsigned f = next_frame[link];
    bcp_word_t words[10];
    next_frame[link] = (f + 1) % length[link];
    for (int w = 0; w < 10; w++) words[w] = buffer[link][10*f+w];
    if (s.raw) begin
      raw_frames[link]++;
      raw_bunches[link].push_back(s.bunch);
      if (link < BCP_TOWER_LINKS) cover_q.push_back(PLAY_COVER_RAW_FRAME);
      else if (link < BCP_FIRST_SIDE_INPUT) cover_q.push_back(PLAY_COVER_STRIP_RAW);
    end else begin
      words[0][11:0] = s.bunch;
      words[9][31:0] = bcp_crc9(words);
    end
    frame[link] = words;
    position[link] = 0;
    played[link]++;
    if (link >= BCP_TOWER_LINKS && link < BCP_FIRST_SIDE_INPUT)
      cover_q.push_back(PLAY_COVER_STRIP_PLAYED);
    frame_index[link][s.bunch] = f;
  endfunction

  function void log_switch(int link, bcp_play_slot s);
    bcp_play_switch e = new();
    e.link = link;
    e.to_play = source[link];
    e.bunch = s.bunch;
    e.seq = s.seq;
    e.cycle = s.cycle;
    switch_log.push_back(e);
    cover_q.push_back(source[link] ? PLAY_COVER_SWITCH_ON : PLAY_COVER_SWITCH_OFF);
    if (link >= BCP_TOWER_LINKS && link < BCP_FIRST_SIDE_INPUT && !source[link])
      cover_q.push_back(PLAY_COVER_STRIP_SWITCH_OFF);
    if (trace)
      $display(
          "play: link %0d to %s in slot of bunch %0d, cycle %0d",
          link,
          source[link] ? "playback" : "port",
          s.bunch,
          s.cycle
      );
  endfunction

  // slots of this cycle, then the samples, then the words each playing link sends; resync lists the
  // links whose receiver restarts with the word of this cycle
  function void drive(longint unsigned now, inout bcp_word_t data[Links],
                      inout bit [Links-1:0] valid, inout bit [Links-1:0] sof,
                      output bit [Links-1:0] resync);
    resync = 0;
    for (int link = 0; link < Links; link++) begin
      while (slots[link].size() > 0 && slots[link][0].cycle <= now) begin
        bcp_play_slot s = slots[link].pop_front();
        if (s.dropped) begin
          drops[link]++;
          if (source[link]) drops_playing[link]++;
          if (s.enable != source[link]) drops_switching[link]++;
          cover_q.push_back(PLAY_COVER_DROP);
          if (source[link]) resync_due[link] = 1;
          continue;
        end
        last_played[link] = s.cycle;
        have_played[link] = 1;
        if (s.enable != source[link]) begin
          source[link] = s.enable;
          resync[link] = 1;
          resync_due[link] = 0;
          log_switch(link, s);
          if (source[link]) begin
            next_frame[link] = 0;
            play_frame(link, s);
          end else position[link] = 10;
        end else if (source[link]) begin
          if (resync_due[link] || s.resync_after_drop) begin
            resync[link] = 1;
            resync_due[link] = 0;
            drop_resyncs[link]++;
            cover_q.push_back(PLAY_COVER_DROP_RESYNC);
          end
          play_frame(link, s);
        end
      end
    end

    while (records.size() > 0) sample (records.pop_front());

    for (int link = 0; link < Links; link++) begin
      if (!source[link] && !pending_enable_slot(link, now)) active_clear[link] = 1;
      if (!source[link]) continue;
      if (position[link] < 10) begin
        data[link]  = frame[link][position[link]];
        valid[link] = 1;
        sof[link]   = position[link] == 0;
        position[link]++;
      end else begin
        data[link]  = 0;
        valid[link] = 0;
        sof[link]   = 0;
      end
    end
  endfunction

  function int unsigned side_delay_of(int unsigned seq);
    return ro == null ? 0 : ro.side_delay_of(seq);
  endfunction

  // A lowered SIDE_DELAY drops the pending side slots less than ten cycles before the new one in
  // the sample cycle. They leave the queue at once, because they lie after the slots that follow.
  // A link that plays in them is resynced in the new slot, the next kept one in crossing order,
  // while the older kept slots before them play on undisturbed.
  function bit drop_side_slots(int link, longint unsigned slot);
    int keep = slots[link].size();
    bit playing = source[link];
    bit resync = 0;
    while (keep > 0 && slots[link][keep-1].cycle + 10 > slot) keep--;
    for (int k = 0; k < keep; k++) if (!slots[link][k].dropped) playing = slots[link][k].enable;
    while (slots[link].size() > keep) begin
      bcp_play_slot s = slots[link].pop_back();
      side_delay_drops[link]++;
      if (s.dropped) continue;
      drops[link]++;
      if (playing) drops_playing[link]++;
      if (s.enable != playing) drops_switching[link]++;
      cover_q.push_back(PLAY_COVER_DROP);
      if (playing) resync = 1;
    end
    have_kept[link] = 0;
    foreach (slots[link][k])
    if (!slots[link][k].dropped) begin
      last_kept[link] = slots[link][k].cycle;
      have_kept[link] = 1;
    end
    if (!have_kept[link] && have_played[link]) begin
      last_kept[link] = last_played[link];
      have_kept[link] = 1;
    end
    return resync;
  endfunction

  function void sample (bcp_xing x);
    bit side_delay_changed = side_delay_of(x.seq) != sampled_side_delay;
    sampled_side_delay = side_delay_of(x.seq);
    for (int link = 0; link < Links; link++) begin
      bcp_play_slot s = new();
      s.cycle = x.p0_cycle + 8 + delay[link];
      if (link >= BCP_FIRST_SIDE_INPUT) begin
        s.cycle += SideReleaseOffset + side_delay_of(x.seq);
        if (side_delay_changed) s.resync_after_drop = drop_side_slots(link, s.cycle);
      end
      s.bunch = x.bunch;
      s.seq = x.seq;
      s.enable = enable[link];
      s.raw = raw[link];
      // the drop is decided here rather than two cycles before the slot, which gives the same outcome
      // because a PLAY_DELAY write discards every older slot, so pending slots share one delay
      if (have_kept[link] && s.cycle < last_kept[link] + 10) s.dropped = 1;
      else begin
        last_kept[link] = s.cycle;
        have_kept[link] = 1;
      end
      if (s.enable) enable_samples[link]++;
      if (s.enable) active_set[link] = 1;
      slots[link].push_back(s);
    end
  endfunction

  // spy capture

  function bit spy_running(longint unsigned now);
    if (spy_release.size() == 0 || now < spy_release[0]) return 0;
    return !spy_finished || now <= spy_release[$] + 14;
  endfunction

  // side release cycle of a captured crossing, the one it had before any drop
  function longint unsigned spy_side_release(int k);
    return spy_release[k] + SideReleaseOffset + side_delay_of(spy_seq[k]);
  endfunction

  // the side buffers are written up to the side release of the last crossing plus 14
  function bit side_spy_running(longint unsigned now);
    if (side_spy_hold && now <= side_spy_until) return 1;
    if (spy_release.size() == 0 || now < spy_release[0]) return 0;
    return !spy_finished || now <= spy_side_release(spy_release.size() - 1) + 14;
  endfunction

  function bit [31:0] spy_status(longint unsigned now);
    bit [31:0] v = 0;
    int unsigned count = 0;
    foreach (spy_release[k]) if (spy_release[k] + 15 <= now) count++;
    v[0] = spy_armed;
    v[1] = spy_running(now);
    v[2] = spy_finished && spy_release.size() > 0 && now >= spy_release[$] + 15;
    v[3] = side_spy_running(now);
    v[12:8] = count;
    if (spy_release.size() > 0 && now >= spy_release[0] + 15) v[27:16] = spy_bunch[0];
    return v;
  endfunction

  function void on_skipped(int unsigned seq);
    if (spy_armed && spy_start_known && seq == spy_start_seq) spy_start_skipped = 1;
  endfunction

  function void on_release_start(bcp_xing x, longint unsigned now);
    bit take = 0;
    if (spy_armed && spy_start_known && x.seq >= spy_start_seq) begin
      spy_armed = 0;
      spy_capturing = 1;
      if (x.seq != spy_start_seq) begin
        spy_start_skipped = 1;
        cover_q.push_back(PLAY_COVER_SPY_SKIPPED_START);
      end
      take = 1;
    end else if (spy_capturing && !spy_finished) take = 1;
    if (!take) return;
    spy_seq.push_back(x.seq);
    spy_bunch.push_back(x.bunch);
    spy_release.push_back(now);
    spy_version.push_back(0);
    if (spy_seq.size() == spy_crossings) begin
      spy_finished  = 1;
      spy_capturing = 0;
      cover_q.push_back(PLAY_COVER_SPY_COMPLETE);
    end
  endfunction

  // a disabled strip link is stored as released, zero words with a status byte of 0
  function void on_released(bcp_released r);
    foreach (spy_seq[k])
    if (spy_seq[k] == r.seq && spy_release[k] == r.release_cycle) begin
      spy_version[k] = r.map_version;
      for (int link = 0; link < BCP_TOWER_LINKS; link++) begin
        for (int w = 0; w < 9; w++) spy_buffer[link][10*k+w] = r.frame[link][w];
        spy_buffer[link][10*k+9] = {
          4'h0, r.map_version, r.bunch[11:0], r.status[link], r.frame[link][9][31:0]
        };
      end
      for (int j = 0; j < BCP_STRIP_LINKS; j++) begin
        int link = BCP_TOWER_LINKS + j;
        for (int w = 0; w < 9; w++) spy_buffer[link][10*k+w] = r.strip_frame[j][w];
        spy_buffer[link][10*k+9] = {
          4'h0, r.map_version, r.bunch[11:0], r.strip_status[j], r.strip_frame[j][9][31:0]
        };
      end
      foreach (r.strip_status[j])
      if (r.strip_status[j] != 0) begin
        spy_strip_crossings++;
        cover_q.push_back(PLAY_COVER_SPY_STRIPS);
        break;
      end
    end
  endfunction

  // a side release of lane words as the side model gives them, word 9 holding the received crc; a
  // disabled side input comes as zero words with a status byte of 0
  function void on_side_release(int unsigned seq, longint unsigned cycle,
                                bcp_word_t words[SideInputs][10], bit [7:0] status[SideInputs]);
    foreach (spy_seq[k])
    if (spy_seq[k] == seq) begin
      if (cycle != spy_side_release(k)) begin
        side_spy_unmatched++;
        bcp_error($sformatf(
                  "testbench: side release of captured crossing %0d in cycle %0d, expected %0d",
                  seq,
                  cycle,
                  spy_side_release(
                      k
                  )
                  ));
        continue;
      end
      for (int i = 0; i < SideInputs; i++) begin
        int link = BCP_FIRST_SIDE_INPUT + i;
        for (int w = 0; w < 9; w++) spy_buffer[link][10*k+w] = words[i][w];
        spy_buffer[link][10*k+9] = {
          4'h0,
          spy_version.size() > k ? spy_version[k] : 8'h00,
          spy_bunch[k][11:0],
          status[i],
          words[i][9][31:0]
        };
      end
      side_spy_stored++;
    end
  endfunction

  // register access, decided in the cycle after the handshake

  function bit busy(int link);
    return enable[link] || active[link];
  endfunction

  function void act(longint unsigned now);
    while (acting.size() > 0 && acting[0].accept_cycle + 1 <= now) decide(acting.pop_front(), now);
  endfunction

  function void refuse(bcp_axil_txn t);
    t.expect_resp = 2'b10;
    t.expect_data = 0;
  endfunction

  function void decide(bcp_axil_txn t, longint unsigned now);
    int link, word;
    bit high = t.addr[2];
    bit [31:0] d = t.data;
    bit ok = 1;
    bit [31:0] value = 0;
    t.decided = 1;
    t.expect_known = 1;
    case (locate(
        t.addr, link, word
    ))
      PLAY_REG_ENABLE: value = enable;
      PLAY_REG_RAW: value = raw;
      PLAY_REG_ACTIVE: begin
        value = active;
        ok = !t.write;
      end
      PLAY_REG_LENGTH: begin
        value = length[link];
        ok = !busy(link) && (!t.write || (d >= 1 && d <= 25));
      end
      PLAY_REG_DELAY: begin
        value = delay[link];
        ok = !busy(link);
        if (t.write && d > 255) t.expect_known = 0;
        if (t.write && ok && d <= 255) discard_slots(link);
      end
      PLAY_REG_SPY_START: begin
        value = spy_start;
        ok = !t.write || (!spy_armed && !spy_running(now) && d <= 3563);
      end
      PLAY_REG_SPY_CROSSINGS: begin
        value = spy_crossings;
        ok = !t.write || (!spy_armed && !spy_running(now) && d >= 1 && d <= 25);
      end
      PLAY_REG_SPY_CTRL: if (t.write) ok = spy_control(t, now);
      PLAY_REG_SPY_STATUS: begin
        value = spy_status(now);
        ok = !t.write;
      end
      PLAY_REG_BUFFER: begin
        value = high ? buffer[link][word][63:32] : buffer[link][word][31:0];
        ok = !busy(link);
      end
      PLAY_REG_SPY_BUFFER: begin
        value = high ? spy_buffer[link][word][63:32] : spy_buffer[link][word][31:0];
        ok = !t.write && !spy_running(now) &&
            !(link >= BCP_FIRST_SIDE_INPUT && side_spy_running(now));
      end
      default: ok = 0;
    endcase
    if (!ok) begin
      refuse(t);
      refusals++;
      cover_q.push_back(PLAY_COVER_REFUSED);
      return;
    end
    t.expect_resp = 2'b00;
    t.expect_data = t.write ? 0 : value;
    if (t.write) writing.push_back(t);
  endfunction

  function bit spy_control(bcp_axil_txn t, longint unsigned now);
    bit arm = t.data[0];
    bit stop = t.data[1];
    if (arm && stop) return 0;
    if (t.data[31:2] != 0) t.expect_known = 0;
    if (arm) begin
      if (spy_armed || spy_running(now)) return 0;
      if (spy_finished && spy_release.size() > 0) begin
        side_spy_until = spy_side_release(spy_release.size() - 1) + 14;
        side_spy_hold  = 1;
      end
      spy_armed = 1;
      spy_arm_cycle = t.accept_cycle;
      spy_target = spy_start;
      spy_start_known = 0;
      spy_start_skipped = 0;
      spy_capturing = 0;
      spy_finished = 0;
      spy_stopped = 0;
      spy_seq.delete();
      spy_bunch.delete();
      spy_release.delete();
      spy_version.delete();
      return 1;
    end
    if (stop) begin
      if (spy_armed) begin
        spy_armed   = 0;
        spy_stopped = 1;
        cover_q.push_back(PLAY_COVER_SPY_STOP_ARMED);
      end else if (spy_capturing && !spy_finished) begin
        spy_capturing = 0;
        spy_finished  = 1;
        spy_stopped   = 1;
        cover_q.push_back(PLAY_COVER_SPY_STOP_RUNNING);
      end
    end
    return 1;
  endfunction

  function void check(bcp_axil_txn t);
    if (!t.decided) begin
      bcp_error($sformatf("transfer 0x%05h answered before the model acted on it", t.addr));
      return;
    end
    if (!t.expect_known) begin
      unchecked++;
      return;
    end
    if (t.resp != t.expect_resp || (!t.write && t.resp == 2'b00 && t.data != t.expect_data))
      bcp_error($sformatf(
                "%s 0x%05h%s: expected %08h resp %0d, seen %08h resp %0d (handshake cycle %0d)",
                t.write ? "write" : "read",
                t.addr,
                t.write ? $sformatf(
                    " = %08h", t.data
                ) : "",
                t.expect_data,
                t.expect_resp,
                t.write ? 32'h0 : t.data,
                t.resp,
                t.accept_cycle
                ));
  endfunction
endclass
