`timescale 1ns / 1ps

module tb;
  import pileup_model_pkg::*;

  // image in R + 14, corrected image in R + 18
  localparam int LATENCY = 4;
  localparam int REG_TARGETS = 1;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   s_image_valid = 1'b0;
  logic [               `BCP_IMAGE_W-1:0] s_image_towers = '0;
  logic [               `BCP_NUM_POS-1:0] s_image_live = '0;
  logic [               `BCP_NUM_POS-1:0] s_image_link_err = '0;
  logic [               `BCP_BUNCH_W-1:0] s_image_bunch = '0;
  logic [                 `BCP_SEQ_W-1:0] s_image_seq = '0;
  logic                                   s_image_token = 1'b0;
  logic [             `BCP_NUM_LINKS-1:0] s_image_zeroed = '0;
  logic [         `BCP_STRIP_IMAGE_W-1:0] s_strip_strips = '0;
  logic [         `BCP_NUM_STRIP_POS-1:0] s_strip_link_error = '0;
  logic [       `BCP_NUM_STRIP_LINKS-1:0] s_strip_zeroed = '0;
  logic [            `BCP_COL_BINS_W-1:0] col_bins = '0;
  wire                                    m_image_valid;
  wire  [               `BCP_IMAGE_W-1:0] m_image_towers;
  wire  [               `BCP_IMAGE_W-1:0] m_image_raw;
  wire  [               `BCP_NUM_POS-1:0] m_image_link_err;
  wire  [               `BCP_BUNCH_W-1:0] m_image_bunch;
  wire  [                 `BCP_SEQ_W-1:0] m_image_seq;
  wire                                    m_image_token;
  wire  [             `BCP_NUM_LINKS-1:0] m_image_zeroed;
  wire  [         `BCP_STRIP_IMAGE_W-1:0] m_strip_strips;
  wire  [         `BCP_NUM_STRIP_POS-1:0] m_strip_link_error;
  wire  [       `BCP_NUM_STRIP_LINKS-1:0] m_strip_zeroed;
  logic [            `BCP_REG_ADDR_W-1:0] s_reg_addr = '0;
  logic [            `BCP_REG_DATA_W-1:0] s_reg_wdata = '0;
  logic                                   s_reg_write = 1'b0;
  logic                                   s_reg_read = 1'b0;
  logic [                REG_TARGETS-1:0] s_reg_sel = '0;
  wire  [REG_TARGETS*`BCP_REG_DATA_W-1:0] m_reg_rdata;
  wire  [                REG_TARGETS-1:0] m_reg_ack;
  wire  [                REG_TARGETS-1:0] m_reg_err;

  always #1.25 clk = ~clk;

  bcp_pileup dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_image_valid     (s_image_valid),
      .s_image_towers    (s_image_towers),
      .s_image_live      (s_image_live),
      .s_image_link_err  (s_image_link_err),
      .s_image_bunch     (s_image_bunch),
      .s_image_seq       (s_image_seq),
      .s_image_token     (s_image_token),
      .s_image_zeroed    (s_image_zeroed),
      .s_strip_strips    (s_strip_strips),
      .s_strip_link_error(s_strip_link_error),
      .s_strip_zeroed    (s_strip_zeroed),
      .s_col_bin_shadow  (col_bins),
      .m_image_valid     (m_image_valid),
      .m_image_towers    (m_image_towers),
      .m_image_raw       (m_image_raw),
      .m_image_link_err  (m_image_link_err),
      .m_image_bunch     (m_image_bunch),
      .m_image_seq       (m_image_seq),
      .m_image_token     (m_image_token),
      .m_image_zeroed    (m_image_zeroed),
      .m_strip_strips    (m_strip_strips),
      .m_strip_link_error(m_strip_link_error),
      .m_strip_zeroed    (m_strip_zeroed),
      .s_reg_addr        (s_reg_addr),
      .s_reg_wdata       (s_reg_wdata),
      .s_reg_write       (s_reg_write),
      .s_reg_read        (s_reg_read),
      .s_reg_sel         (s_reg_sel[0]),
      .m_reg_rdata       (m_reg_rdata),
      .m_reg_ack         (m_reg_ack[0]),
      .m_reg_err         (m_reg_err[0])
  );

  // expected outputs of one crossing, packed once
  class expect_c;
    image_c                          img;
    longint                          cycle;
    logic   [      `BCP_IMAGE_W-1:0] towers;
    logic   [      `BCP_IMAGE_W-1:0] raw;
    logic   [      `BCP_NUM_POS-1:0] link_err;
    logic   [`BCP_STRIP_IMAGE_W-1:0] strips;
    logic   [`BCP_NUM_STRIP_POS-1:0] strip_link_error;

    function new(image_c from, longint due);
      img              = from;
      cycle            = due;
      towers           = from.corrected_bits();
      raw              = from.towers_bits();
      link_err         = from.link_err_bits();
      strips           = from.strips_bits();
      strip_link_error = from.strip_link_error_bits();
    endfunction
  endclass

  tables_c m = new();

  expect_c expected_q           [     $];
  expect_c shown;
  int      errors = 0;
  int      checked = 0;
  int      sent = 0;
  int      held_checked = 0;
  int      tokens_seen = 0;
  int      resets_cut = 0;
  longint  cycle = 0;
  longint  watchdog;
  event    tick;

  // what the crossings covered
  int      counts_seen          [ RINGS] [17];
  int      saturated_kept = 0;
  int      below_saturation = 0;
  int      floored = 0;
  int      limited = 0;
  int      offset_only = 0;
  int      outer_rows = 0;
  int      outer_cols = 0;
  int      field_values         [LAYERS] [ 3] [3];

  function automatic int field_class(int unsigned value, int unsigned max);
    return (value == 0) ? 0 : (value == 1) ? 1 : (value == max) ? 2 : -1;
  endfunction

  function automatic void cover_crossing(image_c img, entry_t entries[RINGS]);
    for (int r = 0; r < RINGS; r++) begin
      int layer = r / ENV_ETA;
      int col = r % ENV_ETA;
      int unsigned s = img.estimate[r];
      int classes[3];
      counts_seen[r][img.count[r]]++;
      if (s == SAT) limited++;
      if (img.count[r] == 0 && s == entries[r].offset && s != 0) offset_only++;
      classes = '{
          field_class(entries[r].ceil, CEIL_MAX),
          field_class(entries[r].scale, SCALE_MAX),
          field_class(entries[r].offset, OFFSET_MAX)
      };
      foreach (classes[f]) if (classes[f] >= 0) field_values[layer][f][classes[f]]++;
      if (s == 0) continue;
      for (int y = 0; y < ENV_PHI; y++) begin
        int unsigned t = img.tower[pos(layer, y, col)];
        if (t == SAT) saturated_kept++;
        if (t == SAT - 1) below_saturation++;
        if (t != 0 && t < s) floored++;
        if ((y == 0 || y > CORE_LAST) && t != 0 && t != SAT) outer_rows++;
        if ((col == 0 || col > CORE_COLS) && t != 0 && t != SAT) outer_cols++;
      end
    end
  endfunction

  function automatic void mismatch(string what, expect_c x, logic [4895:0] expected,
                                   logic [4895:0] seen);
    errors++;
    if (errors <= 20)
      $error(
          "%s: %s crossing%s bunch %0d at cycle %0d: expected %0h, seen %0h",
          what,
          x.img.kind,
          x.img.token ? " (token)" : "",
          x.img.bunch,
          cycle,
          expected,
          seen
      );
  endfunction

  // every output against a crossing's expected values
  function automatic void compare(expect_c x);
    if (m_image_towers !== x.towers) begin
      for (int p = 0; p < NUM_POS && errors < 20; p++) begin
        if (m_image_towers[10*p+:10] !== x.towers[10*p+:10])
          $error(
              "position %0d (ring %0d, row %0d): raw %0d, estimate %0d, expected %0d, seen %0d",
              p,
              (p / (ENV_PHI * ENV_ETA)) * ENV_ETA + p % ENV_ETA,
              (p / ENV_ETA) % ENV_PHI,
              x.img.tower[p],
              x.img.estimate[(p/(ENV_PHI*ENV_ETA))*ENV_ETA+p%ENV_ETA],
              x.towers[10*p+:10],
              m_image_towers[10*p+:10]
          );
      end
      mismatch("corrected image", x, 0, 0);
    end
    if (m_image_raw !== x.raw) mismatch("raw image", x, 0, 0);
    if (m_image_link_err !== x.link_err) mismatch("link errors", x, x.link_err, m_image_link_err);
    if (m_image_bunch !== 12'(x.img.bunch) || m_image_seq !== 10'(x.img.seq)
        || m_image_token !== x.img.token || m_image_zeroed !== 12'(x.img.zeroed))
      mismatch("crossing fields", x, {
               x.img.bunch[11:0], x.img.seq[9:0], x.img.token, x.img.zeroed[11:0]}, {
               m_image_bunch, m_image_seq, m_image_token, m_image_zeroed});
    if (m_strip_strips !== x.strips) mismatch("strip image", x, x.strips, m_strip_strips);
    if (m_strip_link_error !== x.strip_link_error || m_strip_zeroed !== 10'(x.img.strip_zeroed))
      mismatch("strip flags", x, {x.strip_link_error, x.img.strip_zeroed[9:0]}, {
               m_strip_link_error, m_strip_zeroed});
  endfunction

  function automatic void check_outputs();
    if (expected_q.size() != 0 && expected_q[0].cycle < cycle) begin
      errors++;
      $error("%s crossing expected at cycle %0d was never seen", expected_q[0].img.kind,
             expected_q[0].cycle);
      void'(expected_q.pop_front());
    end
    if (expected_q.size() != 0 && expected_q[0].cycle == cycle) begin
      expect_c x = expected_q.pop_front();
      checked++;
      tokens_seen += x.img.token;
      if (m_image_valid !== 1'b1) mismatch("m_image_valid", x, 1, m_image_valid);
      compare(x);
      shown = x;
    end else begin
      if (m_image_valid !== 1'b0) begin
        errors++;
        $error("m_image_valid %b at cycle %0d with no crossing due", m_image_valid, cycle);
      end
      // held until the next m_image_valid
      if (shown != null) begin
        held_checked++;
        compare(shown);
      end
    end
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (cycle > watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    if (rst_n) check_outputs();
    ->tick;
  end

  task automatic step();
    @(tick);
  endtask

  function automatic int unsigned rnd(int unsigned range);
    return $urandom % range;
  endfunction

  // images

  class image_gen_c;
    string kinds[$] = '{
        "random",
        "small",
        "sparse",
        "uniform",
        "high",
        "full",
        "zero",
        "dead",
        "edges",
        "counts"
    };
    int unsigned edge_values[8] = '{0, 1, 2, 20, 500, 1021, 1022, SAT};

    function int unsigned rnd(int unsigned range);
      return $urandom % range;
    endfunction

    // crossing fields, strips and link flags, every position live at zero
    function image_c blank(string kind);
      image_c img = new();
      img.kind = kind;
      img.bunch = rnd(3564);
      img.seq = rnd(1024);
      img.zeroed = rnd(4) == 0 ? rnd(4096) : 0;
      img.strip_zeroed = rnd(4) == 0 ? rnd(1024) : 0;
      for (int i = 0; i < STRIP_BYTES; i++) img.strip[i] = rnd(256);
      for (int i = 0; i < NUM_STRIP_POS; i++) img.strip_link_error[i] = rnd(16) == 0;
      for (int p = 0; p < NUM_POS; p++) begin
        img.live[p] = 1;
        img.tower[p] = 0;
        img.link_err[p] = rnd(16) == 0;
      end
      return img;
    endfunction

    function int unsigned any_tower();
      return (rnd(8) == 0) ? SAT : rnd(1024);
    endfunction

    // ring r has (k + r) mod 17 live core rows, the other core rows read zero
    function void set_counts(image_c img, int k);
      for (int r = 0; r < RINGS; r++) begin
        int n = (k + r) % 17;
        int rows[$];
        for (int y = CORE_FIRST; y <= CORE_LAST; y++) rows.push_back(y);
        rows.shuffle();
        foreach (rows[i]) begin
          int unsigned value = (rnd(6) == 0) ? 0 : (rnd(2) ? 30 + rnd(40) : any_tower());
          img.set_tower(pos(r / ENV_ETA, rows[i], r % ENV_ETA), value, i < n);
        end
      end
    endfunction

    // rows 0, 17 and 18 next to the ring's estimate, which they do not enter
    function void outer_rows_near(image_c img, entry_t entries[RINGS]);
      img.correct(entries);
      for (int r = 0; r < RINGS; r++) begin
        int s = img.estimate[r];
        int near[7] = '{s - 1, s, s + 1, SAT - 1, SAT, 0, s / 2};
        foreach (near[i]) if (near[i] < 0) near[i] = 0;
        foreach (near[i]) if (near[i] > SAT) near[i] = SAT;
        img.set_tower(pos(r / ENV_ETA, 0, r % ENV_ETA), near[rnd(7)]);
        img.set_tower(pos(r / ENV_ETA, CORE_LAST + 1, r % ENV_ETA), near[rnd(7)]);
        img.set_tower(pos(r / ENV_ETA, CORE_LAST + 2, r % ENV_ETA), near[rnd(7)]);
      end
    endfunction

    function image_c make(string kind, entry_t entries[RINGS]);
      image_c img = blank(kind);
      int unsigned level[RINGS];
      foreach (level[r]) level[r] = rnd(4) == 0 ? rnd(1024) : rnd(200);
      for (int p = 0; p < NUM_POS; p++) begin
        int r = (p / (ENV_PHI * ENV_ETA)) * ENV_ETA + p % ENV_ETA;
        case (kind)
          "random": img.set_tower(p, any_tower(), rnd(10) != 0);
          "small": img.set_tower(p, rnd(32), rnd(10) != 0);
          "sparse": img.set_tower(p, (rnd(8) == 0) ? any_tower() : 0, rnd(4) != 0);
          "uniform": img.set_tower(p, level[r], rnd(5) != 0);
          "high": img.set_tower(p, 900 + rnd(124));
          "full": img.set_tower(p, SAT);
          "zero": img.set_tower(p, 0);
          "dead": img.set_tower(p, 0, 0);
          "edges": img.set_tower(p, edge_values[rnd(8)], rnd(8) != 0);
          "counts": ;
          default: $fatal(1, "unknown image kind %s", kind);
        endcase
      end
      if (kind == "counts") set_counts(img, rnd(17));
      if (kind == "edges" || kind == "counts" || rnd(3) == 0) outer_rows_near(img, entries);
      return img;
    endfunction

    function image_c any(entry_t entries[RINGS]);
      return make(kinds[rnd(kinds.size())], entries);
    endfunction
  endclass

  image_gen_c gen = new();
  int         free_from;

  function automatic image_c make_image(string kind);
    return gen.make(kind, m.active);
  endfunction

  // inputs other than the valid change freely once the stages are done with them
  task automatic scramble();
    for (int i = 0; i * 32 < `BCP_IMAGE_W; i++) s_image_towers[32*i+:32] = $urandom;
    for (int i = 0; i * 32 < `BCP_STRIP_IMAGE_W; i++) s_strip_strips[32*i+:32] = $urandom;
    s_image_live       = {14{$urandom}};
    s_image_link_err   = {14{$urandom}};
    s_image_bunch      = 12'($urandom);
    s_image_seq        = 10'($urandom);
    s_image_token      = 1'($urandom);
    s_image_zeroed     = 12'($urandom);
    s_strip_link_error = {5{$urandom}};
    s_strip_zeroed     = 10'($urandom);
  endtask

  // one image, then idle cycles up to its gap
  task automatic send(image_c img);
    expect_c x;
    if (img.token) m.commit();
    img.correct(m.active);
    cover_crossing(img, m.active);
    x = new(img, cycle + LATENCY);
    expected_q.push_back(x);
    sent++;
    s_image_valid      = 1'b1;
    s_image_towers     = x.raw;
    s_image_live       = img.live_bits();
    s_image_link_err   = x.link_err;
    s_image_bunch      = 12'(img.bunch);
    s_image_seq        = 10'(img.seq);
    s_image_token      = img.token;
    s_image_zeroed     = 12'(img.zeroed);
    s_strip_strips     = x.strips;
    s_strip_link_error = x.strip_link_error;
    s_strip_zeroed     = 10'(img.strip_zeroed);
    step();
    s_image_valid = 1'b0;
    for (int i = 1; i < img.gap; i++) begin
      if (i >= free_from) scramble();
      step();
    end
  endtask

  // registers

  `include "bcp_reg_master.svh"

  int reg_checked = 0;
  int reg_errors_seen = 0;

  task automatic reg_check(bit write, int unsigned byte_addr, int unsigned data);
    int unsigned expected;
    bit expected_err;
    m.reg_expect(write, byte_addr, data, expected, expected_err);
    reg_check_access(0, write, byte_addr, data, expected, expected_err);
    reg_checked++;
    reg_errors_seen += expected_err;
  endtask

  typedef struct {
    bit          write;
    int unsigned addr;
    int unsigned data;
  } reg_op_t;

  // register programs, queued here and run by the register worker
  class reg_plan_c;
    reg_op_t ops[$];

    function int unsigned rnd(int unsigned range);
      return $urandom % range;
    endfunction

    function void reg_op(bit write, int unsigned byte_addr, int unsigned data);
      reg_op_t op;
      op.write = write;
      op.addr  = byte_addr;
      op.data  = data;
      ops.push_back(op);
    endfunction

    function int unsigned entry_addr(int layer, int b);
      return PU_BASE + LAYER_STRIDE * layer + 4 * b;
    endfunction

    // bits outside the fields are ignored
    function void write_entry(int layer, int b, entry_t e);
      int unsigned stray = (rnd(3) == 0) ? ($urandom & 'hfc000000) : 0;
      reg_op(1, entry_addr(layer, b), entry_word(e) | stray);
      if (rnd(4) == 0) reg_op(0, entry_addr(layer, b), 0);
    endfunction

    function void read_all();
      for (int l = 0; l < LAYERS; l++)
      for (int b = 0; b < BINS; b++) reg_op(0, entry_addr(l, b), 0);
    endfunction

    // bins 25 to 31 of both layers, and offsets past the table
    function void unlisted();
      int unsigned offsets[$] = '{
          'h064,
          'h07c,
          'h064 + 4 * rnd(7),
          'h0e4,
          'h0fc,
          'h0e4 + 4 * rnd(7),
          'h100,
          'h100 + 4 * rnd(960),
          'hffc
      };
      foreach (offsets[i]) reg_op(rnd(2), PU_BASE + offsets[i], $urandom);
    endfunction

    function int unsigned pick(int unsigned max);
      case (rnd(
          8
      ))
        0: return 0;
        1: return 1;
        2: return max;
        default: return rnd(max + 1);
      endcase
    endfunction

    function entry_t random_entry();
      entry_t e;
      e.ceil   = pick(CEIL_MAX);
      e.scale  = (rnd(3) == 0) ? 128 : pick(SCALE_MAX);
      e.offset = (rnd(3) == 0) ? rnd(16) : pick(OFFSET_MAX);
      return e;
    endfunction

    function void new_tables();
      for (int l = 0; l < LAYERS; l++)
      for (int b = 0; b < BINS; b++) if (rnd(2)) write_entry(l, b, random_entry());
      if (rnd(3) == 0) unlisted();
    endfunction
  endclass

  reg_plan_c plan = new();

  task automatic set_bins(int unsigned bin_list[CORE_COLS]);
    for (int c = 0; c < CORE_COLS; c++) begin
      m.bin_shadow[c]  = bin_list[c];
      col_bins[5*c+:5] = 5'(bin_list[c]);
    end
  endtask

  task automatic random_bins();
    int unsigned bin_list[CORE_COLS];
    for (int c = 0; c < CORE_COLS; c++) bin_list[c] = rnd(BINS);
    set_bins(bin_list);
  endtask

  // workers

  bit     xing_run = 0;
  bit     xing_busy = 0;
  int     max_gap;
  image_c xing_queue    [$];

  // a reset right after an image's gap cuts every crossing still due
  task automatic reset_now(int length);
    longint reset_cycle = cycle;
    rst_n = 1'b0;
    scramble();
    while (expected_q.size() != 0 && expected_q[$].cycle > reset_cycle) begin
      void'(expected_q.pop_back());
      sent--;
      resets_cut++;
    end
    shown = null;
    repeat (length) step();
    m.reset();
    set_bins('{0, 1, 2, 3, 4, 5, 6, 7});
    rst_n = 1'b1;
    step();
  endtask

  task automatic xing_worker();
    forever begin
      image_c img = null;
      if (xing_queue.size() != 0) img = xing_queue.pop_front();
      else if (xing_run) begin
        img = gen.any(m.active);
        img.gap = 10 + rnd(max_gap - 9);
      end
      if (img == null) step();
      else begin
        xing_busy = 1;
        send(img);
        if (img.reset_length != 0) reset_now(img.reset_length);
        xing_busy = 0;
      end
    end
  endtask

  task automatic xing_drain();
    while (xing_queue.size() != 0 || xing_busy) step();
  endtask

  function automatic void queue(image_c img, int gap, bit token = 0);
    img.gap   = gap;
    img.token = token;
    xing_queue.push_back(img);
  endfunction

  bit reg_busy = 0;

  task automatic reg_worker();
    forever begin
      if (plan.ops.size() == 0) step();
      else begin
        reg_op_t op = plan.ops.pop_front();
        reg_busy = 1;
        reg_check(op.write, op.addr, op.data);
        reg_busy = 0;
      end
    end
  endtask

  task automatic reg_wait();
    while (plan.ops.size() != 0 || reg_busy) step();
  endtask

  task automatic settle();
    reg_wait();
    xing_drain();
    while (expected_q.size() != 0) step();
  endtask

  // a commit as control makes it: no shadow or bin change from before the
  // token crossing until it has left the unit
  int commits = 0;
  int commits_visible = 0;

  task automatic commit(string prior_kind, string token_kind, int gap_prior, int gap_token);
    tables_c next;
    image_c  prior;
    image_c  token_img;
    reg_wait();
    xing_drain();
    // the selected entries follow the shadow one cycle later
    repeat (2) step();
    next = m.copy();
    next.commit();
    prior = gen.make(prior_kind, m.active);
    token_img = gen.make(token_kind, next.active);
    if (prior.entries_matter(
            m.active, next.active
        ) && token_img.entries_matter(
            m.active, next.active
        ))
      commits_visible++;
    commits++;
    queue(prior, gap_prior);
    queue(token_img, gap_token, 1);
    // reads go on while the commit is pending
    repeat (rnd(4)) plan.reg_op(0, plan.entry_addr(rnd(2), rnd(32)), 0);
    settle();
    repeat (5) step();
  endtask

  // tests

  int unsigned seed;
  int          epochs;
  string       test;

  function automatic void check_value(string what, longint seen, longint expected);
    if (seen != expected) begin
      errors++;
      $error("%s: the model gives %0d, the specification %0d", what, seen, expected);
    end
  endfunction

  // the model against the figures the specification gives
  task automatic check_model();
    int unsigned k_list[16] = '{
        65536,
        32768,
        21846,
        16384,
        13108,
        10923,
        9363,
        8192,
        7282,
        6554,
        5958,
        5462,
        5042,
        4682,
        4370,
        4096
    };
    check_value("K(0)", reciprocal(0), 0);
    for (int n = 1; n <= 16; n++) check_value($sformatf("K(%0d)", n), reciprocal(n), k_list[n-1]);
    // a uniform ring at SCALE 128 gives its value plus OFFSET for every n
    for (int n = 1; n <= 16; n++) begin
      int unsigned values[5] = '{0, 1, 77, 1022, SAT};
      foreach (values[v]) begin
        image_c img = new();
        entry_t e = '{CEIL_MAX, 128, 9};
        int unsigned sum;
        int count;
        for (int y = CORE_FIRST; y <= CORE_LAST; y++)
        img.set_tower(pos(0, y, 4), values[v], y <= n);
        check_value($sformatf("uniform ring of %0d, n %0d", values[v], n), img.ring_estimate(
                    ring_of(0, 4), e, sum, count), (values[v] + 9 > SAT) ? SAT : values[v] + 9);
      end
    end
  endtask

  // the rows of the specification's example table, one ring each
  task automatic test_examples();
    image_c img = gen.blank("examples");
    entry_t e[7] = '{
        '{1023, 128, 0},
        '{1023, 128, 0},
        '{100, 128, 0},
        '{1023, 255, 255},
        '{1023, 128, 0},
        '{1023, 128, 0},
        '{1023, 255, 7}
    };
    int unsigned sums[7] = '{320, 240, 100, 16368, 31, 300, 0};
    int counts[7] = '{16, 12, 16, 16, 3, 1, 0};
    int unsigned estimates[7] = '{20, 20, 6, 1023, 10, 300, 7};
    for (int l = 0; l < LAYERS; l++)
      for (int b = 0; b < BINS; b++) plan.write_entry(l, b, '{0, 0, 0});
    // layer 0, columns 1 to 7 take bins 0 to 6
    for (int i = 0; i < 7; i++) plan.write_entry(0, i, e[i]);
    set_bins('{0, 1, 2, 3, 4, 5, 6, 7});
    for (int y = CORE_FIRST; y <= CORE_LAST; y++) begin
      img.set_tower(pos(0, y, 1), 20);
      img.set_tower(pos(0, y, 2), 20, y > 4);
      img.set_tower(pos(0, y, 3), (y == 7) ? SAT : 0);
      img.set_tower(pos(0, y, 4), SAT);
      img.set_tower(pos(0, y, 5), (y == 2) ? 11 : 10, y <= 3);
      img.set_tower(pos(0, y, 6), 300, y == 9);
      img.set_tower(pos(0, y, 7), 0, 0);
    end
    // with S = 20, towers of 1023, 1022, 100 and 15 become 1023, 1002, 80 and 0
    img.set_tower(pos(0, 0, 1), SAT);
    img.set_tower(pos(0, 17, 1), SAT - 1);
    img.set_tower(pos(0, 18, 1), 100);
    img.set_tower(pos(0, 0, 2), 15);
    reg_wait();
    begin
      tables_c next = m.copy();
      next.commit();
      img.correct(next.active);
      for (int i = 0; i < 7; i++) begin
        int unsigned sum;
        int n;
        int unsigned s = img.ring_estimate(ring_of(0, i + 1), next.active[ring_of(0, i+1)], sum, n);
        check_value($sformatf("example %0d sum", i + 1), sum, sums[i]);
        check_value($sformatf("example %0d n", i + 1), n, counts[i]);
        check_value($sformatf("example %0d S", i + 1), s, estimates[i]);
      end
      check_value("1023 less 20", img.corrected[pos(0, 0, 1)], SAT);
      check_value("1022 less 20", img.corrected[pos(0, 17, 1)], 1002);
      check_value("100 less 20", img.corrected[pos(0, 18, 1)], 80);
      check_value("15 less 20", img.corrected[pos(0, 0, 2)], 0);
    end
    // the unit sees the same crossing as the token crossing and once more after it
    repeat (2) step();
    queue(gen.make("random", m.active), 10);
    queue(img, 10, 1);
    queue(img.copy(), 10);
    settle();
  endtask

  // every field at 0, 1 and its maximum in both layers, eight bins at a time
  task automatic test_fields();
    entry_t combos[$];
    int unsigned ceil_values[3] = '{0, 1, CEIL_MAX};
    int unsigned scale_values[3] = '{0, 1, SCALE_MAX};
    int unsigned offset_values[3] = '{0, 1, OFFSET_MAX};
    foreach (ceil_values[a])
      foreach (scale_values[b])
        foreach (offset_values[c])
          combos.push_back('{ceil_values[a], scale_values[b], offset_values[c]});
    for (int round = 0; round * CORE_COLS < combos.size(); round++) begin
      int unsigned bin_list[CORE_COLS];
      int unsigned order[$];
      for (int b = 0; b < BINS; b++) order.push_back(b);
      order.shuffle();
      for (int c = 0; c < CORE_COLS; c++) begin
        bin_list[c] = order[c];
        for (int l = 0; l < LAYERS; l++)
        plan.write_entry(l, order[c], combos[(round*CORE_COLS+c+l*5)%combos.size()]);
      end
      set_bins(bin_list);
      commit("edges", "edges", 10, 10);
      queue(make_image("counts"), 10);
      queue(make_image("full"), 10);
      queue(make_image("edges"), 10);
      queue(make_image("high"), 10);
      settle();
    end
  endtask

  // every live count in every ring, with tables that make the estimate visible
  task automatic test_counts();
    for (int l = 0; l < LAYERS; l++)
      for (int b = 0; b < BINS; b++)
        plan.write_entry(l, b, '{200 + rnd(824), 64 + rnd(192), rnd(4)});
    random_bins();
    commit("counts", "counts", 10, 10);
    for (int k = 0; k < 17; k++) begin
      image_c img = gen.blank("counts");
      gen.set_counts(img, k);
      gen.outer_rows_near(img, m.active);
      queue(img, 10);
    end
    settle();
  endtask

  task automatic test_directed();
    check_model();
    test_examples();
    test_fields();
    test_counts();
  endtask

  // crossings T - 1 and T with different bins and tables
  task automatic test_commit();
    for (int n = 0; n < epochs; n++) begin
      int unsigned bin_list[CORE_COLS];
      int unsigned order[$];
      xing_run = 1;
      for (int l = 0; l < LAYERS; l++)
      for (int b = 0; b < BINS; b++) plan.write_entry(l, b, plan.random_entry());
      reg_wait();
      for (int b = 0; b < BINS; b++) order.push_back(b);
      do order.shuffle(); while (order[0] == m.bin_shadow[0]);
      for (int c = 0; c < CORE_COLS; c++) bin_list[c] = order[c];
      set_bins(bin_list);
      xing_run = 0;
      commit("random", "random", 10 + ((n % 3 == 2) ? rnd(4) : 0), 10);
      queue(make_image("uniform"), 10);
      xing_drain();
    end
  endtask

  task automatic test_registers();
    // the first cycle after reset
    rst_n = 1'b0;
    m.reset();
    shown = null;
    repeat (2) step();
    rst_n = 1'b1;
    reg_check(0, plan.entry_addr(1, 24), 0);
    reg_check(1, plan.entry_addr(0, 0), 'hffffffff);
    reg_check(0, plan.entry_addr(0, 0), 0);
    rst_n = 1'b0;
    m.reset();
    step();
    rst_n = 1'b1;
    reg_check(1, plan.entry_addr(0, 3), 'h12345678);
    reg_check(0, plan.entry_addr(0, 0), 0);
    reg_check(0, plan.entry_addr(0, 3), 0);
    xing_run = 1;
    plan.read_all();
    // every entry at 0, 1 and the maximum of each field, then random values
    for (int round = 0; round < 4; round++) begin
      for (int l = 0; l < LAYERS; l++) begin
        for (int b = 0; b < BINS; b++) begin
          entry_t e;
          int unsigned pick = (round + b + l) % 3;
          e.ceil   = (round == 3) ? rnd(1024) : (pick == 0) ? 0 : (pick == 1) ? 1 : CEIL_MAX;
          e.scale  = (round == 3) ? rnd(256) : (pick == 1) ? 0 : (pick == 2) ? 1 : SCALE_MAX;
          e.offset = (round == 3) ? rnd(256) : (pick == 2) ? 0 : (pick == 0) ? 1 : OFFSET_MAX;
          plan.reg_op(1, plan.entry_addr(l, b), entry_word(e) | ($urandom & 'hfc000000));
        end
      end
      plan.read_all();
      plan.unlisted();
    end
    for (int b = BINS; b < 32; b++) begin
      plan.reg_op(0, plan.entry_addr(0, b), 0);
      plan.reg_op(1, plan.entry_addr(1, b), $urandom);
    end
    plan.read_all();
    reg_wait();
    xing_run = 0;
    commit("random", "uniform", 10, 10);
    queue(make_image("random"), 10);
    settle();
  endtask

  // reset a chosen number of cycles after an image
  task automatic reset_at(int offset, int length, bit token);
    image_c cut = make_image("random");
    reg_wait();
    xing_drain();
    queue(make_image("uniform"), 10);
    cut.reset_length = length;
    queue(cut, offset, token);
    xing_drain();
  endtask

  task automatic test_reset_mid();
    int offsets[$] = '{1, 2, 3, 4, 5, 6, 9};
    foreach (offsets[i]) begin
      plan.new_tables();
      random_bins();
      commit("random", "random", 10, 10);
      plan.new_tables();
      reg_wait();
      repeat (2) step();
      reset_at(offsets[i], 1 + rnd(3), i % 2);
      // tables read zero and subtract nothing after the reset
      if (i % 2 == 0) plan.read_all();
      queue(make_image("random"), 10);
      queue(make_image("high"), 10);
      settle();
    end
  endtask

  task automatic test_random();
    for (int n = 0; n < epochs; n++) begin
      xing_run = 1;
      plan.new_tables();
      if (rnd(2)) random_bins();
      if (rnd(2)) plan.read_all();
      reg_wait();
      repeat (rnd(40)) step();
      xing_run = 0;
      commit(gen.kinds[rnd(gen.kinds.size())], gen.kinds[rnd(gen.kinds.size())], 10 + rnd(
             max_gap - 9), 10 + rnd(max_gap - 9));
    end
  endtask

  function automatic bit directed_covered();
    bit covered = 1;
    for (int r = 0; r < RINGS; r++)
    for (int n = 0; n <= 16; n++)
    if (counts_seen[r][n] == 0) begin
      $display("  ring %0d never had %0d live core positions", r, n);
      covered = 0;
    end
    for (int l = 0; l < LAYERS; l++)
    for (int f = 0; f < 3; f++)
    for (int v = 0; v < 3; v++)
    if (field_values[l][f][v] == 0) begin
      $display("  layer %0d field %0d never had value class %0d", l, f, v);
      covered = 0;
    end
    return covered && saturated_kept > 0 && below_saturation > 0 && floored > 0 && limited > 0
        && offset_only > 0 && outer_rows > 0 && outer_cols > 0;
  endfunction

  initial begin
    bit passed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 4;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 10;
    if (!$value$plusargs("free_from=%d", free_from)) free_from = 10;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));
    watchdog = 60000 + epochs * 4000 * (max_gap + 10);
    $display("pileup bench: test %s, seed %0d, %0d epochs, gaps 10 to %0d, inputs free from %0d",
             test, seed, epochs, max_gap, free_from);

    m.reset();
    set_bins('{0, 1, 2, 3, 4, 5, 6, 7});
    scramble();
    repeat (3) step();
    rst_n = 1'b1;
    step();

    fork
      xing_worker();
      reg_worker();
    join_none

    // reset values and unlisted offsets while crossings run
    xing_run = 1;
    plan.read_all();
    plan.unlisted();
    reg_wait();
    xing_run = 0;
    xing_drain();

    case (test)
      "directed": test_directed();
      "commit": test_commit();
      "registers": test_registers();
      "reset_mid": test_reset_mid();
      "random": test_random();
      default: $fatal(1, "unknown test %s", test);
    endcase
    settle();
    repeat (20) step();

    $display("  %0d crossings checked of %0d sent (%0d with the token), %0d cycles of held outputs",
             checked, sent, tokens_seen, held_checked);
    $display(
        "  %0d register accesses (%0d SLVERR), %0d commits (%0d changing both crossings), %0d cut by reset",
        reg_checked, reg_errors_seen, commits, commits_visible, resets_cut);
    $display(
        "  towers with S above 0: %0d saturated, %0d at 1022, %0d floored at 0; %0d estimates limited to 1023, %0d OFFSET alone",
        saturated_kept, below_saturation, floored, limited, offset_only);
    passed = errors == 0 && checked == sent && checked > 0 && tokens_seen > 0 && commits > 0
        && held_checked > 0 && reg_checked > 0;
    if (test == "directed" && !directed_covered()) begin
      $error("the directed crossings missed a case");
      passed = 0;
    end
    if (test == "commit" && commits_visible != commits) begin
      $error("%0d of %0d commits left a crossing unchanged", commits - commits_visible, commits);
      passed = 0;
    end
    if (test == "reset_mid" && resets_cut == 0) passed = 0;
    if (test == "registers" && (reg_errors_seen < 40 || reg_checked < 400)) passed = 0;
    if (passed) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors, %0d of %0d crossings checked", errors, checked, sent);
    $finish;
  end

endmodule
