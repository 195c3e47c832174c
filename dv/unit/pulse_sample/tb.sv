`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

module tb;

  localparam int WORDS = `BCP_PULSE_SAMPLE_WORDS;
  localparam int XING = `BCP_WORDS_PER_XING;
  localparam int PLAY_WORDS = `BCP_PULSE_PLAY_WORDS;
  localparam int NEVER = 1 << 30;

  // seeded xorshift generator
  class rng_t;
    bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h9e3779b9, seed} ^ 64'h2545f4914f6cdd1d;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // device under test
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic [              `BCP_WORD_W-1:0] s_sample_data;
  logic                                 s_sample_valid;
  logic                                 s_sample_sof;
  logic                                 phase_zero;
  logic                                 run_restart;
  logic                                 xing_record;
  logic [`BCP_PULSE_SAMPLE_PHASE_W-1:0] sample_phase;
  logic                                 phase_change;
  logic                                 play_enable;
  logic [   `BCP_PULSE_CROSSINGS_W-1:0] play_length;
  logic                                 play_active;
  logic                                 play_en;
  logic                                 play_we;
  logic [    `BCP_PULSE_BUF_ADDR_W-1:0] play_addr;
  logic [              `BCP_WORD_W-1:0] play_wdata;
  logic [              `BCP_WORD_W-1:0] play_rdata;
  logic                                 m_word_valid;
  logic [  `BCP_PULSE_WORD_INDEX_W-1:0] m_word_index;
  logic [       `BCP_PULSE_GROUP_W-1:0] m_word_data;
  logic                                 m_word_run_start;
  logic                                 m_word_prev_bad;
  logic [              `BCP_WORD_W-1:0] m_spy_word;
  logic                                 m_bad_valid;
  logic                                 m_bad;
  logic                                 m_bad_run_start;

  bcp_pulse_sample dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_sample_data   (s_sample_data),
      .s_sample_valid  (s_sample_valid),
      .s_sample_sof    (s_sample_sof),
      .phase_zero      (phase_zero),
      .run_restart     (run_restart),
      .xing_record     (xing_record),
      .sample_phase    (sample_phase),
      .phase_change    (phase_change),
      .play_enable     (play_enable),
      .play_length     (play_length),
      .play_active     (play_active),
      .play_en         (play_en),
      .play_we         (play_we),
      .play_addr       (play_addr),
      .play_wdata      (play_wdata),
      .play_rdata      (play_rdata),
      .m_word_valid    (m_word_valid),
      .m_word_index    (m_word_index),
      .m_word_data     (m_word_data),
      .m_word_run_start(m_word_run_start),
      .m_word_prev_bad (m_word_prev_bad),
      .m_spy_word      (m_spy_word),
      .m_bad_valid     (m_bad_valid),
      .m_bad           (m_bad),
      .m_bad_run_start (m_bad_run_start)
  );

  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // knobs
  int unsigned seed = 1;
  int segments = 1;
  int length = 6000;
  int first_phase = -1;
  int restart_percent = 0;
  int drop_percent = 0;
  int phase6_percent = 0;
  int change_percent = 0;
  int fault_percent = 0;
  int noise_percent = 0;
  bit play = 1'b0;
  int reset_cycles = 0;
  bit walk = 1'b0;
  string required = "";

  int errors = 0;
  rng_t rng;

  // inputs of one segment, cycle 0 being the first cycle after reset
  bit pz[], rr[], xr[], pc[], pe[];
  bit valid[], sof[];
  bit [63:0] data[];
  int sp[], plen[];

  // outputs seen
  bit seen_wv[], seen_wrs[], seen_wpb[], seen_bv[], seen_bb[], seen_brs[], seen_pa[];
  int seen_wi[];
  bit [59:0] seen_wd[];
  bit [63:0] seen_spy[];

  // playback buffer writes of the segment, cycle and word per address
  int write_cycle[PLAY_WORDS][$];
  bit [63:0] write_word[PLAY_WORDS][$];

  // scenarios reached
  int count_crossings = 0;
  int count_recorded = 0;
  int count_dropped = 0;
  int count_bad = 0;
  int count_missing = 0;
  int count_sof = 0;
  int count_doubled = 0;
  int count_shortened[10];
  int count_phase6 = 0;
  int count_phase6_open = 0;
  int count_cut = 0;
  int count_changes = 0;
  int count_played = 0;
  int count_switch = 0;
  int count_unwritten_played = 0;
  int count_wrap = 0;
  int count_superseded = 0;
  int count_reads = 0;
  int count_unwritten_reads = 0;
  int count_prev_bad = 0;
  int count_words = 0;
  int count_reset_slot[XING];

  function automatic bit [63:0] buffer_at(int address, int at);
    bit [63:0] word = '0;
    for (int i = 0; i < write_cycle[address].size(); i++)
    if (write_cycle[address][i] < at) word = write_word[address][i];
    return word;
  endfunction

  function automatic bit written_at(int address, int at);
    return write_cycle[address].size() > 0 && write_cycle[address][0] < at;
  endfunction

  // timing, sample phase and the sample source of one segment
  function automatic void generate_segment(int len);
    int start;
    int current_sp;
    bit restart_next;
    pz = new[len];
    rr = new[len];
    xr = new[len];
    pc = new[len];
    pe = new[len];
    valid = new[len];
    sof = new[len];
    data = new[len];
    sp = new[len];
    plen = new[len];
    foreach (pz[i]) begin
      pz[i] = 0;
      rr[i] = 0;
      xr[i] = 0;
      pc[i] = 0;
      pe[i] = 0;
      valid[i] = rng.chance(noise_percent);
      sof[i] = rng.chance(30);
      data[i] = rng.next();
      plen[i] = 1;
    end

    current_sp = first_phase >= 0 ? first_phase : rng.below(XING);
    foreach (sp[i]) sp[i] = current_sp;

    // crossings, each either ten cycles long or ended by a restarting strobe
    start = 3 + rng.below(20);
    restart_next = 1'b1;
    while (start < len) begin
      int next;
      bit restart;
      restart = 1'b0;
      if (rng.chance(restart_percent)) begin
        restart = 1'b1;
        if (rng.chance(drop_percent)) next = start + 1 + rng.below(5);
        else if (rng.chance(phase6_percent)) next = start + 6;
        else next = start + 6 + rng.below(5);
      end else begin
        next = start + XING;
      end
      pz[start] = 1'b1;
      rr[start] = restart_next;
      // a restarting strobe in phase 6 takes the record's cycle, so the crossing has none
      if (next - start >= 7 && start + 6 < len) begin
        xr[start+6] = 1'b1;
        // a sample phase commit on this crossing switches after its slot opened
        if (rng.chance(change_percent)) begin
          int new_sp;
          int switch_at;
          new_sp = (current_sp + 1 + rng.below(XING - 1)) % XING;
          pc[start+6] = 1'b1;
          switch_at = start + current_sp + 1;
          if (switch_at < start + 6) switch_at = start + 6;
          switch_at += rng.below(start + XING + 1 - switch_at);
          if (switch_at > next) switch_at = next;
          for (int i = switch_at; i < len; i++) sp[i] = new_sp;
          current_sp = new_sp;
        end
      end
      emit_crossing(start, len);
      restart_next = restart;
      start = next;
    end

    // playback switched on and off in long stretches, after a first stretch of buffer writes
    if (play) begin
      int at = 150 + rng.below(300);
      bit on = 1'b0;
      while (at < len) begin
        int stretch = on ? 30 + rng.below(300) : 50 + rng.below(600);
        on = !on;
        for (int i = at; i < len && i < at + stretch; i++) pe[i] = on;
        at += stretch;
      end
    end
  endfunction

  // the cycle whose edge takes the reset, moved back onto slot cycle `slot` of the last slot
  // that reaches it whole
  function automatic int end_on_slot(int len, int slot);
    for (int c = len - 1; c >= 0; c--) begin
      if (pz[c] && c + sp[c] + slot < len) begin
        int at = c + sp[c] + slot;
        bit whole = 1'b1;
        for (int j = c + 1; j <= at; j++) if (pz[j] && (rr[j] || j + sp[j] <= at)) whole = 1'b0;
        if (whole) return at;
      end
    end
    return len;
  endfunction

  // the eight words of a crossing at the source's phase, with faults
  function automatic void emit_crossing(int start, int len);
    int source_phase = sp[start];
    int fault = rng.chance(fault_percent) ? 1 + rng.below(5) : 0;
    int pick = rng.below(WORDS);
    if (fault == 5) source_phase += rng.chance(50) ? 1 : -1;
    for (int w = 0; w < WORDS; w++) begin
      int at = start + source_phase + w;
      if (at < 0 || at >= len) continue;
      valid[at] = 1'b1;
      sof[at]   = w == 0;
      data[at]  = rng.next();
      if (rng.chance(10)) data[at][9:0] = 10'd1023;
      if (fault == 1 && w == pick) valid[at] = 1'b0;
      if (fault == 2 && w == pick) sof[at] = !sof[at];
    end
    // doubled words, or words early for the next crossing
    if (fault == 3 || fault == 4) begin
      int at = start + source_phase + WORDS + (fault == 3 ? 0 : 1);
      if (at < len) begin
        valid[at] = 1'b1;
        sof[at]   = rng.chance(50);
      end
    end
  endfunction

  // expected outputs of a segment from the sample input rules of the interface specification
  task automatic check_segment(int len, int last);
    int starts[$];
    int restarts[$];
    int count;
    int next_start[];
    bit recorded[];
    int phase_of[];
    int open_at[];
    int end_at[];
    bit played[];
    int pattern[];
    bit bad[];
    bit run_start[];
    bit prev_bad[];
    bit [63:0] spy[][WORDS];
    bit expect_wv[], expect_bv[], expect_pa[];
    int owner[];
    int word_of[];
    int bad_owner[];
    int pattern_next;
    bit last_source;
    int last_recorded;
    int reported;

    for (int c = 0; c < len; c++) begin
      if (pz[c]) starts.push_back(c);
      if (pz[c] && rr[c]) restarts.push_back(c);
    end
    count = starts.size();
    next_start = new[count];
    recorded = new[count];
    phase_of = new[count];
    open_at = new[count];
    end_at = new[count];
    played = new[count];
    pattern = new[count];
    bad = new[count];
    run_start = new[count];
    prev_bad = new[count];
    spy = new[count];

    for (int k = 0; k < count; k++) begin
      next_start[k] = k + 1 < count ? starts[k+1] : NEVER;
      recorded[k] = next_start[k] - starts[k] >= 7;
      phase_of[k] = sp[starts[k]];
      open_at[k] = starts[k] + phase_of[k] < next_start[k] && starts[k] + phase_of[k] < len ?
          starts[k] + phase_of[k] : -1;
    end

    // a slot ends early where the next slot begins and at a restarting strobe
    for (int k = 0; k < count; k++) begin
      end_at[k] = -1;
      if (open_at[k] < 0) continue;
      end_at[k] = open_at[k] + XING;
      for (int j = k + 1; j < count; j++)
      if (open_at[j] >= 0) begin
        if (open_at[j] < end_at[k]) end_at[k] = open_at[j];
        break;
      end
      foreach (restarts[i])
      if (restarts[i] > open_at[k] && restarts[i] < end_at[k]) end_at[k] = restarts[i];
      if (end_at[k] > len) end_at[k] = len;
    end

    // source of each slot and the pattern crossing it plays
    pattern_next = 0;
    last_source  = 1'b0;
    for (int k = 0; k < count; k++) begin
      played[k] = open_at[k] >= 0 && pe[open_at[k]];
      pattern[k] = 0;
      run_start[k] = rr[starts[k]];
      if (open_at[k] < 0) continue;
      if (played[k] != last_source) run_start[k] = 1'b1;
      last_source = played[k];
      if (played[k]) begin
        pattern[k]   = pattern_next;
        pattern_next = pattern_next + 1 >= plen[open_at[k]] ? 0 : pattern_next + 1;
        if (pattern_next == 0 && plen[open_at[k]] > 1) count_wrap++;
      end else begin
        pattern_next = 0;
      end
    end

    // words as used and bad crossings
    for (int k = 0; k < count; k++) begin
      bad[k] = 1'b0;
      for (int w = 0; w < XING; w++) begin
        int c = open_at[k] + w;
        bit word_valid;
        bit word_sof;
        bit [59:0] word;
        word_valid = 1'b0;
        word_sof = 1'b0;
        word = '0;
        if (open_at[k] >= 0 && c < end_at[k]) begin
          if (played[k]) begin
            int address = pattern[k] * WORDS + w;
            if (w < WORDS) begin
              word_valid = 1'b1;
              word_sof = w == 0;
              word = buffer_at(address, c);
              if (recorded[k] && !written_at(address, c)) count_unwritten_played++;
            end
          end else begin
            if (w < WORDS && !valid[c]) begin
              bad[k] = 1'b1;
              if (recorded[k]) count_missing++;
            end
            if (w < WORDS && valid[c] && sof[c] != (w == 0)) begin
              bad[k] = 1'b1;
              if (recorded[k]) count_sof++;
            end
            if (w >= WORDS && valid[c]) begin
              bad[k] = 1'b1;
              if (recorded[k]) count_doubled++;
            end
            word_valid = valid[c];
            word_sof = valid[c] && sof[c];
            word = valid[c] ? data[c][59:0] : '0;
          end
        end
        if (w < WORDS) spy[k][w] = {1'b0, played[k], word_sof, word_valid, word};
      end

      // shortened by a timing resync, or cut before word 7 by a restarting strobe
      if (recorded[k] && next_start[k] < starts[k] + XING && rr[next_start[k]]) begin
        bad[k] = 1'b1;
        count_shortened[next_start[k]-starts[k]]++;
      end
      foreach (restarts[i])
      if (restarts[i] > starts[k] && restarts[i] <= starts[k] + phase_of[k] + 7) begin
        bad[k] = 1'b1;
        if (recorded[k]) count_cut++;
      end
    end

    // a sample phase commit makes its target and the next recorded crossing bad
    last_recorded = -1;
    for (int k = 0; k < count; k++) begin
      if (!recorded[k]) continue;
      if (starts[k] + 6 < len && pc[starts[k]+6]) begin
        bad[k] = 1'b1;
        count_changes++;
      end
      if (last_recorded >= 0 && pc[starts[last_recorded]+6]) bad[k] = 1'b1;
      prev_bad[k]   = last_recorded >= 0 && bad[last_recorded];
      last_recorded = k;
    end

    // words in cycles 11 to 18 of each recorded crossing, unless a later crossing's words start
    expect_wv = new[last + 1];
    expect_bv = new[last + 1];
    expect_pa = new[last + 1];
    owner = new[last + 1];
    word_of = new[last + 1];
    bad_owner = new[last + 1];
    foreach (expect_wv[c]) begin
      expect_wv[c] = 1'b0;
      expect_bv[c] = 1'b0;
      expect_pa[c] = 1'b0;
    end
    for (int k = 0; k < count; k++) begin
      int later;
      if (!recorded[k]) continue;
      later = NEVER;
      for (int j = k + 1; j < count; j++)
      if (recorded[j]) begin
        later = starts[j] + `BCP_PULSE_ALIGN_CYCLE;
        break;
      end
      for (int w = 0; w < WORDS; w++) begin
        int c = starts[k] + `BCP_PULSE_ALIGN_CYCLE + w;
        if (c > last) break;
        if (c >= later) begin
          count_superseded++;
          break;
        end
        expect_wv[c] = 1'b1;
        owner[c] = k;
        word_of[c] = w;
      end
      if (starts[k] + `BCP_PULSE_BAD_CYCLE <= last) begin
        expect_bv[starts[k]+`BCP_PULSE_BAD_CYCLE] = 1'b1;
        bad_owner[starts[k]+`BCP_PULSE_BAD_CYCLE] = k;
      end
    end

    // active from the cycle after a played slot opens until the cycle after one that is not
    for (int k = 0; k < count; k++) begin
      if (open_at[k] < 0) continue;
      for (int c = open_at[k] + 1; c <= last; c++) expect_pa[c] = played[k];
    end

    // compare
    reported = 0;
    for (int c = 0; c <= last; c++) begin
      bit fail = 1'b0;
      if (seen_wv[c] !== expect_wv[c] || seen_bv[c] !== expect_bv[c] || seen_pa[c] !== expect_pa[c])
        fail = 1'b1;
      if (expect_wv[c] && (seen_wi[c] != word_of[c] || seen_wd[c] !== spy[owner[c]][word_of[c]][59:0] ||
          seen_spy[c] !== spy[owner[c]][word_of[c]] || seen_wrs[c] !== run_start[owner[c]] ||
          seen_wpb[c] !== prev_bad[owner[c]]))
        fail = 1'b1;
      if (expect_bv[c] && (seen_bb[c] !== bad[bad_owner[c]] ||
          seen_brs[c] !== run_start[bad_owner[c]]))
        fail = 1'b1;
      if (fail) begin
        errors++;
        if (reported < 10) begin
          reported++;
          $error(
              "segment cycle %0d: expected word valid %0b bad valid %0b play active %0b, seen %0b %0b %0b",
              c, expect_wv[c], expect_bv[c], expect_pa[c], seen_wv[c], seen_bv[c], seen_pa[c]);
          if (expect_wv[c])
            $error(
                "  crossing at %0d word %0d: expected spy %h run start %0b prev bad %0b, seen index %0d data %h spy %h run start %0b prev bad %0b",
                starts[owner[c]],
                word_of[c],
                spy[owner[c]][word_of[c]],
                run_start[owner[c]],
                prev_bad[owner[c]],
                seen_wi[c],
                seen_wd[c],
                seen_spy[c],
                seen_wrs[c],
                seen_wpb[c]
            );
          if (expect_bv[c])
            $error(
                "  crossing at %0d: expected bad %0b run start %0b, seen %0b %0b",
                starts[bad_owner[c]],
                bad[bad_owner[c]],
                run_start[bad_owner[c]],
                seen_bb[c],
                seen_brs[c]
            );
        end
      end
    end

    // scenario counts over crossings whose outputs were compared
    for (int k = 0; k < count; k++) begin
      if (starts[k] + `BCP_PULSE_BAD_CYCLE > last) continue;
      count_crossings++;
      if (!recorded[k]) count_dropped++;
      else count_recorded++;
      if (next_start[k] - starts[k] == 6) begin
        count_phase6++;
        if (open_at[k] >= 0) count_phase6_open++;
      end
      if (recorded[k] && bad[k]) count_bad++;
      if (recorded[k] && prev_bad[k]) count_prev_bad++;
      if (recorded[k] && played[k]) count_played++;
      if (recorded[k] && run_start[k] && !rr[starts[k]]) count_switch++;
    end
  endtask

  task automatic require(bit condition, string what);
    if (!condition) begin
      $error("scenario not reached in this run: %s", what);
      errors++;
    end
  endtask

  task automatic drive_idle_port();
    s_sample_valid <= rng.chance(50);
    s_sample_sof   <= rng.chance(50);
    s_sample_data  <= rng.next();
    phase_zero     <= rng.chance(20);
    run_restart    <= rng.chance(50);
    xing_record    <= rng.chance(20);
    phase_change   <= rng.chance(20);
    sample_phase   <= rng.below(XING);
    play_enable    <= rng.chance(50);
    play_en        <= 1'b0;
    play_we        <= 1'b0;
  endtask

  // one segment: inputs 0 to len - 1, outputs 0 to len; reset follows unless it is the last
  task automatic run_segment(int len, bit final_segment, int slot);
    int current_length;
    int read_address;
    bit read_pending;
    bit on_slot = 1'b0;
    generate_segment(len);
    if (walk && !final_segment) begin
      int at = end_on_slot(len, slot);
      on_slot = at < len;
      if (on_slot) count_reset_slot[slot]++;
      len = at;
    end
    seen_wv  = new[len + 1];
    seen_wi  = new[len + 1];
    seen_wd  = new[len + 1];
    seen_wrs = new[len + 1];
    seen_wpb = new[len + 1];
    seen_spy = new[len + 1];
    seen_bv  = new[len + 1];
    seen_bb  = new[len + 1];
    seen_brs = new[len + 1];
    seen_pa  = new[len + 1];
    for (int a = 0; a < PLAY_WORDS; a++) begin
      write_cycle[a].delete();
      write_word[a].delete();
    end
    current_length = 1 + rng.below(`BCP_PULSE_MAX_CROSSINGS);
    read_pending   = 1'b0;
    read_address   = 0;

    for (int c = 0; c <= len; c++) begin
      @(negedge clk);
      seen_wv[c]  = m_word_valid;
      seen_wi[c]  = m_word_index;
      seen_wd[c]  = m_word_data;
      seen_wrs[c] = m_word_run_start;
      seen_wpb[c] = m_word_prev_bad;
      seen_spy[c] = m_spy_word;
      seen_bv[c]  = m_bad_valid;
      seen_bb[c]  = m_bad;
      seen_brs[c] = m_bad_run_start;
      seen_pa[c]  = play_active;

      // the word read in the cycle before
      if (read_pending) begin
        bit [63:0] expected = buffer_at(read_address, c - 1);
        count_reads++;
        if (!written_at(read_address, c - 1)) count_unwritten_reads++;
        if (play_rdata !== expected) begin
          $error("segment cycle %0d: buffer word %0d read %h, expected %h", c, read_address,
                 play_rdata, expected);
          errors++;
        end
        read_pending = 1'b0;
      end

      if (c == len) begin
        if (final_segment) break;
        if (on_slot)
          $display("reset at %0t on slot cycle %0d at sample phase %0d", $time, slot, sp[len]);
        rst_n <= 1'b0;
        drive_idle_port();
        break;
      end

      rst_n          <= 1'b1;
      s_sample_valid <= valid[c];
      s_sample_sof   <= sof[c];
      s_sample_data  <= data[c];
      phase_zero     <= pz[c];
      run_restart    <= pz[c] ? rr[c] : rng.chance(50);
      xing_record    <= xr[c];
      phase_change   <= xr[c] ? pc[c] : 1'b0;
      sample_phase   <= sp[c];
      play_enable    <= pe[c];

      // buffer access and PLAY_LENGTH only while playback is off, as control enforces
      play_en        <= 1'b0;
      play_we        <= 1'b0;
      play_addr      <= rng.next();
      play_wdata     <= rng.next();
      if (!pe[c] && !play_active) begin
        if (rng.chance(2)) current_length = rng.chance(30) ? 1 : 1 + rng.below(6);
        if (rng.chance(25)) begin
          int address = rng.below(PLAY_WORDS);
          bit [63:0] word = rng.next();
          play_en   <= 1'b1;
          play_addr <= address;
          if (rng.chance(40)) begin
            play_we    <= 1'b1;
            play_wdata <= word;
            write_cycle[address].push_back(c);
            write_word[address].push_back(word);
          end else begin
            read_pending = 1'b1;
            read_address = address;
          end
        end
      end
      plen[c] = current_length;
      play_length <= current_length;
    end

    check_segment(len, final_segment ? len - 1 : len);

    if (!final_segment) begin
      // outputs take their reset values from the cycle after the first reset cycle
      repeat (reset_cycles > 0 ? reset_cycles - 1 : 1 + rng.below(
          3
      )) begin
        @(negedge clk);
        if (m_word_valid !== 1'b0 || m_bad_valid !== 1'b0 || play_active !== 1'b0) begin
          $error("cycle %0d: outputs active in reset", cycle);
          errors++;
        end
        drive_idle_port();
      end
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("segments=%d", segments));
    void'($value$plusargs("length=%d", length));
    void'($value$plusargs("phase=%d", first_phase));
    void'($value$plusargs("restart=%d", restart_percent));
    void'($value$plusargs("drop=%d", drop_percent));
    void'($value$plusargs("phase6=%d", phase6_percent));
    void'($value$plusargs("change=%d", change_percent));
    void'($value$plusargs("fault=%d", fault_percent));
    void'($value$plusargs("noise=%d", noise_percent));
    void'($value$plusargs("require=%s", required));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    play = $test$plusargs("play");
    walk = $test$plusargs("walk");
    rng  = new(seed);

    foreach (count_shortened[i]) count_shortened[i] = 0;
    foreach (count_reset_slot[i]) count_reset_slot[i] = 0;
    rst_n = 1'b0;
    play_length = 1;
    play_addr = '0;
    play_wdata = '0;
    drive_idle_port();
    repeat (2 + rng.below(3)) @(negedge clk);

    for (int s = 0; s < segments; s++) begin
      int len;
      len = segments > 1 ? length / 2 + rng.below(length) : length;
      run_segment(len, s == segments - 1, s % XING);
    end

    $display("crossings %0d: recorded %0d, dropped %0d, bad %0d, previous bad %0d, words %0d",
             count_crossings, count_recorded, count_dropped, count_bad, count_prev_bad,
             count_recorded * WORDS - count_superseded);
    $display(
        "missing words %0d, sof errors %0d, doubled words %0d, cut by restart %0d, sample phase commits %0d",
        count_missing, count_sof, count_doubled, count_cut, count_changes);
    $display(
        "ended unrecorded in phase 6 %0d (%0d with an open slot), shortened in phase 7 %0d, 8 %0d, 9 %0d, words replaced by a later crossing %0d",
        count_phase6, count_phase6_open, count_shortened[7], count_shortened[8],
        count_shortened[9], count_superseded);
    $display("played %0d, source switches %0d, pattern wraps %0d, unwritten words played %0d",
             count_played, count_switch, count_wrap, count_unwritten_played);
    $display("buffer reads %0d (%0d of unwritten words)", count_reads, count_unwritten_reads);

    require(count_recorded > 0, "recorded crossings");
    foreach (required[i]) begin
      case (required[i])
        "m": require(count_missing > 0, "missing word");
        "s": require(count_sof > 0, "start-of-frame error");
        "d": require(count_doubled > 0, "doubled word");
        "r":
        require(
            count_phase6 > 0 && count_shortened[7] > 0 && count_shortened[8] > 0 &&
                    count_shortened[9] > 0 && count_cut > 0 && count_superseded > 0,
            "crossings ended in phase 6, shortened in phases 7 to 9 and slots cut by a restart");
        "6":
        require(count_phase6_open > 0,
                "crossings ended unrecorded in phase 6 with their slot open");
        "x": require(count_dropped > 0, "crossing dropped by a restart");
        "c": require(count_changes > 0, "sample phase commit");
        "w":
        foreach (count_reset_slot[i])
        require(count_reset_slot[i] > 0, $sformatf("reset on slot cycle %0d", i));
        "p":
        require(
            count_played > 0 && count_switch > 0 && count_wrap > 0 &&
                    count_unwritten_played > 0 && count_unwritten_reads > 0,
            "played slots, source switches, pattern wrap and unwritten words");
        default: ;
      endcase
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (3000000) @(posedge clk);
    $fatal(1, "watchdog: cycle limit reached in cycle %0d", cycle);
  end

endmodule
