typedef class bcp_tests_rt;
typedef class bcp_tests_strip;
typedef class bcp_tests_ro;
typedef class bcp_tests_ro_strip;
typedef class bcp_tests_pb;
typedef class bcp_tests_pb_strip;
typedef class bcp_tests_jet;
typedef class bcp_tests_pu;
typedef class bcp_tests_side;
typedef class bcp_tests_ro_side;
typedef class bcp_tests_pb_side;
typedef class bcp_tests_reset;

class bcp_env;
  virtual bcp_dut_if vif;
  bcp_axil_driver axil;
  bcp_link_driver links;
  bcp_strip_driver strips;
  bcp_timing_driver timing;
  bcp_result_monitor result_monitor;
  bcp_rt_model rt_model;
  bcp_rt_scoreboard rt_scoreboard;
  bcp_jet_monitor jet_monitor;
  bcp_jet_scoreboard jet_scoreboard;
  bcp_coverage coverage;
  bcp_ro_model ro_model;
  bcp_ro_monitor ro_monitor;
  bcp_ro_scoreboard ro_scoreboard;
  bcp_play_model play;

  // side links
  bcp_side_driver side_driver;
  bcp_side_model side_model;
  bcp_side_monitor side_monitor;
  bcp_side_scoreboard side_scoreboard;
  bcp_side_coverage side_coverage;
  longint unsigned release_history_cycle[$];
  int unsigned release_history_delay[$];

  longint unsigned cycle;
  longint unsigned max_cycles = 400000;
  int unsigned reset_cycles;
  bit in_reset;
  int unsigned min_frames = 1;
  bit [31:0] scratch;
  bit [11:0] strip_irq_enable;
  bit check_reads = 1;
  longint unsigned arm_end_cycle;
  bit [9:0] strip_group_value[160];
  bit strip_group_written[160];

  // pending windows of the last commits: from the ARM handshake (unknown up to its response) to the
  // completion cycle C or the CANCEL handshake, inclusive
  longint unsigned window_arm[$], window_armed[$], window_end[$];
  bit window_open;
  int unsigned strobes_sent;
  longint unsigned last_strobe_cycle;
  longint unsigned reset_release_cycle;
  longint unsigned reset_start_cycle;
  longint unsigned quiet_until;
  int unsigned unlisted_checked;
  int unsigned side_status_reads, side_status_checked;
  longint unsigned target_p0;
  event cycle_done;

  // what the receivers of the side inputs see after playback, with the playback resyncs
  bcp_word_t side_rx_data[2];
  bit [1:0] side_rx_valid, side_rx_sof, side_rx_resync;

  function new(virtual bcp_dut_if vif);
    this.vif = vif;
    axil = new(vif);
    links = new(vif);
    begin
      int unsigned seed = 1;
      void'($value$plusargs("seed=%d", seed));
      strips = new(vif, seed);
    end
    timing = new(vif);
    result_monitor = new(vif);
    rt_model = new();
    rt_scoreboard = new(rt_model, result_monitor);
    coverage = new();
    rt_scoreboard.coverage = coverage;
    jet_monitor = new(vif);
    jet_scoreboard = new(rt_model, jet_monitor, coverage);
    ro_model = new();
    ro_monitor = new(vif);
    ro_scoreboard = new(ro_model, ro_monitor);
    ro_scoreboard.coverage = coverage;
    play = new();
    play.ro = ro_model;
    begin
      int unsigned seed = 1;
      void'($value$plusargs("seed=%d", seed));
      side_driver = new(vif, seed);
    end
    side_model = new();
    side_driver.model = side_model;
    side_monitor = new(vif);
    side_coverage = new();
    side_scoreboard = new(side_model, side_monitor, side_coverage);
  endfunction

  // the check frame of the link format, built and sealed by the testbench's own code
  function void check_crc();
    bit [9:0] slots[48];
    bcp_word_t words[10];
    bcp_word_t spec_words[8] = '{
        64'h008c1c0540e01c00,
        64'h0134460fc380c42a,
        64'h01dc701a46216c54,
        64'h02849a24c8c2147e,
        64'h032cc42f4b62bca8,
        64'h03d4ee39ce0364d2,
        64'h047d184450a40cfc,
        64'h0525424ed344b526
    };
    foreach (slots[k]) slots[k] = (7 * k) % 1024;
    bcp_link_driver::build_frame(12'h123, slots, words);
    for (int w = 1; w <= 8; w++)
    if (words[w] != spec_words[w-1])
      bcp_error($sformatf(
                "check frame word %0d: built %016h, specified %016h", w, words[w], spec_words[w-1]
                ));
    if (words[9] != 64'h00000000AF4881B8)
      bcp_error($sformatf("check frame crc: computed %016h, specified 00000000af4881b8", words[9]));
  endfunction

  // reset, then the cycle loop in the background
  task start(int unsigned first_strobe = 20);
    void'($value$plusargs("max_reports=%d", rt_scoreboard.max_reports));
    jet_scoreboard.max_reports = rt_scoreboard.max_reports;
    rt_scoreboard.trace = $test$plusargs("trace");
    jet_scoreboard.trace = rt_scoreboard.trace;
    links.trace = rt_scoreboard.trace;
    strips.trace = rt_scoreboard.trace;
    rt_model.trace = rt_scoreboard.trace;
    side_scoreboard.max_reports = rt_scoreboard.max_reports;
    side_scoreboard.trace = rt_scoreboard.trace;
    side_model.trace = rt_scoreboard.trace;
    side_driver.trace = rt_scoreboard.trace;
    check_crc();
    vif.rst_n <= 1'b0;
    axil.idle();
    links.idle();
    strips.idle();
    side_driver.idle();
    timing.idle();
    vif.m_readout_tready <= 1'b1;
    in_reset = 1;
    reset_cycles = 8;
    timing.reset_model();
    timing.start(first_strobe);
    fork
      cycle_loop();
      ro_monitor.run();
      ro_scoreboard.run();
    join_none
    wait (!in_reset);
  endtask

  function void hard_reset(int unsigned cycles);
    reset_cycles = cycles;
  endfunction

  // tests resume once the cycle loop has stepped the models, so what they poll does not depend on
  // which process the simulator wakes first at the falling edge
  task wait_cycles(int unsigned n);
    longint unsigned limit = cycle + n;
    while (cycle < limit) @(cycle_done);
  endtask

  task wait_until(longint unsigned when);
    while (cycle < when) @(cycle_done);
  endtask

  task wait_crossings(int unsigned n);
    wait_cycles(10 * n);
  endtask

  task cycle_loop();
    forever begin
      bcp_word_t data[12];
      bit [11:0] valid, sof;
      bcp_word_t strip_data[10];
      bit [9:0] strip_valid, strip_sof;
      bcp_word_t side_data[2];
      bit [1:0] side_valid, side_sof;
      bit strobe, bcr, ecr, accept;
      bcp_nominal n;
      @(posedge vif.clk);
      cycle++;

      if (reset_cycles > 0) begin
        if (!in_reset) begin
          in_reset = 1;
          reset_start_cycle = cycle;
          // the whole system restarts with the block: links go quiet and the source counts bunches
          // from 0 again at the first crossing the block can see
          links.flush();
          strips.flush();
          side_driver.flush();
          side_model.reset();
          side_monitor.reset();
          side_scoreboard.reset();
          release_history_cycle.delete();
          release_history_delay.delete();
          strip_irq_enable = 0;
          foreach (strip_group_written[g]) strip_group_written[g] = 0;
          quiet_until = cycle + reset_cycles;
          timing.restart_numbering(quiet_until);
          axil.flush();
          rt_model.reset();
          play.reset();
          timing.reset_model();
          rt_scoreboard.reset();
          window_arm.delete();
          window_armed.delete();
          window_end.delete();
          window_open = 0;
          result_monitor.reset();
          jet_monitor.reset();
          ro_scoreboard.on_reset(cycle);
        end
        reset_cycles--;
        vif.rst_n <= 1'b0;
      end else begin
        if (in_reset) reset_release_cycle = cycle;
        in_reset = 0;
        vif.rst_n <= 1'b1;
      end

      axil.drive(cycle);
      n = timing.plan(cycle);
      if (n != null && n.p0_cycle >= quiet_until) begin
        links.add_crossing(n);
        strips.add_crossing(n);
        side_driver.add_crossing(n);
      end
      strobe = timing.drive(cycle, bcr, ecr, accept);
      if (strobe) begin
        strobes_sent++;
        last_strobe_cycle = cycle;
      end
      links.drive(cycle, data, valid, sof);
      strips.drive(cycle, strip_data, strip_valid, strip_sof);
      side_driver.drive(cycle, side_data, side_valid, side_sof);

      if (!in_reset) begin
        play.begin_cycle(cycle);
        timing.step(cycle, strobe, bcr, ecr, accept);
        if (timing.resync_seen) rt_model.on_resync(cycle);
        while (timing.records.size() > 0) on_record(timing.records.pop_front());
        while (timing.bcr_moves.size() > 0) begin
          longint unsigned p0 = timing.bcr_moves.pop_front();
          rt_model.bcr_resync(p0);
          side_model.bcr_resync(p0);
        end
      end

      @(negedge vif.clk);
      // the reset is sampled at the edge that ends its first cycle, so outputs answer from the second
      if (!in_reset) begin
        result_monitor.sample(cycle);
        jet_monitor.sample(cycle);
        side_monitor.sample(cycle);
      end else if (cycle > reset_start_cycle) check_reset_outputs();
      axil.sample(cycle);
      if (!in_reset && axil.aw_txn != null && axil.aw_done && axil.w_done &&
          axil.aw_txn.accept_cycle == cycle)
        on_handshake(axil.aw_txn);

      // the link words of this cycle reach the model after the write handshake of the same cycle,
      // because a resync acts on the word presented in its handshake cycle
      if (!in_reset) begin
        step_models(data, valid, sof, strip_data, strip_valid, strip_sof);
        while (rt_model.info_q.size() > 0) coverage.sample(rt_model.info_q.pop_front());
      end
      while (axil.handshake_q.size() > 0) begin
        bcp_axil_txn h = axil.handshake_q.pop_front();
        if (in_play_regions(h.addr)) play.on_handshake(h);
      end
      while (axil.done_q.size() > 0) on_transfer(axil.done_q.pop_front());
      rt_scoreboard.step(cycle);
      jet_scoreboard.step(cycle);
      side_scoreboard.step(cycle);
      if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
      ->cycle_done;
    end
  endtask

  // playing links replace their port words before the receivers see them
  function void step_models(bcp_word_t data[12], bit [11:0] valid, bit [11:0] sof,
                            bcp_word_t strip_data[10], bit [9:0] strip_valid, bit [9:0] strip_sof);
    bit [BCP_PLAY_LINKS-1:0] resync;
    bcp_word_t play_data[BCP_PLAY_LINKS];
    bit [BCP_PLAY_LINKS-1:0] play_valid, play_sof;
    bcp_word_t all_data[BCP_ALL_LINKS];
    bit [BCP_ALL_LINKS-1:0] all_valid;
    bit [BCP_ALL_LINKS-1:0] all_sof;
    int unsigned latency_before;
    play_valid = {vif.side_port_valid, strip_valid, valid};
    play_sof = {vif.side_port_sof, strip_sof, sof};
    foreach (data[i]) play_data[i] = data[i];
    foreach (strip_data[j]) play_data[12+j] = strip_data[j];
    for (int k = 0; k < 2; k++) play_data[BCP_FIRST_SIDE_INPUT+k] = vif.side_port_data[64*k+:64];
    play.drive(cycle, play_data, play_valid, play_sof, resync);
    foreach (all_data[i]) all_data[i] = play_data[i];
    all_valid = play_valid[BCP_ALL_LINKS-1:0];
    all_sof = play_sof[BCP_ALL_LINKS-1:0];
    foreach (side_rx_data[k]) side_rx_data[k] = play_data[BCP_FIRST_SIDE_INPUT+k];
    side_rx_valid  = play_valid[BCP_PLAY_LINKS-1-:2];
    side_rx_sof    = play_sof[BCP_PLAY_LINKS-1-:2];
    side_rx_resync = resync[BCP_PLAY_LINKS-1-:2];
    for (int link = 0; link < BCP_ALL_LINKS; link++) if (resync[link]) rt_model.link_resync(link, cycle);
    latency_before = rt_model.active.latency;
    rt_model.step(cycle, all_data, all_valid, all_sof);
    if (rt_model.flush_due && rt_model.flush_cycle == cycle) side_flush();
    while (rt_model.release_started_q.size() > 0) begin
      bcp_xing x = rt_model.release_started_q.pop_front();
      play.on_release_start(x, cycle);
      side_release_start(x);
    end
    while (rt_model.skipped_q.size() > 0) begin
      int unsigned seq = rt_model.skipped_q.pop_front();
      play.on_skipped(seq);
      ro_model.on_skipped(seq);
    end
    while (rt_model.released_q.size() > 0) begin
      bcp_released r = rt_model.released_q.pop_front();
      play.on_released(r);
      ro_model.on_released(r, rt_model.active);
      side_model.on_released(r, rt_model.active);
    end
    side_step(latency_before);
    play.act(cycle);
    while (play.cover_q.size() > 0) coverage.sample_play(play.cover_q.pop_front());
  endfunction

  // side links: the words the receivers of the side inputs see, from the port or from playback
  function void side_step(int unsigned latency_before);
    bcp_side_item ending[$];
    for (int k = 0; k < 2; k++) if (side_rx_resync[k]) side_model.link_resync(k, cycle);
    foreach (side_model.releasing[i])
    if (side_model.releasing[i].side_release + 9 <= cycle) ending.push_back(side_model.releasing[i]);
    side_model.step(cycle, side_rx_data, side_rx_valid, side_rx_sof, latency_before);
    foreach (ending[i]) side_spy_release(ending[i]);
  endfunction

  // side spy: each input's lane words as its side release read them, up to an underflow, and the
  // final status byte; a disabled input gives zero words and a status byte of 0
  function void side_spy_release(bcp_side_item item);
    bcp_word_t words[2][10];
    bit [7:0] status[2];
    bcp_side_expected e = null;
    for (int i = side_model.sent_q.size() - 1; i >= 0 && e == null; i--)
    if (side_model.sent_q[i].seq == item.seq) e = side_model.sent_q[i];
    if (e == null) return;
    for (int k = 0; k < 2; k++) begin
      bcp_rx_frame f = item.head[k];
      bit cut = 0;
      status[k] = e.status[k];
      foreach (words[k][w]) words[k][w] = 0;
      if (!item.tables.enable[k] || f == null) continue;
      for (int w = 0; w < 10 && !cut; w++)
      if (f.arrival[w] == BCP_NEVER || f.arrival[w] + 3 > item.side_release + w) cut = 1;
      else words[k][w] = f.words[w];
    end
    play.on_side_release(item.seq, item.side_release, words, status);
  endfunction

  // a commit that changes SIDE_DELAY completes with word 9 of its token crossing's side frame
  function void side_release_start(bcp_xing x);
    side_model.on_release_start(x, cycle, rt_model.map_version[7:0]);
    if (side_model.waiting[$].token && side_model.delay_commit)
      rt_model.commit_done_cycle = side_model.delay_commit_done;
    release_history_cycle.push_back(cycle);
    release_history_delay.push_back(side_model.waiting[$].tables.delay);
    if (release_history_cycle.size() > 4) begin
      void'(release_history_cycle.pop_front());
      void'(release_history_delay.pop_front());
    end
  endfunction

  // the side lanes are emptied after F on the SIDE_DELAY of the last crossing released before F
  function void side_flush();
    side_model.last_release_delay = side_model.active.delay;
    foreach (release_history_cycle[i])
    if (release_history_cycle[i] < cycle) side_model.last_release_delay = release_history_delay[i];
    side_model.on_flush(cycle);
  endfunction

  function void check_reset_outputs();
    side_monitor.check_reset(cycle);
    if (vif.m_result_valid) bcp_error($sformatf("cycle %0d: result valid during reset", cycle));
    if (vif.m_jet_valid !== 1'b0)
      bcp_error($sformatf("cycle %0d: jet valid %b during reset", cycle, vif.m_jet_valid));
    if (vif.m_readout_tvalid) bcp_error($sformatf("cycle %0d: readout valid during reset", cycle));
    if (vif.s_axil_awready || vif.s_axil_wready || vif.s_axil_arready || vif.s_axil_bvalid || vif.s_axil_rvalid)
      bcp_error($sformatf("cycle %0d: register port active during reset", cycle));
    if (!vif.readout_busy) bcp_error($sformatf("cycle %0d: readout_busy low during reset", cycle));
  endfunction

  function bcp_ro_strip_settings shadow_ro_settings();
    bcp_ro_strip_settings s = new();
    s.tower_offset  = rt_model.shadow.tower_offset;
    s.result_offset = rt_model.shadow.result_offset;
    s.tower_slices  = rt_model.shadow.tower_slices;
    s.result_slices = rt_model.shadow.result_slices;
    s.jet_slices    = rt_model.shadow.jet_slices;
    s.strip_slices  = ro_model.strip_shadow;
    s.side_slices   = ro_model.side_shadow;
    s.side_delay    = ro_model.side_delay_shadow;
    return s;
  endfunction

  function void on_record(bcp_xing x);
    if (rt_model.commit_armed && x.bunch == rt_model.commit_target) begin
      x.is_commit_target = 1;
      target_p0 = x.p0_cycle;
      rt_model.commit_armed = 0;
      ro_model.set_settings(shadow_ro_settings());
      ro_scoreboard.target_begins(x.p0_cycle, shadow_ro_settings());
    end
    if (x.accept && rt_scoreboard.trace) $display("accept in bunch %0d (seq %0d)", x.bunch, x.seq);
    rt_model.on_xing(x);
    ro_model.on_crossing(x);
    play.on_record(x);
  endfunction

  // register model

  // listed offsets of the jet finder and energy sums regions; the rest of both answer SLVERR
  static function bit jet_listed(bit [17:0] a);
    if (a >= 18'h0C000 && a < 18'h0C400) return (a[6:0] >> 2) < 25;
    if (a == 18'h0C400) return 1;
    if (a >= 18'h0E000 && a < 18'h0E000 + 4 * 25) return 1;
    return a >= 18'h0E100 && a < 18'h0E180;
  endfunction

  static function bit in_pu_region(bit [17:0] a);
    return a[17:12] == 6'h07;
  endfunction

  // PU_TABLE of layer a[7], bin a[6:2]; bins 25 to 31 and everything past layer 1 answer SLVERR
  static function bit pu_listed(bit [17:0] a);
    return in_pu_region(a) && a[11:8] == 0 && a[6:2] < 25;
  endfunction

  static function bit in_play_regions(bit [17:0] a);
    return a >= 18'h10000;
  endfunction

  static function bit in_jet_regions(bit [17:0] a);
    return a >= 18'h0C000 && a < 18'h10000;
  endfunction

  static function bit thr_c_listed(bit [17:0] a);
    return a >= 18'h09400 && a < 18'h09400 + 18'h80 * 16 && a[6:2] < 25;
  endfunction

  function bit is_shadowed(bit [17:0] a);
    return jet_listed(a) || pu_listed(a) || thr_c_listed(a) || (a >= 18'h09040 && a < 18'h09080) ||
        (a >= 18'h06000 && a < 18'h06000 + 4 * 160) || a == 18'h02010 || a == 18'h0A014 || a == 18'h0A018 || (a >= 18'h04000 && a < 18'h04000 + 4 * 576) ||
        (a >= 18'h05000 && a < 18'h05000 + 4 * 14) ||
        (a >= 18'h08000 && a < 18'h09000 && a[7:0] < 8'd200) || a == 18'h09000 ||
        (a >= 18'h09010 && a < 18'h09030) || a == 18'h02000 || a == 18'h02004 ||
        (a >= 18'h0A000 && a <= 18'h0A00C) || a == 18'h00020 || a == 18'h0A01C ||
        (a >= 18'h03000 && a <= 18'h03008);
  endfunction

  // 0 refused, 1 accepted, for a write that is not blocked by a pending commit
  function bit write_allowed(bit [17:0] a, bit [31:0] d);
    bcp_tables s = rt_model.shadow;
    if (a >= 18'h04000 && a < 18'h04000 + 4 * 576) begin
      int slot = (a - 18'h04000) / 4;
      int phi = d[5:1], eta = d[9:6], layer = d[10];
      if (!d[0]) return 1;
      if (phi > 18 || eta > 10) return 0;
      for (int t = 0; t < 576; t++)
      if (t != slot && s.slot_enable[t] && s.slot_pos[t] == (layer * 19 + phi) * 11 + eta) return 0;
      return 1;
    end
    if (a >= 18'h06000 && a < 18'h06000 + 4 * 160) begin
      int group = (a - 18'h06000) / 4;
      int phi = d[5:1], eta = d[9:6];
      if (d[31:10] != 0) return 0;
      if (!d[0]) return 1;
      if (phi > 16 || eta > 8) return 0;
      for (int g = 0; g < 160; g++)
      if (g != group && s.group_enable[g] && s.group_pos[g] == 9 * phi + eta) return 0;
      return 1;
    end
    if (a >= 18'h09010 && a < 18'h09030) return d <= 24;
    if (a == 18'h02000) return d >= 8 && d <= 255;
    if (a == 18'h02004) return d <= 64;
    if (a == 18'h0A008 || a == 18'h0A00C) return d >= 1 && d <= 5;
    if (a == 18'h0A014 || a == 18'h0A018 || a == 18'h0A01C) return d <= 5;
    if (a == 18'h0A100) return d >= 1 && d <= 15;
    if (a >= 18'h03000 && a <= 18'h03008) return bcp_side_model::side_write_allowed(a, d);
    return 1;
  endfunction

  function void apply_shadow(bit [17:0] a, bit [31:0] d);
    bcp_tables s = rt_model.shadow;
    if (a >= 18'h04000 && a < 18'h04000 + 4 * 576) begin
      int slot = (a - 18'h04000) / 4;
      s.slot_enable[slot] = d[0];
      s.slot_pos[slot] = (d[10] * 19 + d[5:1]) * 11 + d[9:6];
    end else if (a >= 18'h06000 && a < 18'h06000 + 4 * 160) begin
      int group = (a - 18'h06000) / 4;
      s.group_enable[group] = d[0];
      s.group_pos[group] = 9 * d[5:1] + d[9:6];
      strip_group_value[group] = d[9:0];
      strip_group_written[group] = 1;
    end else if (pu_listed(a)) begin
      s.pu_ceil[a[7]][a[6:2]]   = d[9:0];
      s.pu_scale[a[7]][a[6:2]]  = d[17:10];
      s.pu_offset[a[7]][a[6:2]] = d[25:18];
    end else if (a == 18'h02010) s.strip_enable = d[9:0];
    else if (a >= 18'h09040 && a < 18'h09080) s.shape_enable[(a-18'h09040)/4] = d[2:0];
    else if (thr_c_listed(a)) begin
      int k = (a - 18'h09400) / 18'h80;
      int b = a[6:2];
      s.min_conc[k][b]  = d[7:0];
      s.max_width[k][b] = d[15:8];
      s.max_hadf[k][b]  = d[23:16];
    end else if (a >= 18'h05000 && a < 18'h05000 + 4 * 14) begin
      int k = (a - 18'h05000) / 4;
      for (int b = 0; b < 32; b++) if (32 * k + b < 418) s.mask[32*k+b] = d[b];
    end else if (a >= 18'h08000 && a < 18'h09000) begin
      int k = (a - 18'h08000) / 256;
      int b = (a[7:0]) / 8;
      if (a[2]) begin
        s.had_iso[k][b]  = d[9:0];
        s.had_core[k][b] = d[25:16];
      end else begin
        s.cluster[k][b] = d[11:0];
        s.em_iso[k][b]  = d[25:16];
      end
    end else if (a == 18'h09000) begin
      for (int k = 8; k < 16; k++) s.tau_mode[k] = d[k];
    end else if (a >= 18'h09010 && a < 18'h09030) s.col_bin[(a-18'h09010)/4] = d[4:0];
    else if (a == 18'h02000) s.latency = d[7:0];
    else if (a == 18'h02004) s.skew_limit = d[6:0];
    else if (a == 18'h0A000) s.tower_offset = d[7:0];
    else if (a == 18'h0A004) s.result_offset = d[7:0];
    else if (a == 18'h0A008) s.tower_slices = d[2:0];
    else if (a == 18'h0A00C) s.result_slices = d[2:0];
    else if (a == 18'h0A014) s.jet_slices = d[2:0];
    else if (a == 18'h0A018) ro_model.strip_shadow = d[2:0];
    else if (a == 18'h0A01C) ro_model.side_shadow = d[2:0];
    else if (a >= 18'h0C000 && a < 18'h0C400) s.jet_thr[a[9:7]][a[6:2]] = d[14:0];
    else if (a == 18'h0C400) s.jet_size = d[7:0];
    else if (a >= 18'h0E000 && a < 18'h0E100) begin
      s.noise_em[a[7:2]]  = d[9:0];
      s.noise_had[a[7:2]] = d[25:16];
    end else if (a >= 18'h0E100 && a < 18'h0E140) s.weight_cos[a[5:2]] = $signed(d[11:0]);
    else if (a >= 18'h0E140 && a < 18'h0E180) s.weight_sin[a[5:2]] = $signed(d[11:0]);
    else if (a == 18'h00020) rt_model.commit_target = d[11:0];
    else if (a >= 18'h03000 && a <= 18'h03008) side_model.apply_shadow(a, d);
  endfunction

  function bit [31:0] shadow_value(bit [17:0] a, output bit known);
    bcp_tables s = rt_model.shadow;
    known = 1;
    if (a >= 18'h04000 && a < 18'h04000 + 4 * 576) begin
      int slot = (a - 18'h04000) / 4;
      int p = s.slot_pos[slot];
      if (!s.slot_enable[slot]) begin
        known = 0;
        return 0;
      end
      return bcp_slot_value(1, (p % 209) / 11, p % 11, p / 209);
    end
    if (a >= 18'h05000 && a < 18'h05000 + 4 * 14) begin
      bit [31:0] v = 0;
      int k = (a - 18'h05000) / 4;
      for (int b = 0; b < 32; b++) if (32 * k + b < 418) v[b] = s.mask[32*k+b];
      return v;
    end
    if (a >= 18'h08000 && a < 18'h09000 && a[7:0] < 8'd200) begin
      int k = (a - 18'h08000) / 256;
      int b = (a[7:0]) / 8;
      if (a[2]) return {6'd0, s.had_core[k][b][9:0], 6'd0, s.had_iso[k][b][9:0]};
      return {6'd0, s.em_iso[k][b][9:0], 4'd0, s.cluster[k][b][11:0]};
    end
    if (a == 18'h09000) begin
      bit [31:0] v = 0;
      for (int k = 8; k < 16; k++) v[k] = s.tau_mode[k];
      return v;
    end
    if (a >= 18'h09010 && a < 18'h09030) return s.col_bin[(a-18'h09010)/4];
    if (a >= 18'h06000 && a < 18'h06000 + 4 * 160) begin
      int group = (a - 18'h06000) / 4;
      int q = s.group_pos[group];
      // a disabled entry is known only once written: the reset table leaves its fields open
      if (s.group_enable[group]) return {22'd0, 4'(q % 9), 5'(q / 9), 1'b1};
      known = strip_group_written[group];
      return strip_group_value[group];
    end
    if (a == 18'h02010) return s.strip_enable;
    if (pu_listed(a))
      return {6'd0, 8'(s.pu_offset[a[7]][a[6:2]]), 8'(s.pu_scale[a[7]][a[6:2]]),
              10'(s.pu_ceil[a[7]][a[6:2]])};
    if (a >= 18'h09040 && a < 18'h09080) return s.shape_enable[(a-18'h09040)/4];
    if (thr_c_listed(a)) begin
      int k = (a - 18'h09400) / 18'h80;
      int b = a[6:2];
      return {8'd0, 8'(s.max_hadf[k][b]), 8'(s.max_width[k][b]), 8'(s.min_conc[k][b])};
    end
    if (a == 18'h00044) return strip_irq_enable;
    if (a == 18'h02000) return s.latency;
    if (a == 18'h02004) return s.skew_limit;
    if (a == 18'h0A000) return s.tower_offset;
    if (a == 18'h0A004) return s.result_offset;
    if (a == 18'h0A008) return s.tower_slices;
    if (a == 18'h0A00C) return s.result_slices;
    if (a == 18'h0A014) return s.jet_slices;
    if (a == 18'h0A018) return ro_model.strip_shadow;
    if (a == 18'h0A01C) return ro_model.side_shadow;
    if (jet_listed(a)) begin
      if (a < 18'h0C400) return s.jet_thr[a[9:7]][a[6:2]];
      if (a == 18'h0C400) return s.jet_size;
      if (a < 18'h0E100) return {6'd0, s.noise_had[a[7:2]][9:0], 6'd0, s.noise_em[a[7:2]][9:0]};
      if (a < 18'h0E140) return s.weight_cos[a[5:2]] & 32'hFFF;
      return s.weight_sin[a[5:2]] & 32'hFFF;
    end
    if (a == 18'h00000) return 32'h42435031;
    if (a == 18'h00004) return BCP_VERSION_VALUE;
    if (a >= 18'h03000 && a <= 18'h03008) begin
      bit [31:0] v;
      void'(side_model.register_value(a, v, known));
      return v;
    end
    if (a == 18'h0003C) return scratch;
    if (a == 18'h00020) return rt_model.commit_target;
    known = 0;
    return 0;
  endfunction

  // writes that act from their handshake cycle on, whatever the response
  function void on_handshake(bcp_axil_txn t);
    bit [17:0] a = {t.addr[17:2], 2'b00};
    if (a == 18'h00008 && t.data[0]) timing.arm_resync(t.accept_cycle);
    if (a == 18'h0001C) begin
      for (int i = 0; i < BCP_ALL_LINKS; i++) if (t.data[i]) rt_model.link_resync(i, t.accept_cycle);
      for (int k = 0; k < 2; k++)
      if (t.data[BCP_FIRST_SIDE_LINK+k]) side_model.link_resync(k, t.accept_cycle);
    end
    // counters of the side inputs are cleared from the handshake on
    for (int k = 0; k < 2; k++) begin
      if (a == bcp_rx_addr(BCP_FIRST_SIDE_LINK + k, 4)) side_model.rx_clear(k);
      if (a == 18'h03110 + 18'h20 * k) side_model.align_clear(k);
    end
    // CANCEL acts by its handshake cycle; the target's record, made in its phase 6 before this
    // point of the cycle, ends the armed state
    if (a == 18'h00024 && t.data[1:0] == 2'b10) begin
      t.decided = 1;
      t.expect_known = rt_model.commit_armed;
      t.expect_resp = rt_model.commit_armed || !rt_model.commit_pending ? 2'b00 : 2'b10;
      if (rt_model.commit_armed) begin
        rt_model.commit_armed   = 0;
        rt_model.commit_pending = 0;
        if (window_open) begin
          window_end[window_end.size()-1] = t.accept_cycle;
          window_open = 0;
        end
      end
    end
  endfunction

  // a completed commit ends its window in cycle C, where word 9 of the token's result frame leaves
  function void close_window();
    if (window_open && !rt_model.commit_pending) begin
      window_end[window_end.size()-1] = rt_model.commit_done_cycle;
      window_open = 0;
    end
  endfunction

  // 1 when a commit was pending in handshake cycle h, 0 when not, -1 between an ARM's handshake and
  // its response
  function int pending_at(longint unsigned h);
    close_window();
    foreach (window_arm[i]) begin
      if (h > window_arm[i] && h <= window_armed[i]) return -1;
      if (h > window_armed[i] && h <= window_end[i]) return 1;
    end
    return 0;
  endfunction

  // active readout settings, known while no commit is pending or just completing
  function void check_pipe_status(bcp_axil_txn t);
    bcp_tables s = rt_model.active;
    bit [31:0] v = 0;
    if (rt_model.commit_pending || rt_model.commit_armed) return;
    close_window();
    if (window_end.size() > 0 && t.accept_cycle <= window_end[window_end.size()-1] + 1) return;
    v[7:0]   = s.tower_offset;
    v[15:8]  = s.result_offset;
    v[18:16] = s.tower_slices;
    v[22:20] = s.result_slices;
    v[26:24] = s.jet_slices;
    v[30:28] = ro_model.active.strip_slices;
    if (t.resp != 2'b00 || t.data != v)
      bcp_error($sformatf(
                "read PIPE_STATUS: expected %08h OKAY, seen %08h resp %0d", v, t.data, t.resp));
  endfunction

  function void check_side_pipe_status(bcp_axil_txn t);
    bit [31:0] v = ro_model.active.side_slices;
    if (rt_model.commit_pending || rt_model.commit_armed) return;
    close_window();
    if (window_end.size() > 0 && t.accept_cycle <= window_end[window_end.size()-1] + 1) return;
    if (t.resp != 2'b00 || t.data != v)
      bcp_error($sformatf(
                "read SIDE_PIPE_STATUS: expected %08h OKAY, seen %08h resp %0d", v, t.data, t.resp));
  endfunction

  function void on_transfer(bcp_axil_txn t);
    bit [17:0] a = {t.addr[17:2], 2'b00};
    bit ok = t.resp == 2'b00;
    if (t.resp == 2'b11) return;
    if (in_play_regions(a)) begin
      play.check(t);
      return;
    end
    if ((in_jet_regions(a) && !jet_listed(a)) || (in_pu_region(a) && !pu_listed(a))) begin
      unlisted_checked++;
      if (t.resp != 2'b10)
        bcp_error($sformatf(
                  "%s of unlisted 0x%05h: resp %0d, expected SLVERR",
                  t.write ? "write" : "read",
                  a,
                  t.resp
                  ));
      return;
    end
    if (!t.write && a == 18'h0A010) begin
      check_pipe_status(t);
      return;
    end
    if (!t.write && a == 18'h0A020) begin
      check_side_pipe_status(t);
      return;
    end
    if (t.write && ok && a == 18'h03004) ro_model.side_delay_shadow = t.data[8:0];
    if (a[17:12] == 6'h03) begin
      side_register(t);
      return;
    end
    if (!t.write) begin
      bit known;
      bit [31:0] v = shadow_value(a, known);
      if (check_reads && known && (!ok || t.data != v))
        bcp_error($sformatf(
                  "read 0x%05h: expected %08h OKAY, seen %08h resp %0d", a, v, t.data, t.resp));
      return;
    end
    if (is_shadowed(a)) begin
      int pending = pending_at(t.accept_cycle);
      bit allowed = write_allowed(a, t.data);
      if (ok && (pending == 1 || !allowed))
        bcp_error($sformatf(
                  "write 0x%05h = %08h: accepted, expected SLVERR (%s)",
                  a,
                  t.data,
                  pending == 1 ? "commit pending" : "value refused"
                  ));
      if (!ok && allowed && pending == 0)
        bcp_error($sformatf("write 0x%05h = %08h: refused, expected OKAY", a, t.data));
      if (ok) apply_shadow(a, t.data);
      return;
    end
    case (a)
      18'h00008: if (!ok) bcp_error("CONTROL write refused");
      18'h0001C: if (!ok) bcp_error("LINK_RESYNC write refused");
      18'h00024: on_commit_ctrl(t, ok);
      18'h0003C: if (ok) scratch = t.data;
      18'h00044: begin
        if (!ok) bcp_error("STRIP_IRQ_ENABLE write refused");
        else strip_irq_enable = t.data[11:0];
      end
      18'h0A100: begin
        bit allowed = write_allowed(a, t.data);
        if (ok != allowed) bcp_error($sformatf("BUSY_EVENTS = %0d: resp %0d", t.data, t.resp));
        if (ok) ro_scoreboard.busy_events_write(t.data[3:0], t.accept_cycle, t.end_cycle);
      end
      18'h00000, 18'h00004, 18'h0000C, 18'h00010, 18'h00014, 18'h00028, 18'h00034, 18'h02008, 18'h05100,
          18'h05104, 18'h0A010, 18'h0A020, 18'h0A104, 18'h0A108, 18'h0A10C, 18'h0A110, 18'h0A114, 18'h06400:
      if (ok) bcp_error($sformatf("write to read-only 0x%05h accepted", a));
      default: ;
    endcase
  endfunction

  // side region: unlisted addresses answer SLVERR, SIDE_STATUS is checked while it is settled
  function void side_register(bcp_axil_txn t);
    bit [17:0] a = {t.addr[17:2], 2'b00};
    bit ok = t.resp == 2'b00;
    bit known;
    bit [31:0] v;
    if (!bcp_side_model::side_listed(a)) begin
      unlisted_checked++;
      if (t.resp != 2'b10)
        bcp_error($sformatf("%s of unlisted 0x%05h: resp %0d, expected SLVERR",
                            t.write ? "write" : "read", a, t.resp));
      return;
    end
    if (t.write) begin
      if (is_shadowed(a)) begin
        int pending = pending_at(t.accept_cycle);
        bit allowed = write_allowed(a, t.data);
        if (ok && (pending == 1 || !allowed))
          bcp_error($sformatf("write 0x%05h = %08h: accepted, expected SLVERR (%s)", a, t.data,
                              pending == 1 ? "commit pending" : "value refused"));
        if (!ok && allowed && pending == 0)
          bcp_error($sformatf("write 0x%05h = %08h: refused, expected OKAY", a, t.data));
        if (ok) apply_shadow(a, t.data);
      end else if ((a - 18'h03100) % 18'h20 == 18'h10 && a >= 18'h03100) begin
        if (!ok) bcp_error($sformatf("ALIGN_CLEAR write 0x%05h refused", a));
      end else if (ok) bcp_error($sformatf("write to read-only 0x%05h accepted", a));
      return;
    end
    if (!ok) begin
      bcp_error($sformatf("read 0x%05h: resp %0d, expected OKAY", a, t.resp));
      return;
    end
    if (a == 18'h0300C) begin
      side_status_reads++;
      if (side_model.status_changed + 3 >= t.accept_cycle || side_model.status_update_due) return;
      side_status_checked++;
      if (t.data != side_model.status_value)
        bcp_error($sformatf("read SIDE_STATUS: expected %08h, seen %08h", side_model.status_value,
                            t.data));
      return;
    end
    void'(side_model.register_value(a, v, known));
    if (a <= 18'h03008 && check_reads && t.data != v)
      bcp_error($sformatf("read 0x%05h: expected %08h OKAY, seen %08h", a, v, t.data));
  endfunction

  function void on_commit_ctrl(bcp_axil_txn t, bit ok);
    bit arm = t.data[0];
    bit cancel = t.data[1];
    if (arm && cancel) begin
      if (ok) bcp_error("COMMIT_CTRL with ARM and CANCEL accepted");
      return;
    end
    if (arm) begin
      int unsigned ahead = (rt_model.commit_target + 3564 - timing.last_bunch) % 3564;
      int pending = pending_at(t.accept_cycle);
      bit side_above = ro_model.side_shadow > rt_model.shadow.result_slices;
      bit refuse = pending == 1 || !timing.phase_set || rt_model.commit_target > 3563 || ahead < 2 ||
          side_above;
      bit boundary = ahead == 2 || ahead == 3 || ahead == 3563 || pending < 0;
      bit short = pending == 0 && !side_above &&
          ro_scoreboard.stores_short(t.accept_cycle, shadow_ro_settings());
      refuse |= short;
      if (ok && refuse)
        bcp_error($sformatf(
                  "ARM for bunch %0d at bunch %0d accepted, expected SLVERR%s",
                  rt_model.commit_target,
                  timing.last_bunch,
                  side_above ? " (SIDE_SLICES above RESULT_SLICES)" :
                      short ? " (stores short of the margin)" : ""
                  ));
      ro_scoreboard.arm_outcome(short, ok);
      if (!ok && !refuse && !boundary)
        bcp_error(
            $sformatf(
            "ARM for bunch %0d at bunch %0d refused", rt_model.commit_target, timing.last_bunch));
      if (ok) begin
        rt_model.commit_armed = 1;
        rt_model.commit_pending = 1;
        rt_model.commit_done_due = 0;
        arm_end_cycle = t.end_cycle;
        window_arm.push_back(t.accept_cycle);
        window_armed.push_back(t.end_cycle);
        window_end.push_back(BCP_NEVER);
        window_open = 1;
        if (window_arm.size() > 4) begin
          void'(window_arm.pop_front());
          void'(window_armed.pop_front());
          void'(window_end.pop_front());
        end
        ro_scoreboard.commit_armed(t.accept_cycle, t.end_cycle, shadow_ro_settings());
      end
    end else if (cancel) begin
      if (!t.decided) bcp_error("testbench: CANCEL without its handshake");
      else if (t.expect_known) begin
        if (!ok) bcp_error("CANCEL of an armed commit refused");
        else ro_scoreboard.commit_cancelled(t.accept_cycle, t.end_cycle);
      end else if (t.expect_resp != 2'b00) begin
        if (ok) bcp_error("CANCEL after the target crossing began accepted");
      end else if (!ok) bcp_error("CANCEL with nothing pending refused");
    end
  endfunction

  function void sample_restarts();
    int unsigned bcr_counts[6] = '{
        timing.bcr_first_crossing,
        timing.bcr_moved_after_resync,
        timing.bcr_from_low_half,
        timing.bcr_from_high_half,
        timing.bcr_in_a_row,
        rt_model.bcr_short_delay
    };
    int unsigned busy_counts[6] = '{
        ro_scoreboard.busy_events_changes,
        ro_scoreboard.arm_changes,
        ro_scoreboard.cancel_changes,
        ro_scoreboard.target_changes,
        ro_scoreboard.arm_refused_short,
        ro_scoreboard.arm_accepted_near
    };
    int unsigned strobe_counts[2] = '{timing.strobe_in_handshake, timing.strobe_after_handshake};
    coverage.sample_restarts(rt_model.resync_word_count, bcr_counts, busy_counts, strobe_counts);
  endfunction

  // end of test: enough frames checked and nothing left over
  function void finish();
    if (rt_scoreboard.checked < min_frames)
      bcp_error($sformatf(
                "only %0d result frames checked, test needs %0d", rt_scoreboard.checked, min_frames
                ));
    if (jet_scoreboard.checked < min_frames)
      bcp_error($sformatf(
                "only %0d jet frames checked, test needs %0d", jet_scoreboard.checked, min_frames));
    begin
      int unsigned pending_side = side_model.waiting.size() + side_model.releasing.size() +
          side_model.expected_q.size();
      if (side_scoreboard.checked + pending_side < min_frames || (min_frames > 0 && side_scoreboard.checked == 0))
        bcp_error($sformatf("only %0d side frames checked and %0d due, test needs %0d",
                            side_scoreboard.checked, pending_side, min_frames));
    end
    side_coverage.sample_errors(side_model.error_counts);
    side_coverage.report();
    $display("summary: %0d side frames checked, %0d dropped, %0d used lists of input A, %0d of input B, %0d words from inputs",
             side_scoreboard.checked, side_model.dropped_count, side_scoreboard.used_frames[0],
             side_scoreboard.used_frames[1], side_scoreboard.words_from_inputs);
    ro_scoreboard.report();
    sample_restarts();
    coverage.pileup_report();
    $display(
        "summary: %0d result frames checked, %0d released, %0d skipped, latency word 8 to word 0 %0d..%0d",
        rt_scoreboard.checked, rt_model.released_count, rt_model.skipped_count,
        rt_scoreboard.latency_min, rt_scoreboard.latency_max);
    $display("summary: %0d jet frames checked, %0d cycles with the jet and result ports apart",
             jet_scoreboard.checked, jet_monitor.cycles_apart);
  endfunction

  task run(string name);
    bcp_tests_rt  tests_rt;
    bcp_tests_ro  tests_ro;
    bcp_tests_pb  tests_pb;
    bcp_tests_jet tests_jet;
    bcp_tests_strip tests_strip;
    bcp_tests_pb_strip tests_pb_strip;
    bcp_tests_ro_strip tests_ro_strip;
    bcp_tests_pu tests_pu;
    bcp_tests_side tests_side;
    bcp_tests_ro_side tests_ro_side;
    bcp_tests_pb_side tests_pb_side;
    bcp_tests_reset tests_reset;
    if (name.substr(0, 5) == "reset_") begin
      tests_reset = new(this);
      tests_reset.run(name);
    end else if (name.substr(0, 4) == "side_") begin
      tests_side = new(this);
      tests_side.run(name);
    end else if (name.substr(0, 7) == "ro_side_") begin
      tests_ro_side = new(this);
      tests_ro_side.run(name);
    end else if (name.substr(0, 7) == "pb_side_") begin
      tests_pb_side = new(this);
      tests_pb_side.run(name);
    end else if (name.substr(0, 2) == "pu_") begin
      tests_pu = new(this);
      tests_pu.run(name);
    end else if (name.substr(0, 8) == "pb_strip_" || name == "spy_strip") begin
      tests_pb_strip = new(this);
      tests_pb_strip.run(name);
    end else if (name.substr(0, 7) == "rt_strip" || name.substr(0, 7) == "rt_shape") begin
      tests_strip = new(this);
      tests_strip.run(name);
    end else if (name.substr(0, 3) == "jet_") begin
      tests_jet = new(this);
      tests_jet.run(name);
    end else if (name.substr(0, 2) == "pb_" || name.substr(0, 3) == "spy_") begin
      tests_pb = new(this);
      tests_pb.run(name);
    end else if (name.substr(0, 7) == "ro_strip" || name == "ro_acceptance_strips") begin
      tests_ro_strip = new(this);
      tests_ro_strip.run(name);
    end else if (name.substr(0, 2) == "ro_") begin
      tests_ro = new(this);
      tests_ro.run(name);
    end else begin
      tests_rt = new(this);
      tests_rt.run(name);
    end
    finish();
  endtask
endclass
