`timescale 1ns / 1ps
`include "bcp_defines.vh"

module tb;
  import align_model_pkg::*;

  localparam int WATCHDOG = 200000;
  localparam int AHEAD = 15;
  localparam int BEAM_START = 40;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic [          LINKS-1:0] s_rx_valid = '0;
  logic [       LINKS*64-1:0] s_rx_data = '0;
  logic [          LINKS-1:0] s_rx_first = '0;
  logic [          LINKS-1:0] s_rx_last = '0;
  logic [       LINKS*12-1:0] s_rx_tag = '0;
  logic [          LINKS-1:0] s_rx_crc_ok = '0;
  logic [          LINKS-1:0] s_rx_bcn_ok = '0;
  logic [          LINKS-1:0] s_rx_abort = '0;
  logic [          LINKS-1:0] s_rx_locked = '0;
  logic [          LINKS-1:0] s_rx_lock_lost = '0;
  logic                       s_xing_valid = 1'b0;
  logic [               11:0] s_xing_bunch = '0;
  logic [                9:0] s_xing_seq = '0;
  logic                       s_xing_commit = 1'b0;
  logic                       timing_resync = 1'b0;
  logic                       m_valid;
  logic [                3:0] m_index;
  logic [ TOWER_LINKS*64-1:0] m_data;
  logic [ STRIP_LINKS*64-1:0] m_strip_data;
  logic [    STRIP_LINKS-1:0] m_strip_enable;
  logic [    STRIP_LINKS-1:0] strip_enable;
  logic [               11:0] m_bunch;
  logic [                9:0] m_seq;
  logic                       m_token;
  logic [        LINKS*8-1:0] m_status;
  logic [          LINKS-1:0] error;
  logic [                7:0] m_latency;
  logic [`BCP_REG_ADDR_W-1:0] s_reg_addr = '0;
  logic [`BCP_REG_DATA_W-1:0] s_reg_wdata = '0;
  logic                       s_reg_write = 1'b0;
  logic                       s_reg_read = 1'b0;
  logic                       s_reg_sel = 1'b0;
  logic [`BCP_REG_DATA_W-1:0] m_reg_rdata;
  logic                       m_reg_ack;
  logic                       m_reg_err;

  always #1.25 clk = ~clk;

  bcp_link_align dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_rx_valid    (s_rx_valid),
      .s_rx_data     (s_rx_data),
      .s_rx_first    (s_rx_first),
      .s_rx_last     (s_rx_last),
      .s_rx_tag      (s_rx_tag),
      .s_rx_crc_ok   (s_rx_crc_ok),
      .s_rx_bcn_ok   (s_rx_bcn_ok),
      .s_rx_abort    (s_rx_abort),
      .s_rx_locked   (s_rx_locked),
      .s_rx_lock_lost(s_rx_lock_lost),
      .s_xing_valid  (s_xing_valid),
      .s_xing_bunch  (s_xing_bunch),
      .s_xing_seq    (s_xing_seq),
      .s_xing_commit (s_xing_commit),
      .timing_resync (timing_resync),
      .m_valid       (m_valid),
      .m_index       (m_index),
      .m_data        (m_data),
      .m_strip_data  (m_strip_data),
      .m_bunch       (m_bunch),
      .m_seq         (m_seq),
      .m_token       (m_token),
      .m_status      (m_status),
      .m_strip_enable(m_strip_enable),
      .error         (error),
      .m_latency     (m_latency),
      .strip_enable  (strip_enable),
      .s_reg_addr    (s_reg_addr),
      .s_reg_wdata   (s_reg_wdata),
      .s_reg_write   (s_reg_write),
      .s_reg_read    (s_reg_read),
      .s_reg_sel     (s_reg_sel),
      .m_reg_rdata   (m_reg_rdata),
      .m_reg_ack     (m_reg_ack),
      .m_reg_err     (m_reg_err)
  );

  typedef struct {
    int        word;
    bit [31:0] value;
  } reg_write_t;

  typedef struct {
    int old_latency;
    int new_latency;
  } change_t;

  rng                gen;
  rng                gen_strip;
  align_model        model;
  rx_beat_t          plan                          [longint];
  int                last_word_at                  [LINKS];
  int                offset                        [LINKS];
  release_t          releases                      [    $];
  reg_write_t        scenario_writes               [    $];
  bit                commit_at                     [int];
  change_t           change_at                     [int];
  int                resync_at                     [int];
  int                errors = 0;
  int                cycle = 0;
  int                beam_bunch0;

  // run options
  int                crossings = 300;
  int                latency = 40;
  int                skew = 64;
  int                gap_percent = 0;
  int                gap_slack = 0;
  int                missing_percent = 0;
  int                late_percent = 0;
  int                stall_percent = 0;
  int                newer_percent = 0;
  int                older_percent = 0;
  int                far_percent = 0;
  int                abort_percent = 0;
  int                loss_percent = 0;
  int                status_percent = 5;
  int                reg_percent = 0;
  int                reset_at = -1;
  int                reset_cycles = 4;
  int                early_link = -1;
  int                fit = -1;
  int                commit_percent = 0;
  bit                min_latency = 0;
  bit                below_min = 0;
  bit                repeat_header = 0;
  bit                token_skip = 0;
  bit                same_skew = 0;
  string             changes = "";
  string             resyncs = "";
  string             require = "";

  // strip links: traffic on their ports and STRIP_ENABLE changes as crossing:mask
  bit                strip_traffic = 0;
  bit                strip_regs = 0;
  bit                strip_latest = 0;
  int                strip_slack = -1;
  int                strip_slack_low = 0;
  bit                strip_edge = 0;
  int                strip_start = -1;
  string             strip_changes = "";
  int                strip_at                      [int];
  int                latest_link = TOWER_LINKS - 1;
  bit                strip_faults;

  // local timing, as control would produce it
  bit                phase_set;
  int                phase;
  int                local_index;
  bit         [11:0] local_bunch;
  bit         [ 9:0] local_seq;
  bit                record_made;

  // register channel
  bit                reg_pending = 0;
  bit                reg_expect_err;
  bit         [31:0] reg_expect_data;
  int                reg_word;
  bit                reg_is_write;

  // release monitor
  release_t          current;
  int                last_index0 = -1000;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic int beam_p0(int k);
    return BEAM_START + 10 * k;
  endfunction

  function automatic int beam_bunch(int k);
    return (beam_bunch0 + k) % BUNCHES;
  endfunction

  function automatic longint key(int at, int link);
    return longint'(at) * 32 + link;
  endfunction

  function automatic void put(int at, int link, rx_beat_t beat);
    rx_beat_t old;
    if (plan.exists(key(at, link))) begin
      old = plan[key(at, link)];
      beat.abort |= old.abort;
      beat.lock_lost |= old.lock_lost;
    end
    plan[key(at, link)] = beat;
  endfunction

  // frame of beam crossing k on one link
  function automatic void plan_frame(int k, int link);
    rx_beat_t beat;
    int       start;
    int       low;
    int       high;
    int       spare;
    int       at;
    int       length;
    int       tag;
    int       stall_word;
    rng       draw;

    // strip links draw from their own stream, so tower traffic does not depend on them
    draw = (link < TOWER_LINKS) ? gen : gen_strip;
    if (draw.chance(missing_percent)) return;
    stall_word = draw.chance(stall_percent) ? draw.range(1, 9) : WORDS;
    start = beam_p0(k) + offset[link];
    if (draw.chance(late_percent)) start += draw.range(1, 15);
    tag = beam_bunch(k);
    if (repeat_header && link == 3 && k >= 20) tag = (tag + BUNCHES - 1) % BUNCHES;
    if (draw.chance(newer_percent)) tag = (tag + draw.range(1, 3)) % BUNCHES;
    else if (draw.chance(older_percent)) tag = (tag + BUNCHES - draw.range(1, 3)) % BUNCHES;
    else if (draw.chance(far_percent)) tag = (tag + (draw.chance(50) ? 1781 : 1782)) % BUNCHES;
    else if (tag < 4096 - BUNCHES && draw.chance(20)) tag += BUNCHES;

    low = start;
    if (draw.chance(gap_percent)) low = start - draw.range(0, gap_slack);
    if (low <= last_word_at[link]) low = last_word_at[link] + 1;
    high   = (start + 9 > low + 9) ? start + 9 : low + 9;
    spare  = high - low + 1 - WORDS;
    length = WORDS;
    if (draw.chance(abort_percent)) length = draw.range(1, 9);

    at = low;
    for (int w = 0; w < length; w++) begin
      if (w == stall_word) at += draw.range(1, 6);
      while (spare > 0 && draw.chance(
          50
      )) begin
        at++;
        spare--;
      end
      beat        = '{default: 0};
      beat.valid  = 1;
      beat.first  = (w == 0);
      beat.last   = (w == WORDS - 1);
      beat.data   = draw.next();
      beat.tag    = 12'(tag);
      beat.crc_ok = !draw.chance(status_percent);
      beat.bcn_ok = !draw.chance(status_percent);
      put(at, link, beat);
      last_word_at[link] = at;
      at++;
    end

    // an aborted frame or a lost lock is followed by a silent relock
    if (length < WORDS || draw.chance(loss_percent)) begin
      beat           = '{default: 0};
      beat.lock_lost = 1;
      beat.abort     = (length < WORDS);
      put(at + draw.range(0, 2), link, beat);
      last_word_at[link] = at + 22 + draw.range(0, 10);
    end
  endfunction

  function automatic void plan_links(int k);
    for (int link = 0; link < TOWER_LINKS; link++) plan_frame(k, link);
    if (strip_traffic) for (int link = TOWER_LINKS; link < LINKS; link++) plan_frame(k, link);

    // aborts on the strip links around the release of each STRIP_ENABLE token crossing
    if (strip_edge && strip_at.exists(k - 3)) begin
      rx_beat_t beat;
      beat           = '{default: 0};
      beat.abort     = 1;
      beat.lock_lost = 1;
      for (int j = 0; j < STRIP_LINKS; j++)
      put(beam_p0(k) + latency + j - 5, TOWER_LINKS + j, beat);
    end
  endfunction

  function automatic void parse_pairs(string text, int list);
    int position;
    int first;
    int second;
    string item;
    position = 0;
    while (position < text.len()) begin
      int stop;
      stop = position;
      while (stop < text.len() && text[stop] != ",") stop++;
      item = text.substr(position, stop - 1);
      if ($sscanf(item, "%d:%d", first, second) == 2) begin
        if (list == 1) change_at[first] = '{0, second};
        else if (list == 0) resync_at[first] = second;
        else strip_at[first] = second;
      end else begin
        fail($sformatf("cannot parse %s", item));
      end
      position = stop + 1;
    end
  endfunction

  // control: phase, records at phase 6 and timing resync
  task automatic run_control(output record_t record, output bit resync);
    bit strobe;
    record = '{default: 0};
    resync = 0;
    strobe = 0;
    strobe = (cycle >= BEAM_START) && ((cycle - BEAM_START) % 10 == 0);
    foreach (resync_at[k]) begin
      if (beam_p0(k) + resync_at[k] == cycle) begin
        resync = phase_set;
        strobe = 1;
      end
    end
    if (!phase_set) begin
      if (strobe) begin
        phase_set   = 1;
        phase       = 0;
        local_index = 0;
        local_bunch = 12'(beam_bunch((cycle - BEAM_START) / 10));
        local_seq   = 0;
        record_made = 0;
      end
      return;
    end
    if (resync) begin
      if (record_made) begin
        local_index++;
        local_bunch = (local_bunch == BUNCHES - 1) ? 0 : local_bunch + 1;
        local_seq++;
      end
      phase       = 0;
      record_made = 0;
    end else begin
      phase = phase + 1;
      if (phase == 10) begin
        phase = 0;
        local_index++;
        local_bunch = (local_bunch == BUNCHES - 1) ? 0 : local_bunch + 1;
        local_seq++;
        record_made = 0;
      end
    end

    // scenario actions at the start of a local crossing
    if (phase == 0 && change_at.exists(local_index)) begin
      scenario_writes.push_back('{0, change_at[local_index].new_latency});
      commit_at[local_index+3] = 1;
      if (token_skip) commit_at[local_index+4] = 1;
    end
    if (phase == 0 && strip_at.exists(local_index)) begin
      scenario_writes.push_back('{4, strip_at[local_index]});
      commit_at[local_index+3] = 1;
    end
    if (phase == 6) begin
      record.valid  = 1;
      record.bunch  = local_bunch;
      record.seq    = local_seq;
      record.commit = commit_at.exists(local_index) || gen.chance(commit_percent);
      record_made   = 1;
    end
  endtask

  function automatic int choose_register(output bit write, output bit [31:0] value);
    int choice;
    int word;
    int reg_links;
    reg_links = strip_regs ? LINKS : TOWER_LINKS;
    choice = gen.below(10);
    write = gen.chance(30);
    value = gen.next();
    if (choice < 3) begin
      word = gen.below(3);
      if (word == 0)
        value = gen.chance(
            80
        ) ? gen.range(
            8, 255
        ) : (gen.chance(
            50
        ) ? gen.below(
            8
        ) : 256 + gen.below(
            100
        ));
      if (word == 1) value = gen.chance(80) ? gen.below(65) : 65 + gen.below(100);
    end else if (choice < 9) begin
      word = 'h40 + 8 * gen.below(reg_links) + (gen.chance(85) ? gen.below(5) : gen.below(8));
      if (write && gen.chance(70)) word = 'h40 + 8 * gen.below(reg_links) + 4;
    end else begin
      word = gen.chance(50) ? 3 + gen.below('h3d) : 'ha0 + gen.below('h360);
    end

    // STRIP_ENABLE and ALIGN_STATUS, from the strip stream
    if (strip_regs && gen_strip.chance(25)) begin
      word  = gen_strip.chance(70) ? 4 : 2;
      write = gen_strip.chance(60);
      value = gen_strip.chance(80) ? 32'(gen_strip.below(1024)) : 32'(gen_strip.next());
    end
    return word;
  endfunction

  function automatic void check_outputs();
    aligned_t expected;
    if (error !== model.error_next)
      fail($sformatf("error: expected %h, seen %h", model.error_next, error));
    if (m_latency !== 8'(model.latency_active))
      fail($sformatf("active latency: expected %0d, seen %0d", model.latency_active, m_latency));
    if (strip_enable !== model.strip_active)
      fail($sformatf("active STRIP_ENABLE: expected %h, seen %h", model.strip_active, strip_enable
           ));
    if (!model.expected.exists(cycle)) begin
      if (m_valid !== 0) fail("m_valid high outside a release");
      return;
    end
    expected = model.expected[cycle];
    model.expected.delete(cycle);
    if (m_valid !== 1 || m_index !== expected.index) begin
      fail($sformatf(
           "expected word %0d of bunch %0d, seen valid %0d index %0d",
           expected.index,
           expected.bunch,
           m_valid,
           m_index
           ));
      return;
    end
    if (m_strip_enable !== expected.strip_enable)
      fail($sformatf(
           "word %0d: expected STRIP_ENABLE %h, seen %h",
           expected.index,
           expected.strip_enable,
           m_strip_enable
           ));
    if (m_bunch !== expected.bunch || m_seq !== expected.seq || m_token !== expected.token)
      fail($sformatf(
           "word %0d: expected bunch %0d seq %0d token %0d, seen %0d %0d %0d",
           expected.index,
           expected.bunch,
           expected.seq,
           expected.token,
           m_bunch,
           m_seq,
           m_token
           ));
    for (int i = 0; i < LINKS; i++) begin
      bit [63:0] seen;
      seen = (i < TOWER_LINKS) ? m_data[64*i+:64] : m_strip_data[64*(i-TOWER_LINKS)+:64];
      if (seen !== expected.data[64*i+:64])
        fail($sformatf(
             "bunch %0d word %0d link %0d: expected %h, seen %h",
             expected.bunch,
             expected.index,
             i,
             expected.data[64*i+:64],
             seen
             ));
      if (expected.index == 9 && m_status[8*i+:8] !== expected.status[8*i+:8])
        fail($sformatf(
             "bunch %0d link %0d status: expected %b, seen %b",
             expected.bunch,
             i,
             expected.status[8*i+:8],
             m_status[8*i+:8]
             ));
    end
  endfunction

  // released crossings for the directed checks
  function automatic void monitor();
    if (!m_valid) return;
    if (m_index == 0) begin
      if (cycle - last_index0 < 10)
        fail($sformatf("releases %0d cycles apart", cycle - last_index0));
      last_index0           = cycle;
      current               = '{default: 0};
      current.release_cycle = cycle - 2;
      current.bunch         = m_bunch;
      current.seq           = m_seq;
      current.token         = m_token;
      current.strip_enable  = m_strip_enable;
    end
    if (m_index == 9) begin
      for (int i = 0; i < LINKS; i++) current.status[i] = m_status[8*i+:8];
      releases.push_back(current);
      if ($test$plusargs("trace")) begin
        string text;
        text = "";
        for (int i = 0; i < LINKS; i++) text = {text, $sformatf(" %02h", current.status[i])};
        $display("release %0d bunch %0d seq %0d token %0d:%s", current.release_cycle,
                 current.bunch, current.seq, current.token, text);
      end
    end
  endfunction

  function automatic void check_register();
    if (!m_reg_ack && m_reg_rdata !== 0)
      fail($sformatf("rdata %h while not acknowledging", m_reg_rdata));
    if (!reg_pending) begin
      if (m_reg_ack) fail("ack without a request");
      return;
    end
    if (m_reg_ack !== 1 || m_reg_err !== reg_expect_err || m_reg_rdata !== reg_expect_data)
      fail($sformatf(
           "register word %h: expected err %0d data %h, seen ack %0d err %0d data %h",
           reg_word,
           reg_expect_err,
           reg_expect_data,
           m_reg_ack,
           m_reg_err,
           m_reg_rdata
           ));
    reg_pending = 0;
  endfunction

  // checks on the list of releases that do not depend on the model
  function automatic void directed_checks();
    int seen_changes;
    seen_changes = 0;
    for (int r = 0; r + 1 < releases.size(); r++) begin
      release_t now;
      release_t after;
      now   = releases[r];
      after = releases[r+1];
      if (after.release_cycle - now.release_cycle < 10) fail("releases closer than ten cycles");
      if (resyncs == "" && changes != "" && now.token) begin
        foreach (change_at[k]) begin
          if (change_at[k].old_latency != 0 && local_bunch_of(k + 3) == now.bunch) begin
            int expected_skip;
            int skipped_now;
            expected_skip = 0;
            if (change_at[k].new_latency < change_at[k].old_latency)
              expected_skip = (change_at[k].old_latency - change_at[k].new_latency + 9) / 10;
            skipped_now = int'(10'(after.seq - now.seq - 1));
            if (skipped_now != expected_skip)
              fail($sformatf(
                   "latency %0d to %0d: %0d crossings skipped, expected %0d",
                   change_at[k].old_latency,
                   change_at[k].new_latency,
                   skipped_now,
                   expected_skip
                   ));
            if (change_at[k].new_latency != change_at[k].old_latency) begin
              for (int i = 0; i < LINKS; i++)
              if (link_on(after, i) && !after.status[i][RESTART])
                fail($sformatf("link %0d without RESTART after a latency change", i));
              if (after.release_cycle - now.release_cycle < 10) fail("release inside the change");
            end
            seen_changes++;
          end
        end
      end
    end
    if (changes != "" && resyncs == "" && seen_changes == 0) fail("no latency change was observed");

    // first release after a timing resync carries RESTART on every link
    foreach (resync_at[k]) begin
      int at;
      at = beam_p0(k) + resync_at[k];
      foreach (releases[r]) begin
        if (releases[r].release_cycle > at) begin
          for (int i = 0; i < LINKS; i++)
          if (link_on(releases[r], i) && !releases[r].status[i][RESTART])
            fail($sformatf("link %0d without RESTART after a resync", i));
          break;
        end
      end
    end

    // every frame in time: nothing missing or underflowed once the links run
    if (min_latency) begin
      foreach (releases[r]) begin
        if (r < 12 || releases[r].release_cycle - latency >= beam_p0(crossings)) continue;
        for (int i = 0; i < LINKS; i++)
        if (link_on(
                releases[r], i
            ) && (!releases[r].status[i][PRESENT] || releases[r].status[i][UNDERFLOW]))
          fail($sformatf(
               "bunch %0d link %0d status %b at the smallest latency",
               releases[r].bunch,
               i,
               releases[r].status[i]
               ));
      end
    end
    if (below_min) begin
      int late;
      late = 0;
      foreach (releases[r]) if (r >= 3 && !releases[r].status[latest_link][PRESENT]) late++;
      if (late == 0) fail("one cycle below the smallest latency the latest link was never late");
    end

    // repeated header: one drop, then matched frames again
    if (repeat_header) begin
      int drops;
      int present_after;
      drops = 0;
      present_after = 0;
      foreach (releases[r]) begin
        if (releases[r].status[3][DROPPED]) begin
          drops++;
          present_after = 0;
        end else if (releases[r].status[3][PRESENT]) begin
          present_after++;
        end
      end
      if (drops != 1) fail($sformatf("repeated header: %0d drops, expected one", drops));
      if (present_after < 20)
        fail($sformatf("repeated header: only %0d matched frames after the drop", present_after));
    end

    strip_checks();

    if (token_skip) begin
      int tokens;
      tokens = 0;
      foreach (releases[r]) tokens += releases[r].token;
      if (tokens != 2 * change_at.size())
        fail($sformatf("%0d tokens released, expected %0d", tokens, 2 * change_at.size()));
    end
  endfunction

  function automatic bit link_on(release_t crossing, int link);
    return link < TOWER_LINKS || crossing.strip_enable[link-TOWER_LINKS];
  endfunction

  // strip links: status 0 while disabled, and the release of each STRIP_ENABLE commit
  function automatic void strip_checks();
    foreach (releases[r]) begin
      for (int j = 0; j < STRIP_LINKS; j++) begin
        bit [7:0] status;
        status = releases[r].status[TOWER_LINKS+j];
        if (!releases[r].strip_enable[j] && status != 0)
          fail($sformatf("bunch %0d disabled strip link %0d status %b", releases[r].bunch, j, status
               ));
        if (releases[r].strip_enable[j] && $countones(
                {status[PRESENT], status[MISSING], status[DROPPED]}
            ) != 1)
          fail($sformatf("bunch %0d enabled strip link %0d status %b", releases[r].bunch, j, status
               ));
      end
    end

    // a strip link enabled at a release finds an empty buffer there
    for (int r = 1; r < releases.size(); r++) begin
      bit [9:0] on;
      on = releases[r].strip_enable & ~releases[r-1].strip_enable;
      for (int j = 0; j < STRIP_LINKS; j++)
      if (on[j] && releases[r].status[TOWER_LINKS+j] != 8'(1 << MISSING | 1 << RESTART))
        fail($sformatf(
             "strip link %0d enabled at bunch %0d: status %b",
             j,
             releases[r].bunch,
             releases[r].status[TOWER_LINKS+j]
             ));
    end

    // STRIP_ENABLE commits of the scenario: the token crossing x takes the new mask
    // Random STRIP_ENABLE writes can replace the scenario value, so runs with them skip this.
    if (!strip_regs)
      foreach (strip_at[k]) begin
        int x;
        int next;
        bit [9:0] on;
        x = -1;
        foreach (releases[r])
        if (releases[r].bunch == beam_bunch(k + 3) && releases[r].token) x = r;
        if (x < 1) begin
          fail($sformatf("no release of the token crossing of STRIP_ENABLE %h", strip_at[k]));
          continue;
        end
        if (releases[x].strip_enable != 10'(strip_at[k]))
          fail($sformatf(
               "STRIP_ENABLE %h: released %h at the token crossing",
               strip_at[k],
               releases[x].strip_enable
               ));
        if (releases[x].strip_enable == releases[x-1].strip_enable)
          fail($sformatf("STRIP_ENABLE %h: no change at the token crossing", strip_at[k]));
        on   = releases[x].strip_enable & ~releases[x-1].strip_enable;
        next = releases.size();
        for (int r = x + 1; r < releases.size(); r++) begin
          if (releases[r].strip_enable != releases[x].strip_enable) begin
            next = r;
            break;
          end
        end

        // frames back to back at a slack of 8 or less are released from x + 1 on
        for (int j = 0; j < STRIP_LINKS; j++) begin
          if (on[j] && strip_slack <= 8 && !strip_faults)
            for (int r = x + 1; r < next && r < x + 12; r++)
            if (releases[r].status[TOWER_LINKS+j] != 8'(1 << PRESENT | 1 << CRC_OK | 1 << BCN_OK))
              fail($sformatf(
                   "strip link %0d bunch %0d after enabling: status %b",
                   j,
                   releases[r].bunch,
                   releases[r].status[TOWER_LINKS+j]
                   ));
        end
      end
  endfunction

  function automatic int local_bunch_of(int index);
    return beam_bunch(index);
  endfunction

  initial begin
    int                   seed;
    rx_beat_t             beats     [LINKS];
    record_t              record;
    bit                   resync;
    bit                   reset_now;
    bit                   was_reset;
    bit       [LINKS-1:0] clear;
    int                   planned;
    int                   last_beam;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("crossings=%d", crossings));
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("skew=%d", skew));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("slack=%d", gap_slack));
    void'($value$plusargs("missing=%d", missing_percent));
    void'($value$plusargs("late=%d", late_percent));
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("newer=%d", newer_percent));
    void'($value$plusargs("older=%d", older_percent));
    void'($value$plusargs("far=%d", far_percent));
    void'($value$plusargs("abort=%d", abort_percent));
    void'($value$plusargs("loss=%d", loss_percent));
    void'($value$plusargs("status=%d", status_percent));
    void'($value$plusargs("regs=%d", reg_percent));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("early_link=%d", early_link));
    void'($value$plusargs("fit=%d", fit));
    void'($value$plusargs("commits=%d", commit_percent));
    void'($value$plusargs("changes=%s", changes));
    void'($value$plusargs("resyncs=%s", resyncs));
    void'($value$plusargs("require=%s", require));
    void'($value$plusargs("strip_slack=%d", strip_slack));
    void'($value$plusargs("strip_slack_low=%d", strip_slack_low));
    strip_edge = $test$plusargs("strip_edge");
    void'($value$plusargs("strip_start=%d", strip_start));
    void'($value$plusargs("strip_changes=%s", strip_changes));
    strip_traffic = $test$plusargs("strip_traffic");
    strip_regs = $test$plusargs("strip_regs");
    strip_latest = $test$plusargs("strip_latest");
    strip_faults  = (missing_percent | late_percent | stall_percent | newer_percent | older_percent |
                     far_percent | abort_percent | loss_percent | status_percent | gap_percent) != 0 ||
        resyncs != "" || changes != "";
    min_latency = $test$plusargs("min_latency");
    below_min = $test$plusargs("below_min");
    repeat_header = $test$plusargs("repeat_header");
    token_skip = $test$plusargs("token_skip");
    same_skew = $test$plusargs("same_skew");

    gen = new(seed);
    gen_strip = new(seed + 7919);
    model = new();
    model.trace = $test$plusargs("trace");
    beam_bunch0 = gen.below(BUNCHES);
    void'($value$plusargs("bunch0=%d", beam_bunch0));
    parse_pairs(changes, 1);
    parse_pairs(resyncs, 0);
    parse_pairs(strip_changes, 2);

    // latency changes are listed as crossing:new latency and applied in order
    begin
      int previous;
      previous = latency;
      foreach (change_at[k]) begin
        change_at[k].old_latency = previous;
        previous = change_at[k].new_latency;
      end
    end

    // link offsets at the aligner input: the latest link is in time at the latency
    if (fit < 0) fit = latency;
    foreach (last_word_at[i]) last_word_at[i] = -1000;
    for (int i = 0; i < TOWER_LINKS; i++) begin
      int spread;
      spread    = same_skew ? skew : gen.range(0, skew);
      offset[i] = fit - 1 - spread;
    end
    offset[gen.below(TOWER_LINKS)] = fit - 1;
    offset[gen.below(TOWER_LINKS)] = fit - 1 - skew;
    if (strip_slack < 0) strip_slack = skew;
    for (int i = TOWER_LINKS; i < LINKS; i++)
    offset[i] = fit - 1 - gen_strip.range(strip_slack_low, strip_slack);
    if (strip_latest) begin
      latest_link = LINKS - 1 - gen_strip.below(STRIP_LINKS);
      for (int i = 0; i < LINKS; i++) offset[i]--;
    end
    if (min_latency || below_min) begin
      gap_percent = 0;
      offset[latest_link] = below_min ? latency : latency - 1;
    end
    if (strip_start >= 0) begin
      scenario_writes.push_back('{4, strip_start});
      commit_at[1] = 1;
    end
    if (repeat_header) offset[3] = latency - 30;
    if (early_link >= 0) offset[early_link] = latency - 1 - 100;
    if (latency != 40) begin
      scenario_writes.push_back('{0, latency});
      commit_at[1] = 1;
    end

    phase_set = 0;
    planned   = -1;
    last_beam = crossings + AHEAD;
    fork
      forever begin
        @(negedge clk);
        cycle++;
        if (cycle > WATCHDOG) $fatal(1, "watchdog: cycle %0d", cycle);

        reset_now = (cycle < 5) || (reset_at >= 0 && cycle >= reset_at && cycle < reset_at + reset_cycles);
        if (!reset_now && !was_reset) begin
          check_outputs();
          check_register();
          monitor();
        end

        // links are planned ahead of the beam
        while (planned < last_beam && beam_p0(
            planned + 1
        ) <= cycle + 10 * AHEAD) begin
          planned++;
          plan_links(planned);
        end

        for (int i = 0; i < LINKS; i++) begin
          if (plan.exists(key(cycle, i))) begin
            beats[i] = plan[key(cycle, i)];
            plan.delete(key(cycle, i));
          end else begin
            beats[i] = '{default: 0};
          end
          if (!beats[i].valid && i < TOWER_LINKS) begin
            beats[i].data  = gen.next();
            beats[i].first = gen.chance(10);
            beats[i].last  = gen.chance(10);
            beats[i].tag   = 12'(gen.next());
          end else if (!beats[i].valid) begin
            beats[i].data  = gen_strip.next();
            beats[i].first = gen_strip.chance(10);
            beats[i].last  = gen_strip.chance(10);
            beats[i].tag   = 12'(gen_strip.next());
          end
        end

        s_reg_read  <= 0;
        s_reg_write <= 0;
        s_reg_sel   <= 0;
        clear = 0;
        if (reset_now) begin
          model.reset();
          phase_set   = 0;
          reg_pending = 0;
          record      = '{default: 0};
          resync      = 0;
          rst_n <= 0;
        end else begin
          bit        write;
          bit [31:0] value;
          rst_n <= 1;
          run_control(record, resync);
          if (!reg_pending && (scenario_writes.size() > 0 || gen.chance(reg_percent))) begin
            if (scenario_writes.size() > 0) begin
              reg_write_t next;
              next     = scenario_writes.pop_front();
              write    = 1;
              value    = next.value;
              reg_word = next.word;
            end else begin
              reg_word = choose_register(write, value);
            end
            s_reg_addr  <= 16'((`BCP_REGION_ALIGN << 10) | reg_word);
            s_reg_wdata <= value;
            s_reg_sel   <= 1;
            s_reg_read  <= !write;
            s_reg_write <= write;
            reg_pending  = 1;
            reg_is_write = write;
            if (write) begin
              reg_expect_data = 0;
              if (reg_word >= 'h40 && (reg_word - 'h40) / 8 < LINKS && (reg_word - 'h40) % 8 == 4)
                clear[(reg_word-'h40)/8] = 1;
            end else begin
              reg_expect_data = model.refused_read(reg_word) ? 0 : model.read(reg_word);
              reg_expect_err  = model.refused_read(reg_word);
            end
          end
          model.step(cycle, beats, record, resync, clear);
          if (reg_pending && reg_is_write) begin
            bit [LINKS-1:0] unused_clear;
            reg_expect_err = model.write(reg_word, value, unused_clear);
          end
        end
        was_reset = reset_now;

        for (int i = 0; i < LINKS; i++) begin
          s_rx_valid[i]       <= beats[i].valid;
          s_rx_data[64*i+:64] <= beats[i].data;
          s_rx_first[i]       <= beats[i].first;
          s_rx_last[i]        <= beats[i].last;
          s_rx_tag[12*i+:12]  <= beats[i].tag;
          s_rx_crc_ok[i]      <= beats[i].crc_ok;
          s_rx_bcn_ok[i]      <= beats[i].bcn_ok;
          s_rx_abort[i]       <= beats[i].abort;
          s_rx_lock_lost[i]   <= beats[i].lock_lost;
          s_rx_locked[i]      <= 1;
        end
        s_xing_valid  <= record.valid;
        s_xing_bunch  <= record.valid ? record.bunch : 12'(gen.next());
        s_xing_seq    <= record.valid ? record.seq : 10'(gen.next());
        s_xing_commit <= record.valid ? record.commit : gen.chance(50);
        timing_resync <= resync;
      end

      begin
        wait (cycle > beam_p0(crossings) + 300);
        directed_checks();
        foreach (require[i]) begin
          string name;
          case (require[i])
            "u": name = "underflow";
            "o": name = "overflow";
            "a": name = "abort";
            "d": name = "dropped";
            "n": name = "newer";
            "c": name = "cut";
            "s": name = "skipped";
            "x": name = "cancelled";
            "f": name = "flush";
            "l": name = "latency change";
            "e": name = "strip enabled";
            "q": name = "strip disabled";
            default: name = "";
          endcase
          if (name != "" && !model.seen.exists(name)) fail($sformatf("no %s was exercised", name));
        end
        foreach (model.seen[name]) $display("%s: %0d", name, model.seen[name]);
        $display("releases observed: %0d", releases.size());
        if (releases.size() < crossings / 2) fail("too few releases");
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
    join
  end

endmodule
