// Burnisher-CP fed by twelve pulse processors on one timing
class bcp_system_test;
  bcp_env env;
  bcp_tests_rt tests;
  bcp_pulse_lane lanes[12];
  int latency = 55;
  int crossings = 300;
  int unsigned crc_base[12], marked_base[12];
  int unsigned zeroed_seen[12];

  localparam bit [15:0] PulseControl = 16'h0008;
  localparam bit [15:0] PulseCommitTarget = 16'h0018;
  localparam bit [15:0] PulseCommitCtrl = 16'h001C;
  localparam bit [15:0] PulseMarkedFrames = 16'h002C;
  localparam bit [15:0] PulseDroppedFrames = 16'h0030;
  localparam bit [15:0] PulseSamplePhase = 16'h0034;

  function new(virtual bcp_dut_if dut_vif, virtual bcp_pulse_lane_if lane_vifs[12]);
    env   = new(dut_vif);
    tests = new(env);
    foreach (lanes[i]) lanes[i] = new(i, lane_vifs[i], dut_vif, env);
  endfunction

  task run(string name);
    void'($value$plusargs("crossings=%d", crossings));
    void'($value$plusargs("latency=%d", latency));
    case (name)
      "system_pulses": pulses();
      "system_marked": marked();
      "system_resync": resync();
      default: begin
        bcp_error($sformatf("unknown test %s", name));
        return;
      end
    endcase
    report();
    env.finish();
  endtask

  // every lane steps once a cycle, after the design has settled
  task lane_loop();
    forever begin
      @(negedge env.vif.clk);
      foreach (lanes[i]) lanes[i].step(env.cycle);
    end
  endtask

  task drive_loop();
    forever begin
      @(posedge env.vif.clk);
      foreach (lanes[i]) lanes[i].drive();
    end
  endtask

  // the link driver of the top bench stays idle: the pulse lanes fill its queues with the words their
  // models predict, so Burnisher-CP's model sees the pulse model's frames in their cycles
  task start(int unsigned min_frames);
    env.links.enabled = 0;
    foreach (lanes[i]) begin
      lanes[i].idle();
      lanes[i].trace = $test$plusargs("trace");
      lanes[i].pulses_on = 1;
    end
    fork
      lane_loop();
      drive_loop();
    join_none
    tests.start(min_frames);
    tests.settle(4);
  endtask

  // LATENCY at the specified minimum for pulse links with no link delay, loose thresholds, and a
  // SAMPLE_PHASE of its own on every pulse processor
  task configure(int phases[12]);
    fork
      begin
        tests.program_loose(40);
        tests.set_latency(latency);
        tests.commit();
      end
      pulse_commit_phases(phases);
    join
    tests.settle(12);
  endtask

  task pulse_write(int lane, bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    lanes[lane].write(addr, data, resp);
    if (resp != 2'b00)
      bcp_error($sformatf("pulse processor %0d: write %04h = %08h refused", lane, addr, data));
  endtask

  task pulse_read(int lane, bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    lanes[lane].read(addr, data, resp);
    if (resp != 2'b00) bcp_error($sformatf("pulse processor %0d: read %04h refused", lane, addr));
  endtask

  // the source moves to the new phase with crossing T + 1, the first slot the commit gives it
  task pulse_commit_phases(int phases[12]);
    int unsigned target = bcp_bunch_add(env.timing.last_bunch, 6);
    fork
      begin
        for (int i = 0; i < 12; i++) begin
          automatic int lane = i;
          fork
            begin
              pulse_write(lane, PulseSamplePhase, phases[lane]);
              pulse_write(lane, PulseCommitTarget, target);
              lanes[lane].next_phase   = phases[lane];
              lanes[lane].switch_bunch = bcp_bunch_add(target, 1);
              pulse_write(lane, PulseCommitCtrl, 1);
            end
          join_none
        end
        wait fork;
      end
    join
    $display("system: SAMPLE_PHASE of the pulse processors %p from bunch %0d", phases, target);
    tests.settle(10);
  endtask

  // counters of every link at a quiet moment
  task counter_base();
    for (int link = 0; link < 12; link++) begin
      bit [31:0] data;
      tests.read(bcp_rx_addr(link, 1), data);
      crc_base[link] = data;
      pulse_read(link, PulseMarkedFrames, data);
      marked_base[link] = data;
    end
  endtask

  // every marked frame sent reaches Burnisher-CP as one CRC error, and nothing else does
  task check_counters(int expected_marked[12]);
    tests.check_link_counters();
    for (int link = 0; link < 12; link++) begin
      bit [31:0] crc, marked, lock_losses;
      tests.read(bcp_rx_addr(link, 1), crc);
      tests.read(bcp_rx_addr(link, 3), lock_losses);
      pulse_read(link, PulseMarkedFrames, marked);
      if (crc - crc_base[link] != marked - marked_base[link])
        bcp_error($sformatf(
                  "link %0d: %0d CRC errors and %0d marked frames since the base",
                  link,
                  crc - crc_base[link],
                  marked - marked_base[link]
                  ));
      if (expected_marked[link] >= 0 && marked - marked_base[link] != expected_marked[link])
        bcp_error($sformatf(
                  "link %0d: %0d marked frames, expected %0d",
                  link,
                  marked - marked_base[link],
                  expected_marked[link]
                  ));
      if (lock_losses != 0) bcp_error($sformatf("link %0d: LOCK_LOSSES %0d", link, lock_losses));
    end
  endtask

  function void report();
    int unsigned checked = 0, marked = 0, dropped = 0;
    foreach (lanes[i]) begin
      checked += lanes[i].frames_checked;
      marked += lanes[i].frames_marked;
      dropped += lanes[i].model.frames_dropped;
      if (lanes[i].frames_checked < crossings / 2)
        bcp_error($sformatf(
                  "pulse processor %0d: only %0d frames checked", i, lanes[i].frames_checked));
    end
    $display(
        "summary: %0d pulse frames checked against the pulse model, %0d marked, %0d slots dropped",
        checked, marked, dropped);
  endfunction

  function int random_phases(output int phases[12]);
    foreach (phases[i]) phases[i] = $urandom_range(9);
    return 0;
  endfunction

  task pulses();
    int phases[12];
    int none  [12];
    foreach (none[i]) none[i] = 0;
    void'(random_phases(phases));
    start(crossings / 2);
    configure(phases);
    counter_base();
    tests.settle(crossings);
    tests.settle(4);
    check_counters(none);
  endtask

  // a missing sample word on one pulse processor, or on each in turn: the eight frames whose window
  // holds the bad crossing are marked, and Burnisher-CP zeroes that link in those crossings alone
  task marked();
    int phases[12];
    int expected[12];
    int faulted[$];
    int fault_index[12];
    void'(random_phases(phases));
    start(crossings / 2);
    configure(phases);
    counter_base();
    foreach (expected[i]) expected[i] = 0;
    if ($test$plusargs("every_link")) for (int link = 0; link < 12; link++) faulted.push_back(link);
    else faulted.push_back($urandom_range(8));
    foreach (faulted[f]) begin
      int link = faulted[f];
      int index = lanes[link].planned + 6;
      lanes[link].missing_word[index] = $urandom_range(7);
      lanes[link].add_pulse(index, $urandom_range(47), 500);
      if (48 * link < 418) neighbor_pulse(link, index);
      fault_index[link] = index;
      expected[link] = 8;
      tests.settle(14);
      $display("system: pulse processor %0d misses word %0d of bunch %0d", link,
               lanes[link].missing_word[index], lanes[link].planned_bunch[index]);
    end
    tests.settle(16);
    foreach (faulted[f]) check_zeroed(faulted[f], fault_index[faulted[f]]);
    check_counters(expected);
  endtask

  // a large pulse on another link, in a tower beside one of the faulted link's, so an object's
  // window reads the zeroed link in the marked crossings
  function void neighbor_pulse(int link, int index);
    int offsets[4] = '{-11, 11, -1, 1};
    for (int position = 0; position < 418; position++) begin
      int phi = (position % 209) / 11;
      int eta = position % 11;
      bit beside = 0;
      if (position / 48 == link || phi < 2 || phi > 15 || eta < 2 || eta > 7) continue;
      foreach (offsets[d]) begin
        int other = position + offsets[d];
        if (other / 48 == link && other / 209 == position / 209 && (d < 2 || other / 11 == position / 11))
          beside = 1;
      end
      if (beside) begin
        lanes[position/48].add_pulse(index, position % 48, 900);
        return;
      end
    end
  endfunction

  // result frames around the fault: the faulted link is zeroed exactly in the crossings whose pulse
  // frames were marked, no other link is zeroed, and link-error flags appear only there
  function void check_zeroed(int link, int index);
    int unsigned bunch = lanes[link].planned_bunch[index];
    int unsigned marked_bunches[$];
    int zeroed = 0, flagged = 0, frames = 0;
    foreach (lanes[link].model.xing[n]) begin
      bcp_pulse_pkg::pulse_crossing x = lanes[link].model.xing[n];
      if (x.frame_known && x.frame_marked && x.bunch + 6 >= bunch && x.bunch <= bunch + 6)
        marked_bunches.push_back(x.bunch);
    end
    if (marked_bunches.size() != 8)
      bcp_error($sformatf(
                "link %0d: %0d marked pulse frames around bunch %0d, expected 8",
                link,
                marked_bunches.size(),
                bunch
                ));
    foreach (env.rt_scoreboard.seen_log[i]) begin
      bcp_result_frame f = env.rt_scoreboard.seen_log[i];
      int unsigned b = f.words[0][11:0];
      bit expected, any_flag = 0;
      if (b + 8 < bunch || b > bunch + 10) continue;
      frames++;
      expected = b inside {marked_bunches};
      for (int w = 1; w <= 8; w++) if (f.words[w][0] && f.words[w][63]) any_flag = 1;
      if (f.words[9][33+link] != expected)
        bcp_error($sformatf(
                  "result frame of bunch %0d: link %0d zeroed %0d, expected %0d",
                  b,
                  link,
                  f.words[9][33+link],
                  expected
                  ));
      for (int other = 0; other < 12; other++)
      if (other != link && f.words[9][33+other])
        bcp_error(
            $sformatf(
            "result frame of bunch %0d: link %0d zeroed by a fault on link %0d", b, other, link));
      if (any_flag && !expected)
        bcp_error($sformatf("result frame of bunch %0d: link-error flag with no zeroed link", b));
      zeroed += f.words[9][33+link];
      flagged += any_flag;
    end
    if (frames < 19)
      bcp_error($sformatf("link %0d: only %0d result frames around bunch %0d", link, frames, bunch
                ));
    if (48 * link < 418 && flagged == 0)
      bcp_error($sformatf("link %0d: no object with a link-error flag around bunch %0d", link, bunch
                ));
    $display(
        "system: link %0d zeroed in %0d result frames around bunch %0d, %0d with flagged objects",
        link, zeroed, bunch, flagged);
  endfunction

  // a timing resync of Burnisher-CP and of every pulse processor, whose restarting strobe comes in
  // each phase 0 to 9 in turn
  task resync();
    int phases[12];
    int order[$];
    int any[12];
    string listed = "0123456789";
    foreach (phases[i]) phases[i] = i % 10;
    if ($test$plusargs("random_phases")) void'(random_phases(phases));
    void'($value$plusargs("resync_phases=%s", listed));
    foreach (listed[k]) order.push_back(listed[k] - "0");
    order.shuffle();
    foreach (any[i]) any[i] = -1;
    start(crossings / 2);
    configure(phases);
    counter_base();
    foreach (order[k]) begin
      resync_in_phase(order[k]);
      tests.settle(30);
      for (int n = 1; n <= 3; n++) begin
        bcp_result_frame f = env.rt_scoreboard.seen_log[env.rt_scoreboard.seen_log.size()-n];
        if (f.words[9][44:33] != 0)
          bcp_error($sformatf(
                    "resync in phase %0d: bunch %0d still zeroes links %03h",
                    order[k],
                    f.words[0][11:0],
                    f.words[9][44:33]
                    ));
      end
    end
    tests.settle(4);
    check_counters(any);
  endtask

  // the source moves the strobe of the crossing after the next one by phase cycles, and every
  // resync write is taken after the strobe before it, so that strobe is the restarting one
  task resync_in_phase(int phase);
    longint unsigned p0, first, last;
    bcp_axil_txn txn;
    tests.next_planned(p0);
    env.timing.shift_schedule(phase);
    first = p0 + 10;
    last  = p0 + 19 + phase;
    env.wait_until(first);
    txn = env.axil.write_nb(18'h00008, 1);
    fork
      begin
        for (int i = 0; i < 12; i++) begin
          automatic int lane = i;
          fork
            pulse_write(lane, PulseControl, 1);
          join_none
        end
        wait fork;
      end
    join
    wait (txn.done);
    if (txn.resp != 2'b00) bcp_error("CONTROL write refused");
    if (txn.accept_cycle < first || txn.accept_cycle > last)
      bcp_error($sformatf(
                "testbench: Burnisher-CP resync in cycle %0d, outside %0d to %0d",
                txn.accept_cycle,
                first,
                last
                ));
    foreach (lanes[i])
      if (lanes[i].last_write_cycle < first || lanes[i].last_write_cycle > last)
        bcp_error($sformatf(
                  "testbench: pulse processor %0d resync in cycle %0d, outside %0d to %0d",
                  i,
                  lanes[i].last_write_cycle,
                  first,
                  last
                  ));
    $display("system: resync with the restarting strobe in phase %0d, cycle %0d", phase,
             p0 + 20 + phase);
  endtask
endclass
