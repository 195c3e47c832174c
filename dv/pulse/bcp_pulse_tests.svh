// directed and random runs

string required[$];
int skip_phase = -1;
int last_commit_local;
int last_commit_source;

function automatic void require(string names[$]);
  foreach (names[i]) required.push_back(names[i]);
endfunction

function automatic void expect_true(bit condition, string text);
  if (!condition) report(text);
endfunction

task automatic reg_write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp);
  axi_write(18'(addr), data, resp);
endtask

task automatic reg_read(bit [15:0] addr, output bit [31:0] data);
  bit [1:0] resp;
  axi_read(18'(addr), data, resp);
endtask

task automatic write_okay(bit [15:0] addr, bit [31:0] data);
  bit [1:0] resp;
  axi_write(18'(addr), data, resp);
  if (resp != OKAY) report($sformatf("write %04h %08h refused, the run needed it", addr, data));
endtask

task automatic write_all_channels(bit [15:0] offset, bit [31:0] data);
  for (int c = 0; c < CHANNELS; c++) write_okay(channel_reg(c, offset), data);
endtask

task automatic reset_block(int cycles);
  @(posedge clk);
  rst_n <= 0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1;
  @(posedge clk);
endtask

function automatic int source_index_of(int local_index);
  foreach (source_p0[i]) if (source_p0[i] == model.xing[local_index].p0) return i;
  return -1;
endfunction

// commit of the shadow tables at the crossing `lead` local crossings after the latest record
task automatic commit_ahead(int lead);
  int last;
  wait_cycles(2);
  while (model.phase != 8) @(posedge clk);
  last = model.xing.size() - 1;
  last_commit_local = last + lead;
  last_commit_source = source_index_of(last) + lead;
  write_okay(COMMIT_TARGET, (model.last_bunch + lead) % BUNCHES);
  write_okay(COMMIT_CTRL, 1);
endtask

task automatic wait_commit();
  while (model.pending) @(posedge clk);
endtask

// SAMPLE_PHASE through a commit, the source switching at the target or the one after it
task automatic set_sample_phase(int sp, bit switch_at_target = 0);
  write_okay(SAMPLE_PHASE, sp);
  commit_ahead(5);
  sp_switch_index = last_commit_source + (switch_at_target ? 0 : 1);
  sp_switch_value = sp;
  wait_commit();
  wait_crossings(6);
endtask

task automatic bring_up(int sp = 0);
  reset_block(4);
  start_feeding(0);
  wait_crossings(6);
  if (sp != 0) set_sample_phase(sp);
endtask

// the local index whose source crossing is `ahead` crossings after the next one planned
function automatic int plan_slot(int ahead);
  return next_index + ahead;
endfunction

// until the frame of local crossing n is decided, sent or dropped
task automatic wait_frame(int n);
  while (n < 0 || model.xing.size() <= n || !model.xing[n].frame_known) @(posedge clk);
endtask

task automatic wait_source_frame(int index);
  while (!source_p0.exists(index) || local_of_source(index) < 0) @(posedge clk);
  wait_frame(local_of_source(index));
endtask

function automatic int local_of_source(int index);
  if (!source_p0.exists(index)) return -1;
  foreach (model.xing[i]) if (model.xing[i].p0 == source_p0[index]) return i;
  return -1;
endfunction

// model self-checks against the worked examples of the specification
task automatic model_selftest();
  bit [63:0] words[10];
  pulse_model check;
  int values[$];
  int ets[$];
  int count;

  words[0] = 64'h123;
  for (int k = 0; k < 48; k++) words[1+k/6][10*(k%6)+:10] = 10'((7 * k) % 1024);
  if (words[1] != 64'h008c1c0540e01c00 || words[8] != 64'h0525424ed344b526)
    report("self-check: check frame words");
  if (frame_crc(words) != 32'hAF4881B8) report("self-check: crc of the check frame");
  if (~frame_crc(words) != 32'h50B77E47) report("self-check: marked crc of the check frame");

  // A = 500: samples, filter and et
  values = '{32, 32, 32, 32};
  for (int k = -2; k <= 3; k++) values.push_back(32 + 500 * shape(k) / 64);
  repeat (4) values.push_back(32);
  if (values[4] != 63 || values[5] != 344 || values[6] != 532 || values[7] != 375
      || values[8] != 188 || values[9] != 78)
    report("self-check: samples of the A = 500 pulse");
  check = selftest_model(values);
  if (check.filter_at(
          5, 0
      ) != 26847 || check.filter_at(
          6, 0
      ) != 32909 || check.filter_at(
          7, 0
      ) != 27149)
    report($sformatf(
           "self-check: f of the A = 500 pulse %0d %0d %0d",
           check.filter_at(
               5, 0
           ),
           check.filter_at(
               6, 0
           ),
           check.filter_at(
               7, 0
           )
           ));
  if (check.channel_et(6, 0) != 502) report("self-check: et of the A = 500 pulse");
  if (check.channel_et(5, 0) != 0 || check.channel_et(7, 0) != 0)
    report("self-check: a pulse gives one peak");

  // A = 1200: tower at the first saturated crossing
  values = '{32, 32, 32, 32};
  for (int k = -2; k <= 3; k++)
    values.push_back(32 + 1200 * shape(k) / 64 > 1023 ? 1023 : 32 + 1200 * shape(k) / 64);
  repeat (4) values.push_back(32);
  if (values[5] != 782 || values[4] != 107) report("self-check: samples of the A = 1200 pulse");
  check = selftest_model(values);
  ets.delete();
  for (int n = 4; n < 10; n++) ets.push_back(check.channel_et(n, 0));
  if (ets[2] != 1023 || ets[0] + ets[1] + ets[3] + ets[4] + ets[5] != 0)
    report("self-check: the A = 1200 tower");

  // samples 100, 200, 1023, 900, 1023, 400 form one run with exactly one tower
  values = '{32, 32, 32, 32, 32, 100, 200, 1023, 900, 1023, 400, 32, 32, 32, 32, 32, 32};
  check  = selftest_model(values);
  count  = 0;
  for (int n = 4; n < 13; n++) if (check.channel_et(n, 0) == 1023) count++;
  if (count != 1 || check.channel_et(8, 0) != 1023)
    report("self-check: one tower for two saturated samples");
endtask

function automatic pulse_model selftest_model(int values[$]);
  pulse_model check = new();
  pulse_crossing c;
  foreach (values[i]) begin
    c = new();
    c.index = i;
    c.tables = check.active;
    for (int ch = 0; ch < CHANNELS; ch++)
    c.word[ch/6][10*(ch%6)+:10] = ch == 0 ? 10'(values[i]) : 10'd32;
    check.xing.push_back(c);
  end
  return check;
endfunction

// every control register read; the scoreboard compares each answer with the model
task automatic read_registers();
  bit [31:0] data;
  bit [15:0] list[$] = '{
      ID,
      VERSION,
      CONTROL,
      STATUS,
      BUNCH,
      TIMING_ERRORS,
      COMMIT_TARGET,
      COMMIT_CTRL,
      COMMIT_STATUS,
      ERROR_STATUS,
      BAD_CROSSINGS,
      MARKED_FRAMES,
      DROPPED_FRAMES,
      SAMPLE_PHASE,
      SCRATCH,
      PLAY_CTRL,
      PLAY_STATUS,
      PLAY_LENGTH,
      SPY_CTRL,
      SPY_START,
      SPY_CROSSINGS,
      SPY_STATUS
  };
  foreach (list[i]) reg_read(list[i], data);
endtask

task automatic read_spy(int crossings);
  bit [31:0] data;
  for (int i = 0; i < 8 * crossings; i++) begin
    reg_read(SPY_SAMPLE + 16'(8 * i), data);
    reg_read(SPY_SAMPLE + 16'(8 * i + 4), data);
  end
  for (int i = 0; i < 10 * crossings; i++) begin
    reg_read(SPY_FRAME + 16'(8 * i), data);
    reg_read(SPY_FRAME + 16'(8 * i + 4), data);
  end
endtask

task automatic finish_test();
  if (!feeding) start_feeding(model.active.sample_phase);
  wait_crossings(8);
  read_registers();
  wait_crossings(2);
  foreach (required[i]) begin
    if (model.hit_count(required[i]) == 0) report($sformatf("case not reached: %s", required[i]));
  end
  if (write_answers.size() != 0 || read_answers.size() != 0) report("register answers missing");
  coverage_summary();
  $display("frames checked %0d (marked %0d, dropped slots %0d), mismatches %0d", frames_checked,
           model.frames_marked, model.frames_dropped, mismatches);
  if (mismatches == 0 && frames_checked > 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
endtask

// a pulse of each amplitude in its own channel, peaking at source crossing `at`
function automatic void pulse_row(int at, int first_channel, int amplitudes[$]);
  foreach (amplitudes[i]) add_pulse(at, first_channel + i, amplitudes[i]);
endfunction

task automatic test_model_check();
  bring_up();
  // the worked examples through the block: A = 500 and A = 1200 in channel 5
  begin
    int at = plan_slot(3);
    add_pulse(at, 5, 500);
    add_pulse(at + 12, 5, 1200);
    add_pulse(at + 24, 5, 1600);
    wait_crossings(40);
    expect_true(model.xing[local_of_source(at)].frame[1][59:50] == 502,
                "the A = 500 pulse did not give ET 502");
    expect_true(model.xing[local_of_source(at+12)].frame[1][59:50] == 1023,
                "the A = 1200 pulse did not give its tower at the peak");
    expect_true(model.xing[local_of_source(at+24)].frame[1][59:50] == 1023,
                "the A = 1600 pulse did not give its tower at the peak");
  end
  require('{"peak", "sat_chosen_at_start", "sat_chosen_after_start"});
endtask

task automatic test_flat_top();
  bring_up();
  // f(n) = x(n) in channels 0 to 23
  for (int c = 0; c < 24; c++) begin
    write_okay(channel_reg(c, COEF), 32'h0000_1000);
    write_okay(channel_reg(c, PEDESTAL), 0);
    write_okay(channel_reg(c, CALIB), 2048);
  end
  commit_ahead(4);
  wait_commit();
  wait_crossings(6);
  for (int trial = 0; trial < 6; trial++) begin
    int at = plan_slot(2 + 12 * trial);
    for (int c = 0; c < 24; c++) begin
      int top = 100 + 30 * c + trial;
      int width = 2 + (c % 2);
      int values[$] = '{40, 50};
      repeat (width) values.push_back(top);
      values.push_back(60);
      values.push_back(40);
      set_samples(at, c, values);
    end
    // the reset filter with samples making f equal at two or three crossings
    for (int c = 24; c < 48; c++) add_pulse(at + 3, c, 200 + 10 * c);
  end
  wait_crossings(80);
  require('{"flat_top", "peak"});
endtask

// a missing word at offsets -5 to +4 of peaks, one offset per trial
task automatic test_bad_window();
  bring_up();
  for (int offset = -5; offset <= 4; offset++) begin
    int at = plan_slot(6);
    int bad = at + offset;
    for (int c = 0; c < 48; c += 3) add_pulse(at, c, 300 + 5 * c);
    fault_kind[bad] = FAULT_MISSING;
    fault_word[bad] = offset & 7;
    wait_source_frame(at);
    expect_true(model.xing[local_of_source(at)].frame_marked == (offset >= -4 && offset <= 3),
                $sformatf(
                "frame of the peak with a bad crossing at %0d: marked %0b",
                offset,
                model.xing[local_of_source(
                    at
                )].frame_marked
                ));
  end
  wait_crossings(6);
  require('{"bad_missing", "peak"});
endtask

// bad crossings one to four before saturated runs, choosing s and s + 1
task automatic test_bad_sat_edge();
  bring_up();
  for (int gap = 1; gap <= 5; gap++) begin
    for (int choice = 0; choice < 2; choice++) begin
      int at = plan_slot(6);
      for (int c = 0; c < 48; c++) begin
        // s = at; x(s - 1) above SAT_HIGH for the choice at s
        set_samples(at - 3, c, '{40, 100 + c, choice ? 600 : 200, 1023, 700, 300, 60});
      end
      fault_kind[at-gap] = gap == 2 ? FAULT_DOUBLED : FAULT_MISSING;
      fault_word[at-gap] = 3;
      wait_crossings(14);
    end
  end
  // the case of the review: 200, 50, 1023, 600, 300, 1023, 1023, 500 with the 1023 at b doubled
  begin
    int at = plan_slot(6);
    for (int c = 0; c < 48; c++)
    set_samples(at - 2, c, '{200, 50, 1023, 600, 300, 1023, 1023, 500});
    fault_kind[at] = FAULT_DOUBLED;
    wait_source_frame(at + 4);
    expect_true(model.xing[local_of_source(at+4)].frame_marked,
                "frame b + 4 of the review case not marked");
  end
  wait_crossings(4);
  require('{"bad_missing", "bad_extra", "sat_chosen_at_start", "sat_chosen_after_start"});
endtask

// saturated run pairs 1 to 4 crossings apart, thresholds around the edge samples
task automatic test_sat_runs();
  bring_up();
  for (int c = 0; c < 48; c++) begin
    int high = 500 + (c % 3) - 1;
    int low = 100 + ((c / 3) % 3) - 1;
    write_okay(channel_reg(c, SAT), (high << 16) | low);
  end
  commit_ahead(4);
  wait_commit();
  wait_crossings(4);
  for (int apart = 1; apart <= 4; apart++) begin
    for (int shape_kind = 0; shape_kind < 2; shape_kind++) begin
      int at = plan_slot(6);
      for (int c = 0; c < 48; c++) begin
        int values[$] = '{40, 100, 500, 1023};
        if (shape_kind == 1) values.push_back(1023);
        repeat (apart - 1) values.push_back(800);
        values.push_back(1023);
        values.push_back(700);
        values.push_back(200);
        if (c >= 36) values = '{40, 40, 100, 500, 1023, 1023, 300, 40};
        set_samples(at - 3, c, values);
      end
      wait_crossings(14);
    end
  end
  require('{"sat_chosen_at_start", "sat_chosen_after_start", "peak_suppressed_by_sat"});
endtask

task automatic test_calib_extremes();
  bring_up();
  // channels 0 to 5: f at its upper end, 6 to 11 at its lower end
  for (int c = 0; c < 12; c++) begin
    write_okay(channel_reg(c, COEF), c < 6 ? 32'h1F7DF7DF : 32'h20820820);
  end
  write_okay(channel_reg(0, PEDESTAL), 32'h0004_0000);
  write_okay(channel_reg(0, CALIB), 4095);
  write_okay(channel_reg(1, PEDESTAL), 32'h0004_0000);
  write_okay(channel_reg(1, CALIB), 1);
  write_okay(channel_reg(2, PEDESTAL), 32'h0004_0000);
  write_okay(channel_reg(2, CALIB), 0);
  write_okay(channel_reg(3, PEDESTAL), 32'h0003_FFFF);
  write_okay(channel_reg(3, CALIB), 4095);
  write_okay(channel_reg(6, PEDESTAL), 32'h0004_0000);
  write_okay(channel_reg(6, CALIB), 4095);
  write_okay(channel_reg(7, PEDESTAL), 32'h0003_FFFF);
  write_okay(channel_reg(7, CALIB), 4095);
  write_okay(channel_reg(8, PEDESTAL), 32'hFFFF_F000);
  write_okay(channel_reg(8, CALIB), 4095);
  // the review case: A = 500, PEDESTAL -240,000, GAIN 15
  write_okay(channel_reg(12, PEDESTAL), 32'(-240000));
  write_okay(channel_reg(12, CALIB), 15);
  // f(n) = 4 x(n): ET exactly 1023 and above it, NOISE_CUT around a known ET
  for (int c = 13; c < 20; c++) begin
    write_okay(channel_reg(c, COEF), 32'h0000_4000);
    write_okay(channel_reg(c, PEDESTAL), 0);
  end
  write_okay(channel_reg(13, CALIB), 1026);
  write_okay(channel_reg(14, CALIB), 1027);
  write_okay(channel_reg(15, CALIB), 1024 | (399 << 16));
  write_okay(channel_reg(16, CALIB), 1024 | (400 << 16));
  write_okay(channel_reg(17, CALIB), 1024 | (401 << 16));
  // the reset filter with a high pedestal: f below PEDESTAL
  write_okay(channel_reg(20, PEDESTAL), 200000);
  commit_ahead(4);
  wait_commit();
  wait_crossings(4);
  for (int trial = 0; trial < 3; trial++) begin
    int at = plan_slot(6);
    for (int c = 0; c < 6; c++)
    set_samples(at - 3, c, '{40, 100, 900, 1022, 1022, 1022, 1022, 1022, 900, 40});
    for (int c = 6; c < 12; c++)
    set_samples(at - 3, c, '{40, 100, 1022, 1022, 1021, 1022, 1022, 900, 40});
    add_pulse(at, 12, 500);
    set_samples(at - 1, 13, '{40, 1022, 40});
    set_samples(at - 1, 14, '{40, 1022, 40});
    for (int c = 15; c < 18; c++) set_samples(at - 1, c, '{40, 400, 40});
    add_pulse(at, 20, 300);
    wait_crossings(14);
  end
  expect_true(model.hit_count("f_below_pedestal") > 0, "no f below the pedestal");
  require('{"f_below_pedestal", "et_at_1023", "et_above_1023", "noise_cut_below", "noise_cut_at",
          "noise_cut_above"});
endtask

// a commit of each table field with peaks and saturated runs at T - 2 to T + 1
task automatic test_commit_fields();
  bring_up();
  for (int field = 0; field < 8; field++) begin
    int base;
    for (int c = 0; c < 48; c++) begin
      case (field)
        0: write_okay(channel_reg(c, COEF), 32'h0A55F4C2 ^ 32'h0000_1000);
        1: write_okay(channel_reg(c, PEDESTAL), 1500);
        2: write_okay(channel_reg(c, CALIB), 40);
        3: write_okay(channel_reg(c, CALIB), 40 | (250 << 16));
        4: write_okay(channel_reg(c, SAT), (700 << 16) | 60);
        5: write_okay(channel_reg(c, SAT), (700 << 16) | 300);
        6: write_okay(channel_reg(c, CHANNEL_ENABLE), c % 2);
        default: begin
          write_okay(channel_reg(c, COEF), COEF_RESET);
          write_okay(channel_reg(c, PEDESTAL), 2656);
          write_okay(channel_reg(c, CALIB), 68);
          write_okay(channel_reg(c, SAT), SAT_RESET);
          write_okay(channel_reg(c, CHANNEL_ENABLE), 1);
        end
      endcase
    end
    commit_ahead(9);
    base = last_commit_source;
    // channels 0 to 23: peaks at T - 2 to T + 1; 24 to 47: runs starting there
    for (int c = 0; c < 24; c++) add_pulse(base - 2 + c % 4, c, 240 + 4 * c);
    for (int c = 24; c < 48; c++)
    set_samples(base - 2 + c % 4 - 3, c, '{40, 150 + 8 * c, 250 + 12 * c, 1023, 600, 200, 40});
    wait_commit();
    wait_crossings(8);
  end
  require('{"commit_coef_change", "commit_done", "sat_chosen_at_start", "sat_chosen_after_start",
          "masked_pulse"});
endtask

// SAMPLE_PHASE changes with the source switching at T or at T + 1
task automatic test_commit_phase();
  int phases[$] = '{9, 0, 3, 5, 2, 9, 4, 6, 1};
  int previous = 0;
  int low;
  bring_up();
  foreach (phases[i]) begin
    write_okay(SAMPLE_PHASE, phases[i]);
    commit_ahead(6);
    sp_switch_index = last_commit_source + (i % 2);
    sp_switch_value = phases[i];
    for (int c = 0; c < 48; c += 2) add_pulse(last_commit_source - 5 + c % 12, c, 300);
    wait_commit();
    // a source that switches at T to an earlier phase also sends into the last cycles of the
    // slot of T - 1, which is then bad as well
    low = i % 2 == 0 && phases[i] < previous ? last_commit_local - 4 : last_commit_local - 3;
    wait_frame(last_commit_local + 7);
    for (int n = last_commit_local - 6; n <= last_commit_local + 7; n++)
    expect_true(model.xing[n].frame_marked == (n >= low && n <= last_commit_local + 5), $sformatf(
                "phase commit at %0d: frame %0d marked %0b",
                last_commit_local,
                n,
                model.xing[n].frame_marked
                ));
    previous = phases[i];
    wait_crossings(2);
  end
  require('{"commit_phase_change", "bad_phase"});
endtask

// missing, short, doubled and out-of-phase words at SAMPLE_PHASE 0 and 9
task automatic test_sample_faults();
  int kinds[$] = '{FAULT_MISSING, FAULT_SHORT, FAULT_DOUBLED, FAULT_LATE, FAULT_EARLY, FAULT_SOF};
  bring_up();
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) set_sample_phase(9);
    foreach (kinds[i]) begin
      for (int word = 0; word < 8; word += 3) begin
        int at = plan_slot(4);
        for (int c = 0; c < 48; c += 4) add_pulse(at + 1, c, 350);
        fault_kind[at] = kinds[i];
        fault_word[at] = kinds[i] == FAULT_SOF ? (word == 0 ? 5 : word) : word;
        wait_crossings(11);
      end
    end
  end
  require('{"bad_missing", "bad_extra", "bad_sof"});
endtask

task automatic test_masked();
  bring_up();
  for (int c = 0; c < 48; c++) if (c % 3 == 0) write_okay(channel_reg(c, CHANNEL_ENABLE), 0);
  commit_ahead(4);
  wait_commit();
  wait_crossings(4);
  for (int trial = 0; trial < 6; trial++) begin
    int at = plan_slot(4);
    for (int c = 0; c < 48; c++) add_pulse(at, c, trial == 3 ? 1500 : 200 + 7 * c);
    wait_crossings(10);
  end
  require('{"masked_pulse", "peak"});
endtask

// a resync in every phase at SAMPLE_PHASE 0, 2, 3 and 9
task automatic test_resync_phase();
  int phases[$] = '{0, 2, 3, 9};
  bring_up();
  foreach (phases[p]) begin
    if (phases[p] != model.active.sample_phase) set_sample_phase(phases[p]);
    for (int phase = 0; phase < 10; phase++) begin
      if (phase != skip_phase) begin
        for (int c = 0; c < 48; c += 5) add_pulse(next_index + 2, c, 250 + c);
        wait_crossings(1);
        resync_in_phase(phase);
        for (int c = 1; c < 48; c += 5) add_pulse(next_index + 6, c, 300 + c);
        wait_crossings(12);
      end
    end
  end
  require('{"resync_phase0", "resync_phase1", "resync_phase5", "resync_phase9", "slot_dropped",
          "resync_shortens", "bad_shortened", "bad_cut"});
  if (skip_phase != 6) require('{"resync_phase6", "resync_drops_closed"});
endtask

task automatic test_timing_bcr();
  bit [31:0] data;
  bring_up();
  // bcr inside the orbit, then a stray strobe in each phase and a missing strobe
  bcr_plan[next_index+3] = 1;
  wait_crossings(8);
  bcr_plan[next_index+2] = 1;
  bcr_plan[next_index+3] = 1;
  wait_crossings(8);
  reg_read(TIMING_ERRORS, data);
  for (int phase = 1; phase < 10; phase++) begin
    strobe_plan[next_p0+10+phase] = 3'b000;
    wait_crossings(3);
  end
  strobe_hold = 1;
  wait_crossings(1);
  strobe_hold = 0;
  wait_crossings(6);
  // a restarting strobe with bcr, with and without a timing resync
  resync_in_phase(0, 1);
  wait_crossings(8);
  resync_in_phase(4, 1);
  wait_crossings(8);
  resync_in_phase(7, 0);
  wait_crossings(8);
  bcr_plan[next_index+2] = 1;
  wait_crossings(8);
  reg_read(TIMING_ERRORS, data);
  write_okay(TIMING_ERRORS, 0);
  require('{"bcr_move", "bcr_move_after_restart", "missing_strobe", "strobe_phase1", "strobe_phase9"
          });
endtask

// a capture of three crossings across a resync in phases 6 to 9 of its second crossing
task automatic test_spy_resync();
  bring_up();
  for (int phase = skip_phase == 6 ? 7 : 6; phase <= 9; phase++) begin
    int start = (model.last_bunch + 6) % BUNCHES;
    int first;
    for (int c = 0; c < 48; c += 7) add_pulse(next_index + 3, c, 400);
    write_okay(SPY_START, start);
    write_okay(SPY_CROSSINGS, 3);
    write_okay(SPY_CTRL, 1);
    // the resync is commanded from the record of k - 1, so its strobe comes in k + 1
    while (model.last_bunch != (start + BUNCHES - 1) % BUNCHES) @(posedge clk);
    resync_in_phase(phase);
    first = model.spy_first;
    wait_record(first + 1);
    // in phase 6 the ended crossing has no record, in 7 to 9 it is shortened
    if (phase >= 7)
      expect_true(model.xing[first+1].bad_shortened, $sformatf(
                  "resync in phase %0d did not shorten crossing k + 1", phase));
    while (!model.spy_done) @(posedge clk);
    wait_cycles(3);
    read_spy(3);
    read_registers();
    wait_crossings(6);
  end
  require('{"spy_done", "slot_dropped", "resync_shortens"});
  if (skip_phase != 6) require('{"resync_drops_closed"});
endtask

task automatic test_spy_reset();
  bit [31:0] data;
  bring_up();
  for (int c = 0; c < 48; c += 5) add_pulse(next_index + 4, c, 333);
  write_okay(SPY_START, (model.last_bunch + 6) % BUNCHES);
  write_okay(SPY_CROSSINGS, 25);
  write_okay(SPY_CTRL, 1);
  while (!model.spy_done) @(posedge clk);
  wait_cycles(3);
  read_spy(25);
  reset_block(3);
  for (int i = 0; i < 4; i++) begin
    reg_read(SPY_FRAME + 16'(8 * i), data);
    reg_read(SPY_FRAME + 16'(8 * i + 4), data);
    reg_read(SPY_SAMPLE + 16'(8 * i), data);
    reg_read(SPY_SAMPLE + 16'(8 * i + 4), data);
  end
  read_spy(25);
  wait_crossings(8);
  require('{"spy_done"});
endtask

task automatic test_spy();
  bit [ 1:0] resp;
  bit [31:0] data;
  bring_up();
  noise = 3;
  for (int trial = 0; trial < 4; trial++) begin
    int length = trial == 0 ? 1 : (trial == 3 ? 25 : 3 + 5 * trial);
    for (int c = 0; c < 48; c += 3) add_pulse(next_index + 4 + trial, c, 150 + 11 * c);
    if (trial == 2) fault_kind[next_index+5] = FAULT_MISSING;
    write_okay(SPY_START, (model.last_bunch + 6) % BUNCHES);
    write_okay(SPY_CROSSINGS, length);
    write_okay(SPY_CTRL, 1);
    reg_write(SPY_CTRL, 1, resp);
    reg_write(SPY_START, 7, resp);
    reg_write(SPY_CROSSINGS, 2, resp);
    reg_write(SPY_CTRL, 3, resp);
    while (model.spy_state != SPY_RUNNING) @(posedge clk);
    reg_read(SPY_FRAME, data);
    reg_write(SPY_SAMPLE, 1, resp);
    reg_read(SPY_STATUS, data);
    if (trial == 1) begin
      // stop early in a crossing after the first, away from the cycle its first word is stored
      while (model.xing.size() < model.spy_first + 3 || model.phase != 2) @(posedge clk);
      write_okay(SPY_CTRL, 2);
    end
    while (!model.spy_done) @(posedge clk);
    wait_cycles(2);
    reg_read(SPY_STATUS, data);
    read_spy(length);
  end
  // stop while armed
  write_okay(SPY_START, (model.last_bunch + 20) % BUNCHES);
  write_okay(SPY_CTRL, 1);
  wait_crossings(2);
  write_okay(SPY_CTRL, 2);
  write_okay(SPY_CTRL, 2);
  write_okay(SPY_CTRL, 0);
  read_registers();
  require('{"spy_done", "spy_stop_armed", "spy_stop_running", "spy_read_refused", "spy_arm_refused"
          });
endtask

task automatic load_pattern(int crossings, int seed_amp);
  for (int i = 0; i < 8 * crossings; i++) begin
    bit [63:0] word = 0;
    for (int j = 0; j < 6; j++) begin
      int value = 32 + (i / 8 == 2 && j == 1 ? seed_amp : 0) + (i / 8 == 3 && j == 1 ? seed_amp / 2 : 0);
      word[10*j+:10] = 10'(value);
    end
    word[63:60] = 4'(i);
    write_okay(PLAY_BUF + 16'(8 * i), word[31:0]);
    write_okay(PLAY_BUF + 16'(8 * i + 4), word[63:32]);
  end
endtask

task automatic test_playback();
  bit [ 1:0] resp;
  bit [31:0] data;
  bring_up();
  for (int c = 0; c < 48; c += 4) add_pulse(next_index + 3, c, 280);
  reg_read(PLAY_BUF, data);
  write_okay(PLAY_LENGTH, 6);
  load_pattern(6, 700);
  reg_read(PLAY_BUF + 16'h18, data);
  reg_read(PLAY_BUF + 16'h1C, data);
  reg_write(PLAY_LENGTH, 0, resp);
  reg_write(PLAY_LENGTH, 26, resp);
  // low half held until the high half comes
  write_okay(PLAY_BUF + 16'h40, 32'h1234_5678);
  reg_read(PLAY_BUF + 16'h40, data);
  write_okay(PLAY_BUF + 16'h44, 32'h0000_0001);
  reg_read(PLAY_BUF + 16'h40, data);
  write_okay(PLAY_BUF + 16'h40, 32'h0000_0020);
  write_okay(PLAY_BUF + 16'h44, 32'h0000_0000);
  // on for a while with a capture of played slots, then off
  write_okay(SPY_START, (model.last_bunch + 6) % BUNCHES);
  write_okay(SPY_CROSSINGS, 10);
  write_okay(SPY_CTRL, 1);
  write_okay(PLAY_CTRL, 32'h3);
  wait_crossings(4);
  reg_read(PLAY_STATUS, data);
  reg_write(PLAY_LENGTH, 3, resp);
  reg_write(PLAY_BUF, 5, resp);
  reg_read(PLAY_BUF + 16'h8, data);
  wait_crossings(16);
  write_okay(PLAY_CTRL, 0);
  reg_read(PLAY_BUF, data);
  wait_crossings(4);
  read_spy(10);
  // on and off again at once, then a short pattern
  write_okay(PLAY_CTRL, 1);
  write_okay(PLAY_CTRL, 0);
  wait_crossings(6);
  write_okay(PLAY_LENGTH, 1);
  write_okay(PLAY_CTRL, 1);
  wait_crossings(10);
  write_okay(PLAY_CTRL, 0);
  wait_crossings(8);
  require('{"play_switch_on", "play_switch_off", "play_buf_refused", "spy_done"});
endtask

task automatic test_reset();
  bit [31:0] data;
  bit [ 1:0] resp;
  bring_up();
  noise = 2;
  for (int round = 0; round < 3; round++) begin
    for (int c = 0; c < 48; c += 2) add_pulse(next_index + 3, c, 250 + 3 * c);
    write_okay(SCRATCH, 32'hA5A5_0000 | round);
    write_okay(channel_reg(3, COEF), 32'h0123_4567);
    write_okay(PLAY_LENGTH, 4);
    write_okay(SPY_START, (model.last_bunch + 6) % BUNCHES);
    write_okay(SPY_CROSSINGS, 20);
    write_okay(SPY_CTRL, 1);
    write_okay(COMMIT_TARGET, (model.last_bunch + 40) % BUNCHES);
    write_okay(COMMIT_CTRL, 1);
    // reset in the middle of a frame
    while (!(m_link_valid && model.out_valid && cycle - model.out_start == 3 + round))
    @(posedge clk);
    rst_n <= 0;
    wait_cycles(2 + round);
    // an access presented in the first cycle after reset
    rst_n <= 1;
    if (round == 1) reg_write(channel_reg(0, PEDESTAL), 77, resp);
    else reg_read(round == 0 ? ID : channel_reg(3, COEF), data);
    read_registers();
    reg_read(channel_reg(3, SAT), data);
    reg_read(SPY_FRAME, data);
    wait_crossings(12);
  end
  require('{"peak"});
endtask

// rst_n sampled low at the one edge that ends cycle `at`, and an access presented in the first
// cycle after it
task automatic reset_one_cycle(longint at, int access);
  bit [31:0] data;
  bit [1:0] resp;
  int channel = test_rng.range(0, 47);
  while (cycle < at - 1) @(negedge clk);
  @(posedge clk);
  rst_n <= 0;
  // slot cycle of the reset cycle in the model's own timing
  if (model.phase_set) begin
    int sp = model.active.sample_phase;
    int slot = (model.phase + 10 - sp) % 10;
    model.hit($sformatf("reset_sp%0d_slot%0d", sp, slot));
    $display("reset in cycle %0d, SAMPLE_PHASE %0d slot cycle %0d, frame marked %0b", at, sp, slot,
             dut.frame_marked);
  end else model.hit("reset_before_phase");
  @(posedge clk);
  rst_n <= 1;
  // the source sends the crossings not yet planned at the reset value of SAMPLE_PHASE
  source_sp = 0;
  sp_switch_index = -1;
  case (access % 4)
    0: reg_read(SAMPLE_PHASE, data);
    1: reg_write(channel_reg(channel, PEDESTAL), 32'(test_rng.range(0, 3000)), resp);
    2: reg_read(channel_reg(channel, COEF), data);
    default: reg_write(SCRATCH, 32'(test_rng.next()), resp);
  endcase
endtask

// tables of a few channels and SAMPLE_PHASE, committed together
task automatic configure(int sp);
  for (int k = 0; k < 3; k++) begin
    int c = test_rng.range(0, 47);
    write_okay(channel_reg(c, PEDESTAL), 32'(test_rng.range(0, 3000)));
    write_okay(channel_reg(c, CALIB), 32'(test_rng.range(40, 100)) | (test_rng.range(0, 8) << 16));
  end
  set_sample_phase(sp);
endtask

function automatic void pulses_ahead();
  for (int c = 0; c < 48; c++) begin
    if (test_rng.chance(250))
      add_pulse(next_index + test_rng.range(1, 4), c, test_rng.range(40, 1100));
  end
endfunction

// one-cycle resets in traffic: on every slot cycle at each listed SAMPLE_PHASE, then at random
// points, the block configured again after each
task automatic test_reset_slots();
  string phases;
  int resets;
  int access = 0;
  if (!$value$plusargs("phases=%s", phases)) phases = "0369";
  if (!$value$plusargs("random_resets=%d", resets)) resets = 20;
  bring_up();
  noise = 2;
  for (int p = 0; p < phases.len(); p++) begin
    int sp = phases[p] - "0";
    for (int slot = 0; slot < 10; slot++) begin
      longint at;
      configure(sp);
      pulses_ahead();
      // a bad crossing in every other round, so that some resets meet a marked frame
      if (slot % 2) fault_kind[next_index+1] = test_rng.range(1, 6);
      wait_crossings(4);
      pulses_ahead();
      at = source_p0[next_index-1] + sp + slot;
      while (at < cycle + 3) at += 10;
      reset_one_cycle(at, access);
      access = access + 1;
      require('{$sformatf("reset_sp%0d_slot%0d", sp, slot)});
    end
  end
  for (int r = 0; r < resets; r++) begin
    configure(test_rng.range(0, 9));
    pulses_ahead();
    if (test_rng.chance(250)) begin
      write_okay(PLAY_LENGTH, test_rng.range(1, 4));
      load_pattern(4, test_rng.range(100, 900));
      write_okay(PLAY_CTRL, 1);
      wait_crossings(test_rng.range(1, 5));
    end
    if (test_rng.chance(250)) begin
      write_okay(SPY_START, (model.last_bunch + test_rng.range(3, 6)) % BUNCHES);
      write_okay(SPY_CROSSINGS, test_rng.range(1, 25));
      write_okay(SPY_CTRL, 1);
    end
    if (test_rng.chance(300)) commit_ahead(test_rng.range(6, 12));
    if (test_rng.chance(500)) fault_kind[next_index+1] = test_rng.range(1, 6);
    wait_cycles(test_rng.range(0, 90));
    reset_one_cycle(cycle + 2, access);
    access = access + 1;
  end
  configure(test_rng.range(0, 9));
  pulses_ahead();
  require('{"peak"});
endtask

// every field of every channel at its extremes, and all-ones and sign-extended words to every
// register
task automatic test_table_rows();
  bit [1:0] resp;
  bit [31:0] data;
  bit [31:0] patterns[$] = '{
      32'hFFFF_FFFF,
      32'h8000_0000,
      32'hFFFF_F000,
      32'h0000_0000,
      32'h0007_FFFF,
      32'h0004_0000,
      32'h03FF_0FFF
  };
  bit [15:0] addresses[$] = '{
      ID,
      VERSION,
      CONTROL,
      STATUS,
      BUNCH,
      TIMING_ERRORS,
      COMMIT_TARGET,
      COMMIT_CTRL,
      COMMIT_STATUS,
      ERROR_STATUS,
      BAD_CROSSINGS,
      MARKED_FRAMES,
      DROPPED_FRAMES,
      SAMPLE_PHASE,
      16'h0038,
      SCRATCH,
      16'h0040,
      PLAY_CTRL,
      PLAY_STATUS,
      PLAY_LENGTH,
      16'h010C,
      SPY_CTRL,
      SPY_START,
      SPY_CROSSINGS,
      SPY_STATUS,
      16'h0120,
      16'h1014,
      16'h1600,
      16'h2640,
      16'h3640,
      16'h47D0,
      16'hFFFC
  };
  bring_up();
  foreach (patterns[p]) begin
    foreach (addresses[a]) begin
      // continue inside a timed loop is avoided, because Verilator did not skip with it here
      if (addresses[a] != CONTROL && addresses[a] != COMMIT_CTRL) begin
        reg_write(addresses[a], patterns[p], resp);
        reg_read(addresses[a], data);
      end
    end
  end
  write_okay(SPY_CTRL, 2);
  write_okay(PLAY_CTRL, 0);
  wait_crossings(6);
  write_okay(SAMPLE_PHASE, 0);
  // extremes of every field, each read back, then committed and used
  for (int round = 0; round < 3; round++) begin
    for (int c = 0; c < 48; c++) begin
      bit [31:0] coef = round == 0 ? 32'h1F7DF7DF : (round == 1 ? 32'h20820820 : 32'hFFFF_FFFF);
      write_okay(channel_reg(c, COEF), coef);
      write_okay(channel_reg(c, PEDESTAL),
                 round == 0 ? 32'h0003_FFFF : (round == 1 ? 32'h0004_0000 : 32'hFFFF_F000));
      write_okay(channel_reg(c, CALIB),
                 round == 0 ? 32'h03FF_0FFF : (round == 1 ? 32'h0000_0001 : 32'hFFFF_FFFF));
      write_okay(channel_reg(c, SAT),
                 round == 0 ? 32'h03FF_03FF : (round == 1 ? 32'h0 : 32'hFFFF_FFFF));
      write_okay(channel_reg(c, CHANNEL_ENABLE), round == 1 ? 32'hFFFF_FFFE : 32'hFFFF_FFFF);
      reg_read(channel_reg(c, COEF), data);
      reg_read(channel_reg(c, PEDESTAL), data);
      reg_read(channel_reg(c, CALIB), data);
      reg_read(channel_reg(c, SAT), data);
      reg_read(channel_reg(c, CHANNEL_ENABLE), data);
    end
    commit_ahead(4);
    reg_write(channel_reg(5, COEF), 0, resp);
    reg_write(SAMPLE_PHASE, 1, resp);
    reg_write(COMMIT_TARGET, 1, resp);
    reg_write(COMMIT_CTRL, 1, resp);
    reg_write(COMMIT_CTRL, 3, resp);
    reg_read(COMMIT_STATUS, data);
    for (int c = 0; c < 48; c += 2) add_pulse(next_index + 6, c, 100 + 20 * c);
    wait_commit();
    wait_crossings(10);
  end
  // commit requests refused: too near, out of range
  write_okay(COMMIT_TARGET, (model.last_bunch + 1) % BUNCHES);
  reg_write(COMMIT_CTRL, 1, resp);
  write_okay(COMMIT_TARGET, 4000);
  reg_write(COMMIT_CTRL, 1, resp);
  write_okay(COMMIT_CTRL, 2);
  write_okay(COMMIT_CTRL, 0);
  // a cancel around the record of the target, in cycles P0(T) + 5 and P0(T) + 6 among others
  for (int trial = 0; trial < 12; trial++) begin
    write_okay(channel_reg(trial, COEF), 32'(test_rng.next()));
    commit_ahead(3);
    while (model.xing.size() < last_commit_local) @(posedge clk);
    wait_cycles(test_rng.range(0, 8));
    reg_write(COMMIT_CTRL, 2, resp);
    wait_commit();
    wait_crossings(5);
  end
  require('{"shadow_write_refused", "arm_refused_pending", "arm_refused_near", "arm_refused_range",
          "commit_done", "cancel", "cancel_refused"});
endtask

// random traffic with faults, commits, resyncs, strays, bcr, playback and captures
task automatic test_random();
  int crossings;
  bit [1:0] resp;
  bit [31:0] data;
  if (!$value$plusargs("crossings=%d", crossings)) crossings = 600;
  bring_up(test_rng.range(0, 9));
  noise = 4;
  pedestal_level = 30 + test_rng.range(0, 4);
  while (model.xing.size() < crossings) begin
    int choice = test_rng.range(0, 99);
    int at = next_index + 3;
    for (int c = 0; c < 48; c++) begin
      if (test_rng.chance(120)) add_pulse(at + test_rng.range(0, 6), c, test_rng.range(20, 1100));
    end
    if (choice < 8) begin
      fault_kind[at+test_rng.range(0, 4)] = test_rng.range(1, 6);
      fault_word[at] = test_rng.range(0, 7);
    end else if (choice < 12) begin
      for (int k = 0; k < 3; k++) begin
        int c = test_rng.range(0, 47);
        write_okay(channel_reg(c, COEF), 32'(test_rng.next()));
        write_okay(channel_reg(c, PEDESTAL), 32'(test_rng.range(0, 6000)));
        write_okay(channel_reg(c, CALIB), 32'(test_rng.range(20, 120)) | (test_rng.range(0, 20
                   ) << 16));
        write_okay(channel_reg(c, SAT), (test_rng.range(100, 800) << 16) | test_rng.range(0, 200));
        write_okay(channel_reg(c, CHANNEL_ENABLE), test_rng.chance(900));
      end
      commit_ahead(test_rng.range(4, 12));
      wait_commit();
    end else if (choice < 14) begin
      set_sample_phase(test_rng.range(0, 9), test_rng.chance(500));
    end else if (choice < 17) begin
      resync_in_phase(test_rng.range(0, 9), test_rng.chance(300));
    end else if (choice < 19) begin
      strobe_plan[next_p0+10+test_rng.range(1, 9)] = 3'(test_rng.next());
    end else if (choice < 21) begin
      bcr_plan[next_index+2] = 1;
    end else if (choice < 23) begin
      write_okay(SPY_START, (model.last_bunch + test_rng.range(3, 8)) % BUNCHES);
      write_okay(SPY_CROSSINGS, test_rng.range(1, 25));
      reg_write(SPY_CTRL, 1, resp);
    end else if (choice < 25) begin
      read_spy(2);
    end else if (choice < 30) begin
      read_registers();
    end else if (choice < 32) begin
      reg_write(16'(test_rng.range(0, 7) * 4 + 16'h24), 32'(test_rng.next()), resp);
    end
    wait_crossings(test_rng.range(1, 6));
  end
  require('{"peak", "bad_missing", "commit_done"});
endtask

task automatic run_test(string name);
  if (!$value$plusargs("skip_phase=%d", skip_phase)) skip_phase = -1;
  case (name)
    "model_check": test_model_check();
    "flat_top": test_flat_top();
    "bad_window": test_bad_window();
    "bad_sat_edge": test_bad_sat_edge();
    "sat_runs": test_sat_runs();
    "calib_extremes": test_calib_extremes();
    "commit_fields": test_commit_fields();
    "commit_phase": test_commit_phase();
    "sample_faults": test_sample_faults();
    "masked": test_masked();
    "resync_phase": test_resync_phase();
    "timing_bcr": test_timing_bcr();
    "spy_resync": test_spy_resync();
    "spy_reset": test_spy_reset();
    "spy": test_spy();
    "playback": test_playback();
    "reset": test_reset();
    "reset_slots": test_reset_slots();
    "table_rows": test_table_rows();
    "random": test_random();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
