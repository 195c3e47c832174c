class bcp_coverage;
  int unsigned set_index;
  bit tau_mode;
  int unsigned eta_bin;
  int unsigned direction;
  bit key_tie, sat_core, sat_ring, overflow;
  int unsigned objects;
  int unsigned samples;
  int unsigned play_event;

  covergroup cg_sets;
    cp_em_set: coverpoint set_index iff (!tau_mode) {bins set[] = {[0 : 15]};}
    cp_tau_set: coverpoint set_index iff (tau_mode) {bins set[] = {[8 : 15]};}
  endgroup

  covergroup cg_bins;
    cp_bin: coverpoint eta_bin {bins bin[] = {[0 : 24]};}
  endgroup

  covergroup cg_ties;
    cp_direction: coverpoint direction {bins direction[] = {[0 : 7]};}
  endgroup

  covergroup cg_crossing;
    cp_key_tie: coverpoint key_tie;
    cp_sat_core: coverpoint sat_core;
    cp_sat_ring: coverpoint sat_ring;
    cp_overflow: coverpoint overflow;
    cp_objects: coverpoint objects {bins none = {0}; bins some = {[1 : 8]}; bins more = {[9 : 32]};}
  endgroup

  // shape tests of local maxima, sampled once per case reached in a crossing
  int unsigned shape_set;
  int unsigned shape_code;
  int unsigned shape_side;
  int unsigned shape_enables;
  int unsigned code_range;
  int unsigned peak_rule;
  int unsigned strip_sat_case;

  covergroup cg_shape_thresholds;
    cp_set: coverpoint shape_set {bins set[] = {[0 : 15]};}
    cp_code: coverpoint shape_code {
      bins concentration = {0}; bins width = {1}; bins hadronic_fraction = {2};
    }
    cp_side: coverpoint shape_side {bins below = {0}; bins at = {1}; bins above = {2};}
    x_set_code_side: cross cp_set, cp_code, cp_side;
  endgroup

  covergroup cg_shape_enables;
    cp_set: coverpoint shape_set {bins set[] = {[0 : 15]};}
    cp_enables: coverpoint shape_enables {bins enables[] = {[0 : 7]};}
  endgroup

  // concentration is at least 32 while E8 is above 0, because the peak alone is an eighth of E8
  covergroup cg_shape_codes;
    cp_range: coverpoint code_range {
      bins concentration_low = {1};
      bins concentration_high = {2};
      bins concentration_full = {3};
      bins width_zero = {4};
      bins width_low = {5};
      bins width_high = {6};
      bins width_full = {7};
      bins fraction_zero = {8};
      bins fraction_low = {9};
      bins fraction_high = {10};
      bins fraction_full = {11};
    }
  endgroup

  covergroup cg_shape_peak;
    cp_rule: coverpoint peak_rule {
      bins largest = {1}; bins neighbors = {2}; bins centroid = {3}; bins lower_k = {4};
    }
  endgroup

  covergroup cg_strip_sat;
    cp_case: coverpoint strip_sat_case {bins hit = {0}; bins passes_failing_shape = {1};}
  endgroup

  // restarts and busy effects, sampled once per case reached
  int unsigned resync_word;
  int unsigned bcr_case;
  int unsigned busy_case;
  int unsigned strobe_case;

  covergroup cg_link_resync;
    cp_word: coverpoint resync_word {bins word[] = {[0 : 9]};}
  endgroup

  covergroup cg_bcr;
    cp_case: coverpoint bcr_case {
      bins first_crossing = {0};
      bins after_timing_resync = {1};
      bins from_low_half = {2};
      bins from_high_half = {3};
      bins in_a_row = {4};
      bins shortest_delay = {5};
    }
  endgroup

  covergroup cg_busy;
    cp_case: coverpoint busy_case {
      bins busy_events_write = {0};
      bins arm = {1};
      bins cancel = {2};
      bins target = {3};
      bins arm_refused_short = {4};
      bins arm_accepted_near = {5};
    }
  endgroup

  covergroup cg_timing_resync;
    cp_strobe: coverpoint strobe_case {bins in_handshake = {0}; bins after_handshake = {1};}
  endgroup

  covergroup cg_play;
    cp_play: coverpoint play_event {
      bins switch_on = {PLAY_COVER_SWITCH_ON};
      bins switch_off = {PLAY_COVER_SWITCH_OFF};
      bins drop = {PLAY_COVER_DROP};
      bins drop_resync = {PLAY_COVER_DROP_RESYNC};
      bins raw_frame = {PLAY_COVER_RAW_FRAME};
      bins refused = {PLAY_COVER_REFUSED};
      bins spy_stop_armed = {PLAY_COVER_SPY_STOP_ARMED};
      bins spy_stop_running = {PLAY_COVER_SPY_STOP_RUNNING};
      bins spy_complete = {PLAY_COVER_SPY_COMPLETE};
      bins spy_skipped_start = {PLAY_COVER_SPY_SKIPPED_START};
      bins strip_played = {PLAY_COVER_STRIP_PLAYED};
      bins strip_raw = {PLAY_COVER_STRIP_RAW};
      bins strip_switch_off = {PLAY_COVER_STRIP_SWITCH_OFF};
      bins spy_strips = {PLAY_COVER_SPY_STRIPS};
    }
  endgroup

  // jet frames, sampled once per compared frame
  int unsigned jet_set;
  bit jet_size;
  int unsigned jet_bin;
  int ex_sign, ey_sign;
  bit jet_overflow;

  covergroup cg_jet_sets;
    cp_set: coverpoint jet_set {bins set[] = {[0 : 7]};}
    cp_size: coverpoint jet_size;
    x_set_size: cross cp_set, cp_size;
  endgroup

  covergroup cg_jet_bins;
    cp_bin: coverpoint jet_bin {bins bin[] = {[0 : 24]};}
  endgroup

  covergroup cg_energy;
    cp_ex: coverpoint ex_sign {bins negative = {-1}; bins zero = {0}; bins positive = {1};}
    cp_ey: coverpoint ey_sign {bins negative = {-1}; bins zero = {0}; bins positive = {1};}
    cp_overflow: coverpoint jet_overflow;
  endgroup

  // readout events and their strip slices, sampled once per compared event and slice
  int unsigned ro_strip_slices;
  bit ro_truncated;
  int unsigned ro_strip_truncation;
  bit strip_slice_empty;
  int unsigned strip_slice_groups;

  covergroup cg_ro_strip_events;
    cp_strip_slices: coverpoint ro_strip_slices {bins count[] = {[0 : 5]};}
    cp_truncation: coverpoint ro_strip_truncation iff (ro_truncated) {
      bins without_strip_slices = {0};
      bins with_strip_slices = {1};
      bins short_by_strip_slices = {2};
    }
  endgroup

  // at most 153 groups are enabled, one for each strip position
  covergroup cg_ro_strip_slices;
    cp_empty: coverpoint strip_slice_empty {bins written = {0}; bins empty = {1};}
    cp_groups: coverpoint strip_slice_groups iff (!strip_slice_empty) {
      bins none = {0}; bins partial = {[1 : 152]}; bins all = {153};
    }
  endgroup

  // pile-up estimates and subtraction cases, sampled once per case reached in a compared crossing
  int unsigned pu_layer;
  int unsigned pu_range;
  int unsigned pu_live;
  int unsigned pu_case;
  int unsigned pu_estimates_seen[2][5], pu_live_seen[17], pu_cases_seen[2][3];

  covergroup cg_pileup_estimate;
    cp_layer: coverpoint pu_layer {bins em = {0}; bins hadronic = {1};}
    cp_estimate: coverpoint pu_range {
      bins zero = {0}; bins low = {1}; bins middle = {2}; bins high = {3}; bins full = {4};
    }
    x_layer_estimate: cross cp_layer, cp_estimate;
  endgroup

  covergroup cg_pileup_live;
    cp_live: coverpoint pu_live {bins count[] = {[0 : 16]};}
  endgroup

  // clamped: a live core tower above CEIL in a ring whose SCALE is above 0
  covergroup cg_pileup_cases;
    cp_layer: coverpoint pu_layer {bins em = {0}; bins hadronic = {1};}
    cp_case: coverpoint pu_case {
      bins clamped = {0}; bins floored_at_zero = {1}; bins saturated_kept = {2};
    }
    x_layer_case: cross cp_layer, cp_case;
  endgroup

  function new();
    cg_pileup_estimate = new();
    cg_pileup_live = new();
    cg_pileup_cases = new();
    cg_ro_strip_events = new();
    cg_ro_strip_slices = new();
    cg_jet_sets = new();
    cg_jet_bins = new();
    cg_energy = new();
    cg_link_resync = new();
    cg_bcr = new();
    cg_busy = new();
    cg_timing_resync = new();
    cg_play = new();
    cg_sets = new();
    cg_bins = new();
    cg_ties = new();
    cg_crossing = new();
    cg_shape_thresholds = new();
    cg_shape_enables = new();
    cg_shape_codes = new();
    cg_shape_peak = new();
    cg_strip_sat = new();
  endfunction

  function void sample (bcp_rt_info info);
    samples++;
    for (int k = 0; k < 16; k++) begin
      set_index = k;
      if (info.hit_em[k]) begin
        tau_mode = 0;
        cg_sets.sample();
      end
      if (info.hit_tau[k]) begin
        tau_mode = 1;
        cg_sets.sample();
      end
    end
    for (int b = 0; b < 25; b++)
    if (info.bin_used[b]) begin
      eta_bin = b;
      cg_bins.sample();
    end
    for (int d = 0; d < 8; d++)
    if (info.tie_direction[d]) begin
      direction = d;
      cg_ties.sample();
    end
    key_tie  = info.key_tie;
    sat_core = info.sat_core;
    sat_ring = info.sat_ring;
    overflow = info.overflow;
    objects  = info.objects;
    cg_crossing.sample();
    sample_shape(info);
  endfunction

  function void sample_shape(bcp_rt_info info);
    for (int k = 0; k < 16; k++) begin
      shape_set = k;
      for (int c = 0; c < 3; c++)
      for (int side = 0; side < 3; side++)
      if (info.shape_seen[k][c][side]) begin
        shape_code = c;
        shape_side = side;
        cg_shape_thresholds.sample();
      end
      for (int v = 0; v < 8; v++)
      if (info.enables_seen[k][v]) begin
        shape_enables = v;
        cg_shape_enables.sample();
      end
    end
    for (int c = 0; c < 3; c++)
    for (int r = 0; r < 4; r++)
    if (info.code_range[c][r] > 0) begin
      code_range = 4 * c + r;
      cg_shape_codes.sample();
    end
    for (int rule = 1; rule <= 4; rule++)
    if (info.tie_rule[rule-1]) begin
      peak_rule = rule;
      cg_shape_peak.sample();
    end
    if (info.strip_sat_hit) begin
      strip_sat_case = 0;
      cg_strip_sat.sample();
    end
    if (info.strip_sat_shape_fail) begin
      strip_sat_case = 1;
      cg_strip_sat.sample();
    end
  endfunction

  function void sample_restarts(int unsigned words[10], int unsigned bcr_counts[6],
                                int unsigned busy_counts[6], int unsigned strobe_counts[2]);
    for (int i = 0; i < 10; i++)
    if (words[i] > 0) begin
      resync_word = i;
      cg_link_resync.sample();
    end
    for (int i = 0; i < 6; i++)
    if (bcr_counts[i] > 0) begin
      bcr_case = i;
      cg_bcr.sample();
    end
    for (int i = 0; i < 6; i++)
    if (busy_counts[i] > 0) begin
      busy_case = i;
      cg_busy.sample();
    end
    for (int i = 0; i < 2; i++)
    if (strobe_counts[i] > 0) begin
      strobe_case = i;
      cg_timing_resync.sample();
    end
  endfunction

  // S of 0, 1 to 15, 16 to 255, 256 to 1022 and 1023
  static function int unsigned estimate_range(int unsigned estimate);
    return estimate == 0 ? 0 : estimate < 16 ? 1 : estimate < 256 ? 2 : estimate < 1023 ? 3 : 4;
  endfunction

  function void sample_pileup(bcp_pu_info info);
    bit range_seen[2][5];
    bit live_seen[17];
    foreach (info.estimate[l, c]) begin
      range_seen[l][estimate_range(info.estimate[l][c])] = 1;
      live_seen[info.live_count[l][c]] = 1;
    end
    foreach (range_seen[l, r])
    if (range_seen[l][r]) begin
      pu_layer = l;
      pu_range = r;
      pu_estimates_seen[l][r]++;
      cg_pileup_estimate.sample();
    end
    foreach (live_seen[n])
    if (live_seen[n]) begin
      pu_live = n;
      pu_live_seen[n]++;
      cg_pileup_live.sample();
    end
    for (int l = 0; l < 2; l++) begin
      bit cases[3] = '{info.clamped[l], info.floored[l], info.saturated_kept[l]};
      pu_layer = l;
      foreach (cases[k])
      if (cases[k]) begin
        pu_case = k;
        pu_cases_seen[l][k]++;
        cg_pileup_cases.sample();
      end
    end
  endfunction

  // crossings that reached each pile-up bin, in the order of the covergroups
  function void pileup_report();
    string line = "pile-up crossings by n 0 to 16:";
    foreach (pu_live_seen[n]) line = $sformatf("%s %0d", line, pu_live_seen[n]);
    for (int l = 0; l < 2; l++)
      $display("pile-up crossings of layer %0d by S 0, 1..15, 16..255, 256..1022, 1023: %0d %0d %0d %0d %0d; clamped %0d, floored at 0 %0d, 1023 kept %0d",
               l, pu_estimates_seen[l][0], pu_estimates_seen[l][1], pu_estimates_seen[l][2],
               pu_estimates_seen[l][3], pu_estimates_seen[l][4], pu_cases_seen[l][0],
               pu_cases_seen[l][1], pu_cases_seen[l][2]);
    $display("%s", line);
  endfunction

  function void sample_jet(bcp_jet_info info);
    for (int j = 0; j < 8; j++)
    for (int size = 0; size < 2; size++)
    if (info.size_hit[j][size]) begin
      jet_set  = j;
      jet_size = size;
      cg_jet_sets.sample();
    end
    for (int b = 0; b < 25; b++)
    if (info.bin_hit[b]) begin
      jet_bin = b;
      cg_jet_bins.sample();
    end
    ex_sign = info.ex_sign;
    ey_sign = info.ey_sign;
    jet_overflow = info.overflow;
    cg_energy.sample();
  endfunction

  function void sample_ro_event(int unsigned strip_slices, bit truncated, int unsigned truncation);
    ro_strip_slices = strip_slices;
    ro_truncated = truncated;
    ro_strip_truncation = truncation;
    cg_ro_strip_events.sample();
  endfunction

  function void sample_ro_strip_slice(bit empty, int unsigned groups);
    strip_slice_empty = empty;
    strip_slice_groups = groups;
    cg_ro_strip_slices.sample();
  endfunction

  function void sample_play(int unsigned kind);
    play_event = kind;
    cg_play.sample();
  endfunction
endclass
