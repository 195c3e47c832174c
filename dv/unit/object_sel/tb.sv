`include "bcp_defines.vh"

module tb;

  localparam int WINDOWS = `BCP_WIN_PER_COL;
  localparam int COLS = `BCP_NUM_COLS;
  localparam int SETS = `BCP_NUM_SETS;
  localparam int GROUPS = `BCP_NUM_GROUPS;
  localparam int OBJECTS = `BCP_NUM_OBJECTS;
  localparam int ET_W = `BCP_ET_W;
  localparam int ROI_W = `BCP_ROI_W;
  localparam int LATENCY = 11;
  localparam int MULT_MAX = 7;

  typedef enum int {
    MODE_RANDOM,
    MODE_TIES,
    MODE_DENSE,
    MODE_SPARSE,
    MODE_EDGE,
    MODE_TAU,
    MODE_COUNT
  } mode_t;

  // seeded xorshift generator for bulk data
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

  class crossing_t;
    int number;
    mode_t mode;
    longint start;
    bit aborted;
    bit [SETS-1:0] hits[COLS][WINDOWS];
    bit tau[COLS][WINDOWS];
    bit local_max[COLS][WINDOWS];
    bit sat[COLS][WINDOWS];
    bit link_err[COLS][WINDOWS];
    bit [ET_W-1:0] em_et[COLS][WINDOWS];
    bit [ET_W-1:0] tau_et[COLS][WINDOWS];
    bit [ROI_W-1:0] roi[COLS][WINDOWS];
    bit [`BCP_BUNCH_W-1:0] bunch;
    bit [`BCP_SEQ_W-1:0] seq;
    bit token;
    bit [`BCP_ZEROED_ALL_W-1:0] zeroed;

    bit [63:0] expected_objects[OBJECTS];
    bit [`BCP_MULTS_W-1:0] expected_mults;
    bit expected_overflow;
    int object_count;
    int tie_pairs;
    int tau_keys;
    int saturated_mults;
  endclass

  // model of the object selector, written from the interface specification
  class model_t;
    static function bit [63:0] object_word(crossing_t x, int c, int p);
      bit [63:0] word = '0;
      word[`BCP_OBJ_VALID] = 1'b1;
      word[`BCP_OBJ_PHI_LSB+:4] = p;
      word[`BCP_OBJ_ETA_LSB+:3] = c;
      word[`BCP_OBJ_HITS_LSB+:SETS] = x.hits[c][p];
      word[`BCP_OBJ_EM_ET_LSB+:ET_W] = x.em_et[c][p];
      word[`BCP_OBJ_TAU_ET_LSB+:ET_W] = x.tau_et[c][p];
      word[`BCP_OBJ_ROI_LSB+:ROI_W] = x.roi[c][p];
      word[`BCP_OBJ_SAT] = x.sat[c][p];
      word[`BCP_OBJ_LINK_ERR] = x.link_err[c][p];
      return word;
    endfunction

    static function void predict(crossing_t x);
      int keys[$];
      int groups[$];
      bit [63:0] words[$];
      int count;

      for (int j = 0; j < COLS / 2; j++) begin
        for (int i = 0; i < WINDOWS / 2; i++) begin
          for (int dc = 0; dc < 2; dc++) begin
            for (int dp = 0; dp < 2; dp++) begin
              int c = 2 * j + dc;
              int p = 2 * i + dp;
              if (x.local_max[c][p] && x.hits[c][p] != 0) begin
                int key = x.tau[c][p] ? x.tau_et[c][p] : x.em_et[c][p];
                int at = 0;
                if (x.tau[c][p] && x.tau_et[c][p] != x.em_et[c][p]) x.tau_keys++;
                // insertion keeps larger keys first, equal keys in group order
                while (at < keys.size() && keys[at] >= key) at++;
                keys.insert(at, key);
                groups.insert(at, i + 8 * j);
                words.insert(at, object_word(x, c, p));
              end
            end
          end
        end
      end

      x.object_count = keys.size();
      x.expected_overflow = keys.size() > OBJECTS;
      for (int k = 0; k < OBJECTS; k++) x.expected_objects[k] = k < keys.size() ? words[k] : '0;
      for (int k = 0; k + 1 < keys.size() && k < OBJECTS; k++) begin
        if (keys[k] == keys[k+1]) x.tie_pairs++;
      end

      x.expected_mults = '0;
      for (int k = 0; k < SETS; k++) begin
        count = 0;
        for (int c = 0; c < COLS; c++) begin
          for (int p = 0; p < WINDOWS; p++) count += x.hits[c][p][k];
        end
        if (count > MULT_MAX) x.saturated_mults++;
        x.expected_mults[3*k+:3] = count > MULT_MAX ? MULT_MAX : count;
      end
    endfunction
  endclass

  // stimulus
  class generator_t;
    rng_t rng;
    int   forced_mode;
    int   et_choices  [4];

    function new(rng_t rng, int forced_mode);
      this.rng = rng;
      this.forced_mode = forced_mode;
    endfunction

    function bit [ET_W-1:0] et(mode_t mode);
      if (mode == MODE_TIES) return et_choices[rng.below(4)];
      if (rng.chance(3)) return rng.chance(50) ? 0 : (1 << ET_W) - 1;
      return rng.below(1 << ET_W);
    endfunction

    function bit [SETS-1:0] hit_pattern(mode_t mode);
      bit [SETS-1:0] bits;
      if (mode == MODE_DENSE) return rng.chance(80) ? '1 : rng.next();
      if (mode == MODE_SPARSE) begin
        bits = '0;
        bits[rng.below(SETS)] = 1'b1;
        return bits;
      end
      do bits = rng.next() & rng.next(); while (bits == 0);
      return bits;
    endfunction

    function crossing_t make(int number);
      crossing_t x = new;
      int local_max_percent;
      int object_percent;
      int target;
      int chosen[$];

      x.number = number;
      x.mode   = forced_mode >= 0 ? mode_t'(forced_mode) : mode_t'(rng.below(MODE_COUNT));
      for (int n = 0; n < 4; n++)
      et_choices[n] = rng.chance(30) ? rng.below(1 << ET_W) : 16 * rng.below(4);

      case (x.mode)
        MODE_DENSE: begin
          local_max_percent = 100;
          object_percent = 100;
        end
        MODE_SPARSE: begin
          local_max_percent = 15;
          object_percent = 60;
        end
        MODE_TIES: begin
          local_max_percent = 70;
          object_percent = 90;
        end
        default: begin
          local_max_percent = rng.below(101);
          object_percent = rng.below(101);
        end
      endcase

      for (int c = 0; c < COLS; c++) begin
        for (int p = 0; p < WINDOWS; p++) begin
          x.hits[c][p] = '0;
          x.tau[c][p] = 1'b0;
          x.local_max[c][p] = 1'b0;
          x.sat[c][p] = rng.chance(5);
          x.link_err[c][p] = rng.chance(5);
          x.em_et[c][p] = et(x.mode);
          x.tau_et[c][p] = x.mode == MODE_TIES ? x.em_et[c][p] : et(x.mode);
          x.roi[c][p] = rng.below(1 << ROI_W);
        end
      end

      // groups with a local maximum, exactly 8 or 9 objects in the edge mode
      if (x.mode == MODE_EDGE) begin
        target = 8 + rng.below(2);
        while (chosen.size() < target) begin
          int g = rng.below(GROUPS);
          if (!(g inside {chosen})) chosen.push_back(g);
        end
      end

      for (int g = 0; g < GROUPS; g++) begin
        int i = g % 8;
        int j = g / 8;
        int c = 2 * j + rng.below(2);
        int p = 2 * i + rng.below(2);
        bit has_max;
        bit has_object;
        if (x.mode == MODE_EDGE) begin
          has_max = (g inside {chosen}) || rng.chance(20);
          has_object = g inside {chosen};
        end else begin
          has_max = rng.chance(local_max_percent);
          has_object = has_max && rng.chance(object_percent);
        end
        if (has_max) begin
          x.local_max[c][p] = 1'b1;
          if (has_object) begin
            x.hits[c][p] = hit_pattern(x.mode);
            if (x.hits[c][p][SETS-1:SETS/2] != 0) begin
              x.tau[c][p] = x.mode == MODE_TAU ? rng.chance(70) : rng.chance(25);
            end
          end
        end
      end

      x.bunch = rng.below(3564);
      x.seq = rng.next();
      x.token = rng.chance(10);
      x.zeroed = rng.next();
      model_t::predict(x);
      return x;
    endfunction

    // the same key in every group: the lowest eight group indices win
    function crossing_t all_equal(int number);
      crossing_t x = make(number);
      for (int c = 0; c < COLS; c++) begin
        for (int p = 0; p < WINDOWS; p++) begin
          x.local_max[c][p] = 1'b0;
          x.hits[c][p] = '0;
          x.tau[c][p] = 1'b0;
          x.em_et[c][p] = 12'd300;
        end
      end
      for (int g = 0; g < GROUPS; g++) begin
        int c = 2 * (g / 8) + rng.below(2);
        int p = 2 * (g % 8) + rng.below(2);
        x.local_max[c][p] = 1'b1;
        x.hits[c][p] = 16'h0001;
      end
      x.tie_pairs = 0;
      x.tau_keys = 0;
      x.saturated_mults = 0;
      model_t::predict(x);
      return x;
    endfunction
  endclass

  // device under test
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      s_valid;
  logic [    `BCP_COL_W-1:0] s_col;
  logic [   `BCP_HITS_W-1:0] s_hits;
  logic [       WINDOWS-1:0] s_tau;
  logic [  WINDOWS*ET_W-1:0] s_em_et;
  logic [  WINDOWS*ET_W-1:0] s_tau_et;
  logic [ WINDOWS*ROI_W-1:0] s_roi;
  logic [       WINDOWS-1:0] s_local_max;
  logic [       WINDOWS-1:0] s_sat;
  logic [       WINDOWS-1:0] s_link_err;
  logic [  `BCP_BUNCH_W-1:0] s_bunch;
  logic [    `BCP_SEQ_W-1:0] s_seq;
  logic                      s_token;
  logic [`BCP_ZEROED_ALL_W-1:0] s_zeroed;
  logic                      m_valid;
  logic [`BCP_OBJECTS_W-1:0] m_objects;
  logic [  `BCP_MULTS_W-1:0] m_mults;
  logic                      m_overflow;
  logic [  `BCP_BUNCH_W-1:0] m_bunch;
  logic [    `BCP_SEQ_W-1:0] m_seq;
  logic                      m_token;
  logic [`BCP_ZEROED_ALL_W-1:0] m_zeroed;

  bcp_object_sel dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .s_col      (s_col),
      .s_hits     (s_hits),
      .s_tau      (s_tau),
      .s_em_et    (s_em_et),
      .s_tau_et   (s_tau_et),
      .s_roi      (s_roi),
      .s_local_max(s_local_max),
      .s_sat      (s_sat),
      .s_link_err (s_link_err),
      .s_bunch    (s_bunch),
      .s_seq      (s_seq),
      .s_token    (s_token),
      .s_zeroed   (s_zeroed),
      .m_valid    (m_valid),
      .m_objects  (m_objects),
      .m_mults    (m_mults),
      .m_overflow (m_overflow),
      .m_bunch    (m_bunch),
      .m_seq      (m_seq),
      .m_token    (m_token),
      .m_zeroed   (m_zeroed)
  );

  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int unsigned seed = 1;
  int crossings = 1500;
  int reset_percent = 0;
  int forced_mode = -1;
  int max_gap = 30;
  int errors = 0;
  int checked = 0;
  int aborted = 0;
  int back_to_back = 0;
  int overflows = 0;
  int ties = 0;
  int tau_keys = 0;
  int saturated = 0;
  int exact_mults = 0;
  int empty = 0;

  rng_t rng;
  generator_t generator;
  crossing_t schedule[$];
  crossing_t due[longint];
  longint reset_from[$];
  longint reset_to[$];

  function bit in_reset(longint t);
    foreach (reset_from[n]) if (t >= reset_from[n] && t <= reset_to[n]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drive_idle();
    s_valid     <= 1'b0;
    s_col       <= rng.next();
    s_hits      <= {4{rng.next()}};
    s_tau       <= rng.next();
    s_em_et     <= {3{rng.next()}};
    s_tau_et    <= {3{rng.next()}};
    s_roi       <= {4{rng.next()}};
    s_local_max <= rng.next();
    s_sat       <= rng.next();
    s_link_err  <= rng.next();
    s_bunch     <= rng.next();
    s_seq       <= rng.next();
    s_token     <= rng.next();
    s_zeroed    <= rng.next();
  endtask

  task automatic drive_column(crossing_t x, int c);
    s_valid <= 1'b1;
    s_col   <= c;
    for (int p = 0; p < WINDOWS; p++) begin
      s_hits[p*SETS+:SETS]   <= x.hits[c][p];
      s_tau[p]               <= x.tau[c][p];
      s_em_et[p*ET_W+:ET_W]  <= x.em_et[c][p];
      s_tau_et[p*ET_W+:ET_W] <= x.tau_et[c][p];
      s_roi[p*ROI_W+:ROI_W]  <= x.roi[c][p];
      s_local_max[p]         <= x.local_max[c][p];
      s_sat[p]               <= x.sat[c][p];
      s_link_err[p]          <= x.link_err[c][p];
    end
    s_bunch  <= x.bunch;
    s_seq    <= x.seq;
    s_token  <= x.token;
    s_zeroed <= x.zeroed;
  endtask

  task automatic check_output(crossing_t x);
    checked++;
    for (int k = 0; k < OBJECTS; k++) begin
      if (m_objects[64*k+:64] !== x.expected_objects[k]) begin
        $error("crossing %0d (mode %s, %0d objects) object %0d: expected %h, seen %h", x.number,
               x.mode.name(), x.object_count, k, x.expected_objects[k], m_objects[64*k+:64]);
        errors++;
      end
    end
    if (m_mults !== x.expected_mults) begin
      $error("crossing %0d (mode %s) multiplicities: expected %h, seen %h", x.number,
             x.mode.name(), x.expected_mults, m_mults);
      errors++;
    end
    if (m_overflow !== x.expected_overflow) begin
      $error("crossing %0d (mode %s, %0d objects) overflow: expected %0b, seen %0b", x.number,
             x.mode.name(), x.object_count, x.expected_overflow, m_overflow);
      errors++;
    end
    if (m_bunch !== x.bunch || m_seq !== x.seq || m_token !== x.token || m_zeroed !== x.zeroed) begin
      $error(
          "crossing %0d fields: expected bunch %0d seq %0d token %0b zeroed %h, seen %0d %0d %0b %h",
          x.number, x.bunch, x.seq, x.token, x.zeroed, m_bunch, m_seq, m_token, m_zeroed);
      errors++;
    end
    if (x.expected_overflow) overflows++;
    if (x.tie_pairs > 0) ties++;
    if (x.tau_keys > 0) tau_keys++;
    if (x.saturated_mults > 0) saturated++;
    if (x.object_count == 0) empty++;
    if (x.expected_mults != 0 && x.saturated_mults == 0) exact_mults++;
  endtask

  task automatic require(bit condition, string what);
    if (!condition) begin
      $error("scenario not reached in this run: %s", what);
      errors++;
    end
  endtask

  initial begin
    longint start;
    longint last_cycle;
    longint gap;
    int active;
    int column;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("crossings=%d", crossings));
    void'($value$plusargs("reset_percent=%d", reset_percent));
    void'($value$plusargs("mode=%d", forced_mode));
    void'($value$plusargs("max_gap=%d", max_gap));
    rng = new(seed);
    generator = new(rng, forced_mode);

    // schedule: crossings ten or more cycles apart, resets at random points
    reset_from.push_back(0);
    reset_to.push_back(2 + rng.below(4));
    start = reset_to[0] + 1 + rng.below(3);
    for (int n = 0; n < crossings; n++) begin
      crossing_t x;
      x = n == 0 ? generator.all_equal(n) : generator.make(n);
      x.start = start;
      schedule.push_back(x);
      if (reset_percent > 0 && rng.chance(reset_percent)) begin
        longint from;
        from = start + rng.below(15);
        reset_from.push_back(from);
        reset_to.push_back(from + rng.below(3));
      end
      gap   = rng.chance(50) ? 0 : rng.below(max_gap + 1);
      start = start + `BCP_WORDS_PER_XING + gap;
      if (reset_to[$] >= start) start = reset_to[$] + 1 + (rng.chance(50) ? 0 : rng.below(5));
    end
    last_cycle = start + LATENCY + 5;

    // a crossing cut by a reset in any of its cycles produces nothing
    foreach (schedule[n]) begin
      crossing_t x;
      x = schedule[n];
      for (longint t = x.start; t <= x.start + LATENCY - 1; t++) if (in_reset(t)) x.aborted = 1'b1;
      if (x.aborted) aborted++;
      else due[x.start+LATENCY] = x;
      if (n > 0 && !x.aborted && !schedule[n-1].aborted && x.start - schedule[n-1].start == 10)
        back_to_back++;
    end

    active = 0;
    column = 0;
    while (cycle < last_cycle) begin
      @(negedge clk);

      // outputs of this cycle
      if (cycle > reset_to[0]) begin
        if (due.exists(cycle)) begin
          if (m_valid !== 1'b1) begin
            $error("crossing %0d: no output in cycle %0d (start %0d)", due[cycle].number, cycle,
                   due[cycle].start);
            errors++;
          end else begin
            check_output(due[cycle]);
          end
        end else if (m_valid !== 1'b0) begin
          $error("unexpected output in cycle %0d: m_valid %b", cycle, m_valid);
          errors++;
        end
      end

      // inputs of this cycle
      rst_n <= !in_reset(cycle);
      while (active < schedule.size() && schedule[active].start + COLS <= cycle) active++;
      if (active < schedule.size() && schedule[active].start <= cycle && !in_reset(cycle)) begin
        crossing_t x;
        bit cut;
        x   = schedule[active];
        cut = 1'b0;
        for (longint t = x.start; t <= cycle; t++) if (in_reset(t)) cut = 1'b1;
        if (cut) drive_idle();
        else drive_column(x, int'(cycle - x.start));
      end else begin
        drive_idle();
      end
    end

    $display("crossings %0d: checked %0d, cut by reset %0d, back to back %0d", crossings, checked,
             aborted, back_to_back);
    $display(
        "overflow %0d, ties %0d, tau keys %0d, saturated multiplicities %0d, exact %0d, empty %0d",
        overflows, ties, tau_keys, saturated, exact_mults, empty);
    require(checked == crossings - aborted, "every crossing not cut by reset checked");
    require(checked > 0, "outputs checked");
    if (forced_mode < 0 && crossings >= 200) begin
      require(overflows > 0, "overflow");
      require(ties > 0, "equal keys among reported objects");
      require(tau_keys > 0, "tau keys");
      require(saturated > 0, "saturated multiplicity");
      require(exact_mults > 0, "multiplicities below saturation");
      require(back_to_back > 0, "back-to-back crossings");
    end
    if (reset_percent > 0) require(aborted > 0, "reset in mid-crossing");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "watchdog: cycle limit reached in cycle %0d", cycle);
  end

endmodule
