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
    }
  endgroup

  function new();
    cg_play = new();
    cg_sets = new();
    cg_bins = new();
    cg_ties = new();
    cg_crossing = new();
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
  endfunction

  function void sample_play(int unsigned kind);
    play_event = kind;
    cg_play.sample();
  endfunction
endclass
