`timescale 1ns / 1ps
`include "bcp_defines.vh"

module tb;
  import align_model_pkg::*;

  localparam int SIDES = 2;
  localparam int BASE_P0 = 60;
  localparam int REG_TARGET = 0;

  // register byte offsets in the side region
  localparam int ADDR_ENABLE = 'h000;
  localparam int ADDR_DELAY = 'h004;
  localparam int ADDR_CHIP_ID = 'h008;
  localparam int ADDR_STATUS = 'h00C;
  localparam int ADDR_LANE = 'h100;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic [                1:0] s_rx_valid = '0;
  logic [              127:0] s_rx_data = '0;
  logic [                1:0] s_rx_first = '0;
  logic [                1:0] s_rx_last = '0;
  logic [               23:0] s_rx_tag = '0;
  logic [                1:0] s_rx_crc_ok = '0;
  logic [                1:0] s_rx_bcn_ok = '0;
  logic [                1:0] s_rx_abort = '0;
  logic [                1:0] s_rx_locked = '1;
  logic [                1:0] s_rx_lock_lost = '0;
  logic                       s_list_valid = 1'b0;
  logic [              511:0] s_list_objects = '0;
  logic [                7:0] s_list_keys = '0;
  logic [               47:0] s_list_mults = '0;
  logic                       s_list_overflow = 1'b0;
  logic [               11:0] s_list_bunch = '0;
  logic [                9:0] s_list_seq = '0;
  logic                       s_list_token = 1'b0;
  logic [               21:0] s_list_zeroed = '0;
  logic                       s_aligned_valid = 1'b0;
  logic [                3:0] s_aligned_index = '0;
  logic [               11:0] s_aligned_bunch = '0;
  logic                       s_aligned_token = 1'b0;
  logic                       s_flush = 1'b0;
  logic [                7:0] s_align_latency = 8'd40;
  logic                       s_bcr_recover = 1'b0;
  logic                       commit_pending = 1'b0;
  logic [                1:0] m_side_resync;
  logic                       m_valid;
  logic [                3:0] m_index;
  logic [              127:0] m_data;
  logic [               15:0] m_status;
  logic [                1:0] m_used;
  logic [              511:0] m_list_objects;
  logic [               47:0] m_list_mults;
  logic                       m_list_overflow;
  logic                       m_list_tree_error;
  logic [                1:0] m_list_enable;
  logic [               11:0] m_bunch;
  logic [                9:0] m_seq;
  logic                       m_token;
  logic                       m_side_release;
  logic [                8:0] m_side_delay;
  logic [                1:0] m_side_enable;
  logic                       m_side_delay_change;
  logic [                1:0] m_error;
  logic [`BCP_REG_ADDR_W-1:0] s_reg_addr = '0;
  logic [`BCP_REG_DATA_W-1:0] s_reg_wdata = '0;
  logic                       s_reg_write = 1'b0;
  logic                       s_reg_read = 1'b0;
  logic [                0:0] s_reg_sel = '0;
  logic [`BCP_REG_DATA_W-1:0] m_reg_rdata;
  logic [                0:0] m_reg_ack;
  logic [                0:0] m_reg_err;

  always #1.25 clk = ~clk;

  bcp_side_align dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_rx_valid         (s_rx_valid),
      .s_rx_data          (s_rx_data),
      .s_rx_first         (s_rx_first),
      .s_rx_last          (s_rx_last),
      .s_rx_tag           (s_rx_tag),
      .s_rx_crc_ok        (s_rx_crc_ok),
      .s_rx_bcn_ok        (s_rx_bcn_ok),
      .s_rx_abort         (s_rx_abort),
      .s_rx_locked        (s_rx_locked),
      .s_rx_lock_lost     (s_rx_lock_lost),
      .s_list_valid       (s_list_valid),
      .s_list_objects     (s_list_objects),
      .s_list_keys        (s_list_keys),
      .s_list_mults       (s_list_mults),
      .s_list_overflow    (s_list_overflow),
      .s_list_bunch       (s_list_bunch),
      .s_list_seq         (s_list_seq),
      .s_list_token       (s_list_token),
      .s_list_zeroed      (s_list_zeroed),
      .s_aligned_valid    (s_aligned_valid),
      .s_aligned_index    (s_aligned_index),
      .s_aligned_bunch    (s_aligned_bunch),
      .s_aligned_token    (s_aligned_token),
      .s_flush            (s_flush),
      .s_align_latency    (s_align_latency),
      .s_bcr_recover      (s_bcr_recover),
      .commit_pending     (commit_pending),
      .m_side_resync      (m_side_resync),
      .m_valid            (m_valid),
      .m_index            (m_index),
      .m_data             (m_data),
      .m_status           (m_status),
      .m_used             (m_used),
      .m_list_objects     (m_list_objects),
      .m_list_mults       (m_list_mults),
      .m_list_overflow    (m_list_overflow),
      .m_list_tree_error  (m_list_tree_error),
      .m_list_enable      (m_list_enable),
      .m_bunch            (m_bunch),
      .m_seq              (m_seq),
      .m_token            (m_token),
      .m_side_release     (m_side_release),
      .m_side_delay       (m_side_delay),
      .m_side_enable      (m_side_enable),
      .m_side_delay_change(m_side_delay_change),
      .m_error            (m_error),
      .s_reg_addr         (s_reg_addr),
      .s_reg_wdata        (s_reg_wdata),
      .s_reg_write        (s_reg_write),
      .s_reg_read         (s_reg_read),
      .s_reg_sel          (s_reg_sel[0]),
      .m_reg_rdata        (m_reg_rdata),
      .m_reg_ack          (m_reg_ack[0]),
      .m_reg_err          (m_reg_err[0])
  );

  // crossings as the specification schedules them
  typedef struct {
    int         p0;
    bit         released;
    int         r;
    int         latency;
    bit [11:0]  bunch;
    bit [9:0]   seq;
    bit         token;
    int         delay;
    bit [1:0]   enable;
    bit [7:0]   chip;
    int         s;
    bit         kept;
    bit         cancelled;
    bit [511:0] objects;
    bit [7:0]   keys;
    bit [47:0]  mults;
    bit         overflow;
    bit [21:0]  zeroed;
  } crossing_t;

  typedef struct {
    int       at;
    int       delay;
    bit [1:0] enable;
    bit [7:0] chip;
    int       latency;
    int       token;
    int       done;
  } commit_t;

  crossing_t          xs                    [];
  commit_t            commits               [$    ];
  int                 flush_times           [$    ];
  int                 flush_cycles          [$    ];
  int                 bcr_crossings         [$    ];
  int                 resync_expected       [int];
  rx_beat_t           stream                [SIDES]  [int];

  // expected outputs by cycle
  int                 release_at            [int];
  int                 word_of               [int];
  int                 crossing_of           [int];
  bit         [127:0] data_at               [int];
  bit         [ 15:0] status_at             [int];
  bit         [  1:0] used_at               [int];
  bit         [  1:0] error_at              [int];
  bit                 flush_at              [int];

  align_model         lanes;
  rng                 gen;
  int                 cycle = 0;
  int                 errors = 0;
  int                 watchdog = 1000000;
  int                 end_cycle;
  event               tick;
  int                 seen                  [string];

  // options
  int                 crossings = 200;
  int                 latency = 40;
  int                 slack                 [SIDES];
  int                 gap_percent = 0;
  int                 newer_percent = 0;
  int                 older_percent = 0;
  int                 crc_percent = 0;
  int                 bcn_percent = 0;
  int                 abort_percent = 0;
  int                 loss_percent = 0;
  int                 late_percent = 0;
  int                 missing_percent = 0;
  int                 min_waiting = 0;
  int                 burst_after = -1;
  int                 burst_count = 0;
  int                 burst_step = 10;
  int                 max_waiting = 0;
  string              require = "";
  bit                 pending_writes = 0;

  // model state
  int                 probation             [SIDES];
  bit         [  1:0] lane_state;
  bit         [  1:0] release_enable;
  int                 release_crossing = -1;
  int                 release_start = -1000;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void note(string what);
    if (seen.exists(what)) seen[what]++;
    else seen[what] = 1;
  endfunction

  task automatic step();
    @(tick);
  endtask

  `include "bcp_reg_master.svh"

  // plusarg lists of numbers separated by ':' and ','
  function automatic void split(string text, byte separator, ref string parts[$]);
    int start = 0;
    parts.delete();
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == separator) begin
        parts.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  function automatic void parse_options();
    string text;
    string items [$];
    string fields[$];
    slack[0] = 4;
    slack[1] = 4;
    void'($value$plusargs("crossings=%d", crossings));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("slack_a=%d", slack[0]));
    void'($value$plusargs("slack_b=%d", slack[1]));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("newer=%d", newer_percent));
    void'($value$plusargs("older=%d", older_percent));
    void'($value$plusargs("crc=%d", crc_percent));
    void'($value$plusargs("bcn=%d", bcn_percent));
    void'($value$plusargs("abort=%d", abort_percent));
    void'($value$plusargs("loss=%d", loss_percent));
    void'($value$plusargs("late=%d", late_percent));
    void'($value$plusargs("missing=%d", missing_percent));
    void'($value$plusargs("min_waiting=%d", min_waiting));
    void'($value$plusargs("require=%s", require));
    pending_writes = $test$plusargs("pending_writes");
    if ($value$plusargs("commits=%s", text)) begin
      split(text, ",", items);
      foreach (items[i]) begin
        commit_t c;
        split(items[i], ":", fields);
        if (fields.size() < 4) $fatal(1, "commit %s needs crossing:delay:enable:chip", items[i]);
        c.at      = fields[0].atoi();
        c.delay   = fields[1].atoi();
        c.enable  = 2'(fields[2].atoi());
        c.chip    = 8'(fields[3].atoi());
        c.latency = fields.size() > 4 ? fields[4].atoi() : -1;
        commits.push_back(c);
      end
    end
    if ($value$plusargs("flush=%s", text)) begin
      split(text, ",", items);
      foreach (items[i]) flush_cycles.push_back(items[i].atoi());
    end
    if ($value$plusargs("burst=%s", text)) begin
      split(text, ":", fields);
      if (fields.size() != 3) $fatal(1, "burst %s needs crossing:flushes:spacing", text);
      burst_after = fields[0].atoi();
      burst_count = fields[1].atoi();
      burst_step  = fields[2].atoi();
    end
    if ($value$plusargs("bcr=%s", text)) begin
      split(text, ",", items);
      foreach (items[i]) bcr_crossings.push_back(items[i].atoi());
    end
  endfunction

  // release schedule, tables, side releases and drops
  function automatic void plan_crossings();
    int       active_latency = latency;
    int       last_release = -1000;
    int       delay = 0;
    bit [1:0] enable = 0;
    bit [7:0] chip = 0;
    int       next_commit = 0;
    int       seq = 0;
    int       bunch = gen.range(0, 3563);
    int       objects;

    xs = new[crossings];
    foreach (xs[i]) begin
      xs[i].p0    = BASE_P0 + 10 * i;
      xs[i].bunch = 12'(bunch);
      xs[i].seq   = 10'(seq);
      bunch       = (bunch + 1) % 3564;
      seq++;
      xs[i].latency  = active_latency;
      xs[i].r        = xs[i].p0 + active_latency;
      xs[i].released = xs[i].r >= last_release + 10 && !(i > 2 && gen.chance(gap_percent));
      if (xs[i].r < last_release + 10) note("skipped");
      xs[i].token = 0;
      if (xs[i].released) begin
        last_release = xs[i].r;
        if (next_commit < commits.size() && commits[next_commit].at <= i) begin
          xs[i].token = 1;
          commits[next_commit].token = i;
          delay = commits[next_commit].delay;
          enable = commits[next_commit].enable;
          chip = commits[next_commit].chip;
          if (commits[next_commit].latency >= 0 && commits[next_commit].latency != active_latency) begin
            active_latency = commits[next_commit].latency;
            flush_times.push_back(xs[i].r + 10);
            note("latency change");
          end
          next_commit++;
        end
      end
      xs[i].delay   = delay;
      xs[i].enable  = enable;
      xs[i].chip    = chip;
      xs[i].s       = xs[i].r + 39 + delay;
      xs[i].kept    = xs[i].released;
      xs[i].cancelled = 0;

      // the crossing's own list
      xs[i].objects = '0;
      xs[i].keys    = '0;
      objects       = gen.range(0, 8);
      for (int k = 0; k < objects; k++) begin
        xs[i].objects[64*k+:64] = gen.next() | 64'd1;
        xs[i].keys[k]           = gen.chance(50);
      end
      xs[i].mults    = 48'(gen.next());
      xs[i].overflow = gen.chance(20);
      xs[i].zeroed   = gen.chance(10) ? 22'(gen.next()) : 22'd0;
    end
    if (next_commit != commits.size()) $fatal(1, "a commit lies past the last released crossing");

    // a token drops older side releases that fall less than ten cycles before its own
    foreach (commits[c]) begin
      int t = commits[c].token;
      for (int i = 0; i < t; i++) begin
        if (xs[i].kept && xs[i].s > xs[t].s - 10) begin
          xs[i].kept = 0;
          note("side release dropped");
        end
      end
      commits[c].done = (c > 0 ? xs[t].delay != xs[commits[c-1].token].delay : xs[t].delay != 0) ?
          xs[t].s + 25 : xs[t].r + 49;
    end

    // extra flush cycles, as a timing resync after crossing i gives
    foreach (flush_cycles[f]) begin
      int i = flush_cycles[f];
      while (!xs[i].released) i++;
      flush_times.push_back(xs[i].r + 10);
    end

    // a burst of timing resyncs: flushes from ten cycles after the release of crossing i on, and
    // no release of a crossing begun before the last one, whose frames the sources still send
    if (burst_count > 0) begin
      int i = burst_after;
      int first;
      int last;
      while (!xs[i].released) i++;
      first = xs[i].r + 10;
      last  = first + (burst_count - 1) * burst_step;
      for (int f = 0; f < burst_count; f++) flush_times.push_back(first + f * burst_step);
      for (int j = i + 1; j < crossings && xs[j].p0 <= last; j++) begin
        if (!xs[j].released) continue;
        if (xs[j].token) $fatal(1, "the burst cancels the token crossing %0d", j);
        xs[j].released  = 0;
        xs[j].kept      = 0;
        xs[j].cancelled = 1;
        note("cancelled");
      end
    end
  endfunction

  function automatic int last_released_before(int t);
    int found = -1;
    foreach (xs[i]) if (xs[i].released && xs[i].r < t) found = i;
    return found;
  endfunction

  function automatic void plan_flushes();
    foreach (flush_times[f]) begin
      int last = last_released_before(flush_times[f]);
      int fs = flush_times[f] + 39 + xs[last].delay;

      // a token that lowers SIDE_DELAY, released from F on with S(T) before Fs, empties at S(T)
      foreach (commits[c]) begin
        int t = commits[c].token;
        if (xs[t].r >= flush_times[f] && xs[t].s < fs && xs[t].delay < xs[last].delay) begin
          fs = xs[t].s;
          note("flush at a token");
          break;
        end
      end
      flush_at[fs] = 1;
    end
  endfunction

  // side latency of the first side release in cycle t or later
  function automatic int first_side_latency(int t);
    foreach (xs[i]) if (xs[i].kept && xs[i].s >= t) return xs[i].s - xs[i].p0;
    return xs[crossings-1].latency + 39 + xs[crossings-1].delay;
  endfunction

  function automatic void plan_resyncs();
    int pending_n = -1;
    int pending_at = 0;
    foreach (bcr_crossings[b]) begin
      int n = bcr_crossings[b];
      int p0 = xs[n].p0;
      int d = 6;
      while (d < first_side_latency(p0 + d - 1) - 22) d++;
      // a later bcr detected before the earlier one's resync replaces it
      if (pending_n >= 0 && p0 + 5 < pending_at) resync_expected.delete(pending_at + 1);
      resync_expected[p0+d+1] = 1;
      pending_n = n;
      pending_at = p0 + d;
      note("bcr");
    end
  endfunction

  // side input frames, back to back at the input's slack, with the faults asked for
  function automatic void plan_streams();
    for (int k = 0; k < SIDES; k++) begin
      int next_free = 0;
      foreach (xs[i]) begin
        int start;
        int stall_at;
        int cut_at;
        bit cut_by_loss;
        int tag;
        int t;
        // a source that falls behind its slot leaves the frame out
        if (!xs[i].kept && !xs[i].cancelled) continue;
        if (gen.chance(missing_percent)) continue;
        start = xs[i].s - 1 - slack[k];
        if (start < next_free) begin
          note("frame left out");
          continue;
        end
        tag = xs[i].bunch;
        if (gen.chance(newer_percent)) tag = (tag + gen.range(1, 3)) % 3564;
        else if (gen.chance(older_percent)) tag = (tag + 3564 - gen.range(1, 3)) % 3564;
        stall_at = gen.chance(late_percent) ? gen.range(1, 9) : 99;
        cut_at = 99;
        cut_by_loss = 0;
        if (gen.chance(abort_percent)) cut_at = gen.range(1, 8);
        else if (gen.chance(loss_percent)) begin
          cut_at = gen.range(1, 8);
          cut_by_loss = 1;
        end
        t = start;
        for (int w = 0; w < 10; w++) begin
          rx_beat_t beat;
          if (w == stall_at) t += gen.range(1, 6);
          if (w == cut_at) begin
            beat = '{default: 0};
            if (cut_by_loss) beat.lock_lost = 1;
            else beat.abort = 1;
            stream[k][t] = beat;
            t++;
            break;
          end
          beat.valid     = 1;
          beat.data      = gen.next();
          beat.first     = w == 0;
          beat.last      = w == 9;
          beat.tag       = 12'(tag);
          beat.crc_ok    = w == 9 ? !gen.chance(crc_percent) : 1'b0;
          beat.bcn_ok    = w == 9 ? !gen.chance(bcn_percent) : 1'b0;
          beat.abort     = 0;
          beat.lock_lost = 0;
          stream[k][t]   = beat;
          t++;
        end
        next_free = t;
      end
    end
  endfunction

  function automatic bit [63:0] side_object(bit [63:0] word, bit key, bit [7:0] chip);
    if (!word[0]) return 64'd0;
    return {word[63:62], 5'd0, key, chip, word[47:0]};
  endfunction

  // model of the lanes, probation and outputs, stepped with the inputs the unit samples
  always @(posedge clk) begin
    if (rst_n) model_step();
  end

  function automatic void model_step();
    bit       go = 0;
    bit       flush;
    int       b = -1;
    bit [1:0] clear = 0;
    bit [1:0] error = 0;
    int       waiting = 0;

    foreach (xs[i]) begin
      if (xs[i].kept && xs[i].s == cycle) begin
        go = 1;
        b  = i;
      end
      if (xs[i].kept && xs[i].r + 39 <= cycle && cycle < xs[i].s) waiting++;
    end
    if (waiting > max_waiting) max_waiting = waiting;
    flush = flush_at.exists(cycle);
    if (flush) note("flush");
    if (s_reg_sel[0] && s_reg_write && s_reg_addr[9:0] >= 10'h40 && s_reg_addr[9:0] < 10'h50 &&
        s_reg_addr[2:0] == 3'd4)
      clear[s_reg_addr[3]] = 1;

    if (go) begin
      release_crossing = b;
      release_start = cycle;
      release_enable = xs[b].enable;
      lanes.release_bunch = xs[b].bunch;
      release_at[cycle] = b;
      if (xs[b].delay == 0) note("bypass");
      for (int k = 0; k < SIDES; k++) begin
        if (xs[b].enable[k] && !lane_state[k]) begin
          lanes.input_from[k] = cycle + 1;
          note("input enabled");
        end
        if (!xs[b].enable[k] && lane_state[k]) note("input disabled");
      end
      lane_state = xs[b].enable;
    end

    for (int k = 0; k < SIDES; k++) begin
      rx_beat_t beat;
      beat = stream[k].exists(cycle) ? stream[k][cycle] : '{default: 0};
      if (lane_state[k]) error[k] = lanes.step_lane(k, cycle, beat, go, flush, clear[k]);
      else error[k] = lanes.step_off(k, go, clear[k]);
    end
    error_at[cycle+1] = error;

    // words read in S + w leave in S + 2 + w
    if (release_crossing >= 0 && cycle - release_start < 10) begin
      int w = cycle - release_start;
      word_of[cycle+2] = w;
      crossing_of[cycle+2] = release_crossing;
      data_at[cycle+2] = {lanes.lanes[1].words[w], lanes.lanes[0].words[w]};
      if (w == 9) finish_release();
    end
  endfunction

  // probation, used and zeroed with word 9
  function automatic void finish_release();
    bit [15:0] status = 0;
    bit [ 1:0] used = 0;
    for (int k = 0; k < SIDES; k++) begin
      bit [7:0] lane_status = lanes.lanes[k].status;
      bit clean;
      if (!release_enable[k]) begin
        probation[k] = 2;
        if (lane_status != 0)
          fail($sformatf("model: disabled input %0d has status %h", k, lane_status));
      end else begin
        if (lane_status[RESTART]) probation[k] = 2;
        clean = lane_status[PRESENT] && lane_status[CRC_OK] && lane_status[BCN_OK] &&
            !lane_status[UNDERFLOW];
        if (clean && probation[k] == 0) used[k] = 1;
        else if (clean) probation[k]--;
        if (used[k]) note("used");
        else begin
          lane_status[7] = 1;
          note("zeroed");
        end
      end
      status[8*k+:8] = lane_status;
    end
    status_at[cycle+2] = status;
    used_at[cycle+2]   = used;
  endfunction

  // output checks, in the cycle the outputs hold
  function automatic void check_outputs();
    if (word_of.exists(cycle)) begin
      int w = word_of[cycle];
      int b = crossing_of[cycle];
      if (m_valid !== 1'b1 || m_index !== 4'(w))
        fail($sformatf("word %0d of crossing %0d: valid %b index %0d", w, b, m_valid, m_index));
      if (m_data !== data_at[cycle])
        fail($sformatf(
             "word %0d of crossing %0d: data %h, expected %h", w, b, m_data, data_at[cycle]));
      for (int k = 0; k < 8; k++) begin
        bit [63:0] expected = side_object(xs[b].objects[64*k+:64], xs[b].keys[k], xs[b].chip);
        if (m_list_objects[64*k+:64] !== expected)
          fail($sformatf(
               "crossing %0d side object %0d: %h, expected %h",
               b,
               k,
               m_list_objects[64*k+:64],
               expected
               ));
        if (expected[0] && expected[56]) note("tau key");
      end
      if (m_list_mults !== xs[b].mults || m_list_overflow !== xs[b].overflow ||
          m_list_tree_error !== (xs[b].zeroed != 0) || m_list_enable !== xs[b].enable ||
          m_bunch !== xs[b].bunch || m_seq !== xs[b].seq || m_token !== xs[b].token)
        fail($sformatf(
             "crossing %0d list fields: mults %h overflow %b tree %b enable %b bunch %0d seq %0d token %b",
             b,
             m_list_mults,
             m_list_overflow,
             m_list_tree_error,
             m_list_enable,
             m_bunch,
             m_seq,
             m_token
             ));
      if (w == 9) begin
        if (m_status !== status_at[cycle] || m_used !== used_at[cycle])
          fail($sformatf(
               "crossing %0d status %h used %b, expected %h %b",
               b,
               m_status,
               m_used,
               status_at[cycle],
               used_at[cycle]
               ));
      end
    end else if (m_valid !== 1'b0) begin
      fail($sformatf("m_valid %b outside a side release", m_valid));
    end
    if (error_at.exists(cycle) && m_error !== error_at[cycle])
      fail($sformatf("m_error %b, expected %b", m_error, error_at[cycle]));
    begin
      int last_token = -1;
      foreach (commits[c]) if (xs[commits[c].token].r + 3 <= cycle) last_token = commits[c].token;
      if (last_token >= 0 && (m_side_delay !== 9'(xs[last_token].delay) ||
                              m_side_enable !== xs[last_token].enable))
        fail($sformatf(
             "active delay %0d enable %b, expected %0d %b",
             m_side_delay,
             m_side_enable,
             xs[last_token].delay,
             xs[last_token].enable
             ));
    end
  endfunction

  // side release and resync pulses, sampled as the unit drives them
  always @(posedge clk) begin
    if (rst_n) begin
      bit expected_release;
      expected_release = 0;
      foreach (xs[i]) if (xs[i].kept && xs[i].s == cycle) expected_release = 1;
      if (m_side_release !== expected_release)
        fail($sformatf("m_side_release %b, expected %b", m_side_release, expected_release));
      if (m_side_resync !== (resync_expected.exists(cycle) ? 2'b11 : 2'b00))
        fail($sformatf("m_side_resync %b, expected %b", m_side_resync, resync_expected.exists(cycle)
             ));
      if (m_side_resync == 2'b11) note("resync");
    end
  end

  // inputs of each cycle
  task automatic drive_cycle();
    s_list_valid    = 1'b0;
    s_aligned_valid = 1'b0;
    s_aligned_token = 1'b0;
    s_aligned_index = 4'(gen.next());
    s_aligned_bunch = 12'(gen.next());
    s_flush         = 1'b0;
    s_bcr_recover   = 1'b0;
    s_list_objects  = {8{gen.next()}};
    s_list_keys     = 8'(gen.next());
    s_list_bunch    = 12'(gen.next());
    s_list_token    = gen.chance(50);
    foreach (xs[i]) begin
      if (!xs[i].released) continue;
      if (cycle >= xs[i].r + 2 && cycle < xs[i].r + 12) begin
        s_aligned_valid = 1'b1;
        s_aligned_index = 4'(cycle - xs[i].r - 2);
        s_aligned_token = xs[i].token;
        s_aligned_bunch = xs[i].bunch;
      end
      if (cycle == xs[i].r + 39) begin
        s_list_valid    = 1'b1;
        s_list_objects  = xs[i].objects;
        s_list_keys     = xs[i].keys;
        s_list_mults    = xs[i].mults;
        s_list_overflow = xs[i].overflow;
        s_list_bunch    = xs[i].bunch;
        s_list_seq      = xs[i].seq;
        s_list_token    = xs[i].token;
        s_list_zeroed   = xs[i].zeroed;
      end
      if (xs[i].token && cycle == xs[i].r + 1)
        s_align_latency = 8'(xs[i+1<crossings?i+1 : i].latency);
    end
    foreach (flush_times[f]) if (flush_times[f] == cycle) s_flush = 1'b1;
    foreach (bcr_crossings[b]) if (xs[bcr_crossings[b]].p0 + 5 == cycle) s_bcr_recover = 1'b1;
    for (int k = 0; k < SIDES; k++) begin
      rx_beat_t beat;
      beat                = stream[k].exists(cycle) ? stream[k][cycle] : '{default: 0};
      s_rx_valid[k]       = beat.valid;
      s_rx_data[64*k+:64] = beat.valid ? beat.data : gen.next();
      s_rx_first[k]       = beat.first;
      s_rx_last[k]        = beat.last;
      s_rx_tag[12*k+:12]  = beat.tag;
      s_rx_crc_ok[k]      = beat.crc_ok;
      s_rx_bcn_ok[k]      = beat.bcn_ok;
      s_rx_abort[k]       = beat.abort;
      s_rx_lock_lost[k]   = beat.lock_lost;
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    if (cycle > watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    if (rst_n) check_outputs();
    ->tick;
  end

  // registers
  task automatic check_reset_registers();
    reg_check_access(REG_TARGET, 0, ADDR_ENABLE, 0, 0, 0);
    reg_check_access(REG_TARGET, 0, ADDR_DELAY, 0, 0, 0);
    reg_check_access(REG_TARGET, 0, ADDR_CHIP_ID, 0, 0, 0);
    reg_check_access(REG_TARGET, 0, ADDR_STATUS, 0, 32'h0000000C, 0);
    for (int k = 0; k < SIDES; k++)
      for (int r = 0; r < 5; r++)
        reg_check_access(REG_TARGET, 0, ADDR_LANE + 'h20 * k + 4 * r, 0, 0, 0);
  endtask

  task automatic check_register_rules();
    // range checks refuse the whole word and change nothing
    reg_check_access(REG_TARGET, 1, ADDR_ENABLE, 4, 0, 1);
    reg_check_access(REG_TARGET, 1, ADDR_DELAY, 512, 0, 1);
    reg_check_access(REG_TARGET, 1, ADDR_CHIP_ID, 256, 0, 1);
    reg_check_access(REG_TARGET, 1, ADDR_CHIP_ID, 32'h8000_0001, 0, 1);
    reg_check_access(REG_TARGET, 0, ADDR_ENABLE, 0, 0, 0);
    reg_check_access(REG_TARGET, 0, ADDR_DELAY, 0, 0, 0);
    reg_check_access(REG_TARGET, 0, ADDR_CHIP_ID, 0, 0, 0);
    reg_check_access(REG_TARGET, 1, ADDR_DELAY, 511, 0, 0);
    reg_check_access(REG_TARGET, 0, ADDR_DELAY, 0, 511, 0);
    reg_check_access(REG_TARGET, 1, ADDR_CHIP_ID, 255, 0, 0);
    reg_check_access(REG_TARGET, 0, ADDR_CHIP_ID, 0, 255, 0);
    reg_check_access(REG_TARGET, 1, ADDR_ENABLE, 3, 0, 0);
    reg_check_access(REG_TARGET, 0, ADDR_ENABLE, 0, 3, 0);
    if (m_side_delay_change !== 1'b1) fail("m_side_delay_change low with shadow 511, active 0");

    // shadow writes are refused while a commit is pending
    commit_pending = 1'b1;
    reg_check_access(REG_TARGET, 1, ADDR_DELAY, 7, 0, 1);
    reg_check_access(REG_TARGET, 1, ADDR_ENABLE, 1, 0, 1);
    reg_check_access(REG_TARGET, 1, ADDR_CHIP_ID, 9, 0, 1);
    reg_check_access(REG_TARGET, 0, ADDR_DELAY, 0, 511, 0);
    reg_check_access(REG_TARGET, 0, ADDR_ENABLE, 0, 3, 0);
    reg_check_access(REG_TARGET, 0, ADDR_CHIP_ID, 0, 255, 0);
    commit_pending = 1'b0;

    // read-only, clear and unmapped words
    reg_check_access(REG_TARGET, 1, ADDR_STATUS, 0, 0, 1);
    reg_check_access(REG_TARGET, 1, ADDR_LANE, 0, 0, 1);
    reg_check_access(REG_TARGET, 1, ADDR_LANE + 'h2C, 0, 0, 1);
    reg_check_access(REG_TARGET, 1, ADDR_LANE + 'h10, 0, 0, 0);
    reg_check_access(REG_TARGET, 0, ADDR_LANE + 'h30, 0, 0, 0);
    reg_check_access(REG_TARGET, 0, 'h010, 0, 0, 1);
    reg_check_access(REG_TARGET, 0, ADDR_LANE + 'h14, 0, 0, 1);
    reg_check_access(REG_TARGET, 0, ADDR_LANE + 'h40, 0, 0, 1);
    reg_check_access(REG_TARGET, 1, 'h0FC, 0, 0, 1);

    // back to the reset values for the traffic
    reg_check_access(REG_TARGET, 1, ADDR_ENABLE, 0, 0, 0);
    reg_check_access(REG_TARGET, 1, ADDR_DELAY, 0, 0, 0);
    reg_check_access(REG_TARGET, 1, ADDR_CHIP_ID, 0, 0, 0);
    if (m_side_delay_change !== 1'b0) fail("m_side_delay_change high with equal delays");
  endtask

  task automatic run_commits();
    foreach (commits[c]) begin
      int t = commits[c].token;
      if (cycle > xs[t].r - 60) fail($sformatf("commit %0d cannot be armed in time", c));
      while (cycle < xs[t].r - 60) step();
      reg_check_access(REG_TARGET, 1, ADDR_ENABLE, commits[c].enable, 0, 0);
      reg_check_access(REG_TARGET, 1, ADDR_DELAY, commits[c].delay, 0, 0);
      reg_check_access(REG_TARGET, 1, ADDR_CHIP_ID, commits[c].chip, 0, 0);
      commit_pending = 1'b1;
      if (m_side_delay_change !== (commits[c].delay != m_side_delay))
        fail("m_side_delay_change does not follow the shadow delay");
      if (pending_writes) begin
        reg_check_access(REG_TARGET, 1, ADDR_DELAY, (commits[c].delay + 1) % 512, 0, 1);
        reg_check_access(REG_TARGET, 0, ADDR_DELAY, 0, commits[c].delay, 0);
      end
      while (cycle <= commits[c].done) step();
      commit_pending = 1'b0;
      note("commit");
    end
  endtask

  task automatic check_final_registers();
    bit [31:0] status;
    int last = commits.size() > 0 ? commits[$].token : -1;
    status[1:0]   = last >= 0 ? xs[last].enable : 2'b00;
    status[2]     = probation[0] != 0;
    status[3]     = probation[1] != 0;
    status[7:4]   = 0;
    status[16:8]  = last >= 0 ? 9'(xs[last].delay) : 9'd0;
    status[23:17] = 0;
    status[31:24] = last >= 0 ? xs[last].chip : 8'd0;
    reg_check_access(REG_TARGET, 0, ADDR_STATUS, 0, status, 0);
    for (int k = 0; k < SIDES; k++) begin
      reg_check_access(REG_TARGET, 0, ADDR_LANE + 'h20 * k, 0, lanes.lanes[k].tag_errors, 0);
      reg_check_access(REG_TARGET, 0, ADDR_LANE + 'h20 * k + 4, 0, lanes.lanes[k].underflows, 0);
      reg_check_access(REG_TARGET, 0, ADDR_LANE + 'h20 * k + 8, 0, lanes.lanes[k].overflows, 0);
      reg_check_access(REG_TARGET, 0, ADDR_LANE + 'h20 * k + 12, 0, lanes.lanes[k].aborts, 0);
      reg_check_access(REG_TARGET, 1, ADDR_LANE + 'h20 * k + 16, 0, 0, 0);
      reg_check_access(REG_TARGET, 0, ADDR_LANE + 'h20 * k, 0, 0, 0);
      reg_check_access(REG_TARGET, 0, ADDR_LANE + 'h20 * k + 12, 0, 0, 0);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    gen = new(seed);
    lanes = new();
    lanes.limit = `BCP_SIDE_OVERFLOW_WORDS;
    foreach (lanes.input_from[i]) lanes.input_from[i] = 0;
    probation[0] = 2;
    probation[1] = 2;
    lane_state   = 0;
    parse_options();
    plan_crossings();
    plan_flushes();
    plan_resyncs();
    plan_streams();
    end_cycle = 0;
    foreach (xs[i]) if (xs[i].kept && xs[i].s + 40 > end_cycle) end_cycle = xs[i].s + 40;
    foreach (resync_expected[t]) if (t + 10 > end_cycle) end_cycle = t + 10;
    watchdog = end_cycle + 4000;

    // reset, then the register rules before any crossing
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cycle = -400;
    step();
    fork
      begin
        check_reset_registers();
        check_register_rules();
        if (cycle >= BASE_P0) fail("register checks ran into the traffic");
        run_commits();
      end
      forever begin
        drive_cycle();
        step();
      end
    join_any
    while (cycle < end_cycle) step();
    check_final_registers();

    foreach (require[i]) begin
      string name;
      case (require[i])
        "u": name = "underflow";
        "o": name = "overflow";
        "a": name = "abort";
        "d": name = "dropped";
        "n": name = "newer";
        "c": name = "cut";
        "m": name = "missing";
        "s": name = "side release dropped";
        "b": name = "bypass";
        "f": name = "flush";
        "r": name = "resync";
        "z": name = "zeroed";
        "U": name = "used";
        "e": name = "input enabled";
        "q": name = "input disabled";
        "k": name = "tau key";
        "l": name = "latency change";
        "t": name = "flush at a token";
        default: name = "";
      endcase
      if (name != "" && !seen.exists(name) && !lanes.seen.exists(name))
        fail($sformatf("no %s was exercised", name));
    end
    if (max_waiting < min_waiting)
      fail($sformatf("at most %0d crossings waited, %0d asked for", max_waiting, min_waiting));
    foreach (seen[name]) $display("%s: %0d", name, seen[name]);
    foreach (lanes.seen[name]) $display("lane %s: %0d", name, lanes.seen[name]);
    $display("most crossings waiting: %0d", max_waiting);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
