typedef class bcp_side_model;

typedef enum int {
  SIDE_LISTS_EMPTY,
  SIDE_LISTS_RANDOM,
  SIDE_LISTS_TIES,
  SIDE_LISTS_MIRROR
} bcp_side_lists_e;

// late and early frames are offsets of one frame, in cycles
typedef enum int {
  SIDE_FAULT_NONE,
  SIDE_FAULT_CRC,
  SIDE_FAULT_WRONG_BUNCH,
  SIDE_FAULT_SOF_MISPLACED,
  SIDE_FAULT_SOF_MISSING,
  SIDE_FAULT_STOP,
  SIDE_FAULT_LATE,
  SIDE_FAULT_EARLY
} bcp_side_fault_e;

class bcp_side_frame_src;
  int unsigned bunch;
  longint unsigned p0_cycle;
  bcp_word_t words[10];
  bit filled;
  bit corrupt_crc;
  int crc_bit;
endclass

class bcp_side_word;
  bcp_side_frame_src frame;
  int index;
  bit sof;
  longint unsigned earliest;
endclass

// side frames of upstream chips, one per crossing and input, as sorted lists of side objects
class bcp_side_driver;
  virtual bcp_dut_if vif;
  bcp_rng rng;
  bcp_side_model model;
  bcp_side_word queue[2][$];
  bit active[2];
  int skew[2];
  int skew_cap[2];
  int gap_per_mille[2];
  int stopped[2];
  bcp_side_fault_e fault[2];
  int fault_value[2];
  bcp_side_lists_e mode[2];
  bit switch_due[2];
  int unsigned switch_bunch[2];
  int switch_base[2], switch_cap[2], switch_gaps[2];
  bit [1:0] mirror_mark[2];
  int unsigned frames_sent;
  bit trace;

  // list contents
  int max_objects = 8;
  int key_max = 4095;
  bit [7:0] chip_ids[2][$];
  int tau_per_mille = 300;
  int unsorted_per_mille = 0;
  int hole_per_mille = 0;
  int flag_per_mille = 100;
  // ties: keys and groups from a few values, so that the later rules decide
  int tie_keys[$] = '{100, 100, 50};

  function new(virtual bcp_dut_if vif, int unsigned seed);
    this.vif = vif;
    rng = new({32'h5349_4445, seed});
    for (int k = 0; k < 2; k++) begin
      active[k] = 0;
      skew[k] = 0;
      skew_cap[k] = 0;
      gap_per_mille[k] = 0;
      stopped[k] = 0;
      fault[k] = SIDE_FAULT_NONE;
      mode[k] = SIDE_LISTS_RANDOM;
      chip_ids[k] = '{8'd1};
      switch_due[k] = 0;
      mirror_mark[k] = 0;
    end
  endfunction

  function void set_active(bit [1:0] inputs);
    foreach (active[k]) active[k] = inputs[k];
  endfunction

  // word 0 of crossing m leaves in cycle P0(m) + base, a gap is taken only up to P0(m) + cap
  function void set_skew(int k, int base, int cap = -1, int gaps = 0);
    if (base < skew[k])
      foreach (queue[k][i])
      if (queue[k][i].index == 0) begin
        if (i == 0) queue[k].delete();
        else queue[k] = queue[k][0:i-1];
        break;
      end
    skew[k] = base;
    skew_cap[k] = cap < base ? base : cap;
    gap_per_mille[k] = gaps;
  endfunction

  // slack s at side release latency ls: word 0 of crossing m in cycle S(m) - 3 - s
  function void set_slack(int k, int ls, int slack, int gaps = 0, int spread = 0);
    set_skew(k, ls - 3 - slack - spread, ls - 3 - slack, gaps);
  endfunction

  // a new skew from the frame of one bunch on; frames not yet started that would end less than ten
  // cycles before it are dropped, as the sending chip drops them when its SIDE_DELAY falls
  function void switch_skew(int k, int unsigned bunch, int base, int cap = -1, int gaps = 0);
    switch_due[k]   = 1;
    switch_bunch[k] = bunch;
    switch_base[k]  = base;
    switch_cap[k]   = cap < base ? base : cap;
    switch_gaps[k]  = gaps;
  endfunction

  function void apply_switch(int k, longint unsigned p0);
    bcp_side_word keep[$];
    longint first = longint'(p0) + switch_base[k];
    bit started = queue[k].size() > 0 && queue[k][0].index != 0;
    bcp_side_frame_src current = started ? queue[k][0].frame : null;
    foreach (queue[k][i]) begin
      bcp_side_word sw = queue[k][i];
      longint word0 = longint'(sw.earliest) - sw.index;
      if (sw.frame == current || word0 + 10 <= first) keep.push_back(sw);
    end
    queue[k] = keep;
    switch_due[k] = 0;
    skew[k] = switch_base[k];
    skew_cap[k] = switch_cap[k];
    gap_per_mille[k] = switch_gaps[k];
  endfunction

  function void inject(int k, bcp_side_fault_e kind, int value = 0);
    fault[k] = kind;
    fault_value[k] = value;
  endfunction

  function void flush();
    foreach (queue[k]) queue[k].delete();
  endfunction

  // an upstream chip that takes a timing resync sends no frame of a crossing whose release it
  // cancels; frames already on the link go on
  function void cancel(longint unsigned first_p0, longint unsigned restart);
    for (int k = 0; k < 2; k++) begin
      bcp_side_word keep[$];
      bcp_side_frame_src current = queue[k].size() > 0 && queue[k][0].index != 0 ?
          queue[k][0].frame : null;
      foreach (queue[k][i])
      if (queue[k][i].frame == current || queue[k][i].frame.p0_cycle < first_p0 ||
          queue[k][i].frame.p0_cycle >= restart)
        keep.push_back(queue[k][i]);
      queue[k] = keep;
    end
  endfunction

  static function int unsigned object_key(bcp_word_t word);
    return word[56] ? word[47:36] : word[35:24];
  endfunction

  static function int unsigned object_group(bcp_word_t word);
    return word[4:1] / 2 + 8 * (word[7:5] / 2);
  endfunction

  // side order within one list: key, chip ID, group, then position
  static function bit sorts_before(bcp_word_t a, bcp_word_t b);
    if (object_key(a) != object_key(b)) return object_key(a) > object_key(b);
    if (a[55:48] != b[55:48]) return a[55:48] < b[55:48];
    return object_group(a) < object_group(b);
  endfunction

  function bcp_word_t random_object(int k);
    bcp_word_t word = 0;
    int key;
    bit tau = rng.range(999) < tau_per_mille;
    word[0] = 1;
    word[4:1] = rng.range(15);
    word[7:5] = rng.range(7);
    word[23:8] = rng.range(16'hFFFF, 1);
    word[35:24] = rng.range(4095);
    word[47:36] = rng.range(4095);
    if (mode[k] == SIDE_LISTS_TIES) begin
      key = tie_keys[rng.range(tie_keys.size()-1)];
      word[4:1] = 2 * rng.range(1);
      word[7:5] = 2 * rng.range(1);
    end else key = rng.range(key_max);
    if (tau) word[47:36] = key;
    else word[35:24] = key;
    word[55:48] = chip_ids[k][rng.range(chip_ids[k].size()-1)];
    word[56] = tau;
    word[62] = rng.range(999) < flag_per_mille;
    word[63] = rng.range(999) < flag_per_mille;
    return word;
  endfunction

  // a list as a chip sends it: sorted, packed from word 1, unless unsorted or holes are asked for
  function void build_list(int k, int unsigned bunch, output bcp_word_t words[10]);
    bcp_word_t objects[$];
    int count = mode[k] == SIDE_LISTS_EMPTY ? 0 : rng.range(max_objects);
    words[0] = 0;
    words[0][11:0] = bunch;
    words[0][12] = rng.range(999) < flag_per_mille;
    words[0][13] = rng.range(999) < flag_per_mille;
    words[0][14] = rng.range(999) < flag_per_mille;
    words[0][15] = rng.range(999) < flag_per_mille;
    for (int s = 0; s < 16; s++) words[0][16+3*s+:3] = rng.range(7) * (rng.range(3) == 0);
    for (int n = 0; n < count; n++) objects.push_back(random_object(k));
    for (int a = 1; a < objects.size(); a++) begin
      bcp_word_t word = objects[a];
      int b = a - 1;
      while (b >= 0 && sorts_before(
          word, objects[b]
      )) begin
        objects[b+1] = objects[b];
        b--;
      end
      objects[b+1] = word;
    end
    if (rng.range(999) < unsorted_per_mille) objects.shuffle();
    for (int w = 1; w <= 8; w++) words[w] = 0;
    begin
      int w = 1;
      foreach (objects[n]) begin
        if (rng.range(999) < hole_per_mille && w + (objects.size() - n) <= 8) w++;
        words[w] = objects[n];
        w++;
      end
    end
    // an unused word may still carry bits, because only the valid bit makes an object
    if (rng.range(999) < hole_per_mille)
      for (int w = 1; w <= 8; w++) if (!words[w][0]) words[w] = {rng.next(), rng.next()} & ~64'h1;
    words[9] = 0;
  endfunction

  function void seal(bcp_side_frame_src f);
    f.words[9] = 0;
    f.words[9][31:0] = bcp_crc9(f.words);
    if (f.corrupt_crc) f.words[9][f.crc_bit] ^= 1'b1;
    f.filled = 1;
  endfunction

  function void add_crossing(bcp_nominal n);
    for (int k = 0; k < 2; k++) begin
      bcp_side_frame_src f;
      int sof_word = 0;
      bit sof_missing = 0;
      int offset = 0;
      if (switch_due[k] && n.bunch == switch_bunch[k]) apply_switch(k, n.p0_cycle);
      if (!active[k]) continue;
      if (stopped[k] > 0) begin
        stopped[k]--;
        continue;
      end
      f = new();
      f.bunch = n.bunch;
      f.p0_cycle = n.p0_cycle;
      if (fault[k] == SIDE_FAULT_WRONG_BUNCH)
        f.bunch = bcp_bunch_add(n.bunch, fault_value[k] == 0 ? 7 : fault_value[k]);
      // a mirrored list is copied from the chip's own list once that is known
      if (mode[k] != SIDE_LISTS_MIRROR) begin
        build_list(k, f.bunch, f.words);
        f.words[0][11:0] = f.bunch;
      end
      case (fault[k])
        SIDE_FAULT_CRC: begin
          f.corrupt_crc = 1;
          f.crc_bit = fault_value[k] % 32;
        end
        SIDE_FAULT_SOF_MISPLACED: sof_word = fault_value[k] == 0 ? 5 : fault_value[k];
        SIDE_FAULT_SOF_MISSING: sof_missing = 1;
        SIDE_FAULT_STOP: stopped[k] = fault_value[k] - 1;
        SIDE_FAULT_LATE: offset = fault_value[k];
        SIDE_FAULT_EARLY: offset = -fault_value[k];
        default: ;
      endcase
      if (mode[k] != SIDE_LISTS_MIRROR) seal(f);
      if (fault[k] != SIDE_FAULT_STOP) begin
        for (int w = 0; w < 10; w++) begin
          bcp_side_word sw = new();
          sw.frame = f;
          sw.index = w;
          sw.sof = (w == 0 && !sof_missing) || (sof_word != 0 && w == sof_word);
          sw.earliest = longint'(n.p0_cycle) + skew[k] + offset + w;
          queue[k].push_back(sw);
        end
        frames_sent++;
      end
      if (trace && fault[k] != SIDE_FAULT_NONE)
        $display(
            "side input %0d: %s (%0d) on the frame of bunch %0d",
            k,
            fault[k].name(),
            fault_value[k],
            n.bunch
        );
      fault[k] = SIDE_FAULT_NONE;
    end
  endfunction

  function void fill_mirror(bcp_side_frame_src f, int k);
    bcp_word_t words[10];
    if (model == null || !model.own_frame(f.bunch, words)) begin
      bcp_error($sformatf("testbench: no own list of bunch %0d to mirror", f.bunch));
      foreach (words[w]) words[w] = 0;
      words[0][11:0] = f.bunch;
    end
    // marks in the saturation and link-error bits tell the copies apart without moving them
    for (int w = 1; w <= 8; w++)
    if (words[w][0]) begin
      if (mirror_mark[k][0]) words[w][62] = 1;
      if (mirror_mark[k][1]) words[w][63] = 1;
    end
    f.words = words;
    seal(f);
  endfunction

  function void drive(longint unsigned now, output bcp_word_t data[2], output bit [1:0] valid,
                      output bit [1:0] sof);
    bit [127:0] bus = '0;
    valid = 0;
    sof   = 0;
    for (int k = 0; k < 2; k++) begin
      bcp_side_word sw;
      data[k] = 0;
      if (queue[k].size() == 0) continue;
      sw = queue[k][0];
      if (sw.earliest > now) continue;
      if (gap_per_mille[k] > 0 && sw.index != 0 && now + 1 - sw.earliest <= skew_cap[k] - skew[k] &&
          rng.range(
              999
          ) < gap_per_mille[k])
        continue;
      if (!sw.frame.filled) fill_mirror(sw.frame, k);
      data[k] = sw.frame.words[sw.index];
      valid[k] = 1;
      sof[k] = sw.sof;
      bus[64*k+:64] = data[k];
      void'(queue[k].pop_front());
    end
    vif.s_side_data  <= bus;
    vif.s_side_valid <= valid;
    vif.s_side_sof   <= sof;
  endfunction

  function void idle();
    vif.s_side_data  <= '0;
    vif.s_side_valid <= '0;
    vif.s_side_sof   <= '0;
  endfunction
endclass
