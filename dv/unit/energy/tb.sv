`timescale 1ns / 1ps

module tb;

  localparam int ENV_PHI = 19;
  localparam int ENV_ETA = 11;
  localparam int NUM_POS = 418;
  localparam int ROWS = 16;
  localparam int COLS = 8;
  localparam int BINS = 25;
  // image in R + 14, sums in R + 35
  localparam int LATENCY = 21;
  localparam int SAT = 1023;
  localparam int ENERGY_BASE = 'h0E000;
  localparam int COS_BASE = 'h0E100;
  localparam int SIN_BASE = 'h0E140;
  localparam int REG_TARGETS = 1;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   img_valid = 1'b0;
  logic [               `BCP_IMAGE_W-1:0] img_towers = '0;
  logic                                   img_token = 1'b0;
  logic [            `BCP_COL_BINS_W-1:0] col_bins = '0;
  wire                                    m_valid;
  wire  [           `BCP_ENERGY_ET_W-1:0] m_et;
  wire  [           `BCP_ENERGY_XY_W-1:0] m_ex;
  wire  [           `BCP_ENERGY_XY_W-1:0] m_ey;
  wire                                    m_sat;
  logic [            `BCP_REG_ADDR_W-1:0] s_reg_addr = '0;
  logic [            `BCP_REG_DATA_W-1:0] s_reg_wdata = '0;
  logic                                   s_reg_write = 1'b0;
  logic                                   s_reg_read = 1'b0;
  logic [                REG_TARGETS-1:0] s_reg_sel = '0;
  wire  [REG_TARGETS*`BCP_REG_DATA_W-1:0] m_reg_rdata;
  wire  [                REG_TARGETS-1:0] m_reg_ack;
  wire  [                REG_TARGETS-1:0] m_reg_err;

  always #1.25 clk = ~clk;

  bcp_energy dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_image_valid   (img_valid),
      .s_image_towers  (img_towers),
      .s_image_token   (img_token),
      .s_col_bin_shadow(col_bins),
      .m_valid         (m_valid),
      .m_et            (m_et),
      .m_ex            (m_ex),
      .m_ey            (m_ey),
      .m_sat           (m_sat),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_write     (s_reg_write),
      .s_reg_read      (s_reg_read),
      .s_reg_sel       (s_reg_sel),
      .m_reg_rdata     (m_reg_rdata),
      .m_reg_ack       (m_reg_ack),
      .m_reg_err       (m_reg_err)
  );

  // environment position of core tower (p, e) in a layer
  function automatic int core_pos(int layer, int p, int e);
    return (layer * ENV_PHI + p + 1) * ENV_ETA + e + 1;
  endfunction

  function automatic bit is_core(int pos);
    int phi = (pos % (ENV_PHI * ENV_ETA)) / ENV_ETA;
    int eta = pos % ENV_ETA;
    return phi >= 1 && phi <= ROWS && eta >= 1 && eta <= COLS;
  endfunction

  function automatic longint floor_div(longint value, longint divisor);
    longint q = value / divisor;
    if (value % divisor != 0 && value < 0) q--;
    return q;
  endfunction

  typedef struct {
    longint et;
    longint ex;
    longint ey;
    bit     sat;
    int     uncounted;
  } sums_t;

  function automatic bit same(sums_t a, sums_t b);
    return a.et == b.et && a.ex == b.ex && a.ey == b.ey && a.sat == b.sat;
  endfunction

  class image_c;
    int unsigned tower         [NUM_POS];
    string       kind;
    bit          token;
    int          gap;
    longint      cycle;
    sums_t       expected_sums;
    int          reset_length;

    function logic [`BCP_IMAGE_W-1:0] bits();
      for (int i = 0; i < NUM_POS; i++) bits[10*i+:10] = tower[i][9:0];
    endfunction

    // spread a row sum over the row's 16 core towers
    function void set_row_sum(int p, int unsigned target);
      int unsigned left = target;
      for (int k = 0; k < 2 * COLS; k++) begin
        int unsigned share = (left > SAT) ? SAT : left;
        tower[core_pos(k%2, p, k/2)] = share;
        left -= share;
      end
    endfunction
  endclass

  // tables of the energy region, shadow and active
  class model_c;
    int unsigned cut_shadow[BINS] [2];
    int          cos_shadow[ROWS];
    int          sin_shadow[ROWS];
    int unsigned bin_shadow[COLS];
    int unsigned cut_active[BINS] [2];
    int          cos_active[ROWS];
    int          sin_active[ROWS];
    int unsigned bin_active[COLS];

    function void reset();
      for (int b = 0; b < BINS; b++) cut_shadow[b] = '{0, 0};
      for (int p = 0; p < ROWS; p++) begin
        cos_shadow[p] = 0;
        sin_shadow[p] = 0;
      end
      for (int c = 0; c < COLS; c++) bin_shadow[c] = c;
      commit();
    endfunction

    function model_c committed();
      model_c next = new();
      next.cut_shadow = cut_shadow;
      next.cos_shadow = cos_shadow;
      next.sin_shadow = sin_shadow;
      next.bin_shadow = bin_shadow;
      next.commit();
      return next;
    endfunction

    function void commit();
      cut_active = cut_shadow;
      cos_active = cos_shadow;
      sin_active = sin_shadow;
      bin_active = bin_shadow;
    endfunction

    // the energy sums of the specification, tower by tower
    function sums_t sums(image_c img);
      longint row[ROWS];
      longint x = 0, y = 0;
      sums_t s;
      s.et = 0;
      s.sat = 0;
      s.uncounted = 0;
      for (int p = 0; p < ROWS; p++) begin
        row[p] = 0;
        for (int e = 0; e < COLS; e++)
        for (int layer = 0; layer < 2; layer++) begin
          int unsigned t = img.tower[core_pos(layer, p, e)];
          if (t == SAT) s.sat = 1;
          if (t >= cut_active[bin_active[e]][layer]) row[p] += t;
          else if (t != 0) s.uncounted++;
        end
        s.et += row[p];
        x += cos_active[p] * row[p];
        y += sin_active[p] * row[p];
      end
      s.ex = floor_div(x, 1024);
      s.ey = floor_div(y, 1024);
      return s;
    endfunction

    function int weight_value(int unsigned field);
      return (field >= 2048) ? int'(field) - 4096 : int'(field);
    endfunction

    // expected answer to a register access; a write changes the shadow
    function void reg_expect(bit write, int unsigned byte_addr, int unsigned data,
                             output int unsigned expected, output bit expected_err);
      int unsigned offset = byte_addr - ENERGY_BASE;
      expected = 0;
      expected_err = 0;
      if (offset % 4 == 0 && offset / 4 < BINS) begin
        int b = offset / 4;
        if (write) cut_shadow[b] = '{data & 'h3ff, (data >> 16) & 'h3ff};
        else expected = cut_shadow[b][0] | (cut_shadow[b][1] << 16);
      end else if (byte_addr >= COS_BASE && byte_addr < COS_BASE + 4 * ROWS) begin
        int p = (byte_addr - COS_BASE) / 4;
        if (write) cos_shadow[p] = weight_value(data & 'hfff);
        else expected = cos_shadow[p] & 'hfff;
      end else if (byte_addr >= SIN_BASE && byte_addr < SIN_BASE + 4 * ROWS) begin
        int p = (byte_addr - SIN_BASE) / 4;
        if (write) sin_shadow[p] = weight_value(data & 'hfff);
        else expected = sin_shadow[p] & 'hfff;
      end else expected_err = 1;
    endfunction
  endclass

  model_c m = new();

  // output checks, every cycle
  image_c expected_q         [$];
  int     errors = 0;
  int     checked = 0;
  int     sent = 0;
  int     sat_seen = 0;
  int     negative_seen = 0;
  int     positive_seen = 0;
  int     uncounted_seen = 0;
  int     token_seen = 0;
  int     resets_cut = 0;
  longint cycle = 0;
  longint watchdog;
  event   tick;

  function automatic void check_outputs();
    if (expected_q.size() != 0 && expected_q[0].cycle < cycle) begin
      errors++;
      $error("sums of the %s crossing expected at cycle %0d were never seen", expected_q[0].kind,
             expected_q[0].cycle);
      void'(expected_q.pop_front());
    end
    if (expected_q.size() != 0 && expected_q[0].cycle == cycle) begin
      image_c img = expected_q.pop_front();
      sums_t  s = img.expected_sums;
      checked++;
      if (m_valid !== 1'b1 || m_et !== 18'(s.et) || m_ex !== 20'(s.ex) || m_ey !== 20'(s.ey)
          || m_sat !== s.sat) begin
        errors++;
        if (errors <= 20)
          $error(
              "%s crossing%s at cycle %0d: expected ET %0d Ex %0d Ey %0d sat %0d, seen valid %b ET %0d Ex %0d Ey %0d sat %b",
              img.kind,
              img.token ? " (token)" : "",
              cycle,
              s.et,
              s.ex,
              s.ey,
              s.sat,
              m_valid,
              m_et,
              $signed(
                  m_ex
              ),
              $signed(
                  m_ey
              ),
              m_sat
          );
      end
      sat_seen += s.sat;
      if (s.ex < 0 || s.ey < 0) negative_seen++;
      if (s.ex > 0 || s.ey > 0) positive_seen++;
      token_seen += img.token;
      uncounted_seen += (s.uncounted != 0);
    end else if (m_valid !== 1'b0) begin
      errors++;
      $error("m_valid %b at cycle %0d with no crossing due", m_valid, cycle);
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

  // images

  function automatic int unsigned rnd(int unsigned range);
    return $urandom % range;
  endfunction

  // images of every kind the bench uses, drawn from the calling thread
  class image_gen_c;
    int unsigned edge_values[6] = '{0, 1, 2, 1021, 1022, SAT};
    string kinds[$] = '{
        "random",
        "small",
        "sparse",
        "near_cut",
        "high",
        "full",
        "zero",
        "rows",
        "edges",
        "one_sat",
        "big_rows",
        "env_only"
    };

    function int unsigned rnd(int unsigned range);
      return $urandom % range;
    endfunction

    function int unsigned near(int unsigned cut);
      int unsigned value = cut + rnd(3);
      value = (value == 0) ? 0 : value - 1;
      return (value > SAT) ? SAT : value;
    endfunction

    // near_cut towers sit next to the cuts that the model holds active
    function image_c make(string kind, model_c model);
      image_c img = new();
      img.kind = kind;
      for (int i = 0; i < NUM_POS; i++) begin
        // the environment carries traffic that must never be counted
        img.tower[i] = (rnd(8) == 0) ? SAT : rnd(1024);
        if (is_core(i) || kind == "zero") img.tower[i] = 0;
      end
      for (int p = 0; p < ROWS; p++)
      for (int e = 0; e < COLS; e++)
      for (int layer = 0; layer < 2; layer++) begin
        int pos = core_pos(layer, p, e);
        int unsigned cut = model.cut_active[model.bin_active[e]][layer];
        case (kind)
          "random": img.tower[pos] = (rnd(1024) == 0) ? SAT : rnd(SAT);
          "small": img.tower[pos] = rnd(16);
          "sparse": img.tower[pos] = (rnd(10) == 0) ? rnd(1024) : 0;
          "near_cut": img.tower[pos] = (rnd(4) == 0) ? rnd(SAT) : near(cut);
          "high": img.tower[pos] = 1000 + rnd(SAT - 1000);
          "full": img.tower[pos] = SAT;
          "rows":
          img.tower[pos] = (e == p % COLS || e == (p + 3) % COLS) ? 500 + rnd(523) : rnd(300);
          "edges": img.tower[pos] = edge_values[rnd(6)];
          default: ;
        endcase
      end
      if (kind == "one_sat") img.tower[core_pos(rnd(2), rnd(ROWS), rnd(COLS))] = SAT;
      if (kind == "big_rows") for (int p = 0; p < ROWS; p++) img.set_row_sum(p, 8192 + rnd(8177));
      return img;
    endfunction

    function image_c any(model_c model);
      return make(kinds[rnd(kinds.size())], model);
    endfunction
  endclass

  image_gen_c gen = new();

  function automatic image_c make_image(string kind);
    return gen.make(kind, m);
  endfunction

  function automatic image_c random_image();
    return gen.any(m);
  endfunction

  // one image, then idle cycles up to its gap
  task automatic send(image_c img);
    if (img.token) m.commit();
    img.expected_sums = m.sums(img);
    img.cycle = cycle + LATENCY;
    expected_q.push_back(img);
    sent++;
    img_valid  = 1'b1;
    img_towers = img.bits();
    img_token  = img.token;
    step();
    img_valid = 1'b0;
    img_token = 1'($urandom);
    for (int i = 1; i < img.gap; i++) begin
      // the read needs the image for eight cycles only, so it changes after them
      if (i >= COLS) img_towers = {131{$urandom}};
      step();
    end
  endtask

  `include "bcp_reg_master.svh"

  int reg_checked = 0;

  task automatic reg_check(bit write, int unsigned byte_addr, int unsigned data);
    int unsigned expected;
    bit expected_err;
    m.reg_expect(write, byte_addr, data, expected, expected_err);
    reg_check_access(0, write, byte_addr, data, expected, expected_err);
    reg_checked++;
  endtask

  // register accesses queued by the tests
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

    function int unsigned cut_addr(int b);
      return ENERGY_BASE + 4 * b;
    endfunction

    function int unsigned stray_bits();
      return ($urandom % 3 == 0) ? $urandom : 0;
    endfunction

    function void write_cut(int b, int unsigned em_cut, int unsigned had_cut);
      int unsigned stray = stray_bits() & 'hfc00fc00;
      reg_op(1, cut_addr(b), em_cut | (had_cut << 16) | stray);
      if ($urandom % 4 == 0) reg_op(0, cut_addr(b), 0);
    endfunction

    function void write_weight(bit sine, int p, int value);
      int unsigned stray = stray_bits() & 'hfffff000;
      reg_op(1, (sine ? SIN_BASE : COS_BASE) + 4 * p, (value & 'hfff) | stray);
      if ($urandom % 4 == 0) reg_op(0, (sine ? SIN_BASE : COS_BASE) + 4 * p, 0);
    endfunction

    function void read_all();
      for (int b = 0; b < BINS; b++) reg_op(0, cut_addr(b), 0);
      for (int p = 0; p < ROWS; p++) begin
        reg_op(0, COS_BASE + 4 * p, 0);
        reg_op(0, SIN_BASE + 4 * p, 0);
      end
    endfunction

    function void unlisted();
      int unsigned offsets[$] = '{
          'h064,
          'h068 + 4 * rnd(38),
          'h0fc,
          'h180,
          'h184 + 4 * rnd(926),
          'hffc
      };
      foreach (offsets[i]) reg_op(rnd(2), ENERGY_BASE + offsets[i], $urandom);
    endfunction

    function int random_weight();
      case ($urandom % 6)
        0: return -2048;
        1: return 2047;
        2: return (rnd(2) == 0) ? -1 : 1;
        default: return int'(rnd(4096)) - 2048;
      endcase
    endfunction

    function int unsigned random_cut();
      case ($urandom % 6)
        0: return 0;
        1: return 1;
        2: return SAT;
        3: return rnd(1024);
        default: return rnd(400);
      endcase
    endfunction

    function void new_tables();
      for (int b = 0; b < BINS; b++) if (rnd(2)) write_cut(b, random_cut(), random_cut());
      for (int p = 0; p < ROWS; p++) begin
        write_weight(0, p, random_weight());
        write_weight(1, p, random_weight());
      end
      if (rnd(3) == 0) unlisted();
    endfunction
  endclass

  reg_plan_c plan = new();

  // column bins, driven as the decision engine's shadow would be
  task automatic set_bins(int unsigned bin_list[COLS]);
    for (int c = 0; c < COLS; c++) begin
      m.bin_shadow[c]  = bin_list[c];
      col_bins[5*c+:5] = 5'(bin_list[c]);
    end
  endtask

  task automatic random_bins();
    int unsigned bin_list[COLS];
    for (int c = 0; c < COLS; c++) bin_list[c] = rnd(BINS);
    set_bins(bin_list);
  endtask

  // crossings sent by one worker, queued ones first, random ones while running
  bit     xing_run = 0;
  bit     xing_busy = 0;
  int     max_gap;
  image_c xing_queue    [$];

  // a reset right after an image's gap: a crossing still in flight produces
  // nothing, and the tables return to zero
  task automatic reset_now(int length);
    longint reset_cycle = cycle;
    rst_n = 1'b0;
    img_towers = {131{$urandom}};
    while (expected_q.size() != 0 && expected_q[$].cycle > reset_cycle) begin
      void'(expected_q.pop_back());
      sent--;
      resets_cut++;
    end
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
        img = random_image();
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

  // register accesses run by their own worker beside the crossings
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

  // a commit as control makes it: no shadow change from before the token
  // crossing until its sums have left
  int commits = 0;
  int commits_visible = 0;

  task automatic commit(image_c prior, image_c token_img, int gap_prior, int gap_token);
    sums_t old_prior, new_prior, old_token, new_token;
    model_c next;
    reg_wait();
    xing_drain();
    next = m.committed();
    old_prior = m.sums(prior);
    old_token = m.sums(token_img);
    new_prior = next.sums(prior);
    new_token = next.sums(token_img);
    if (!same(old_prior, new_prior) && !same(old_token, new_token)) commits_visible++;
    commits++;
    queue(prior, gap_prior);
    queue(token_img, gap_token, 1);
    // reads go on while the commit is pending
    repeat (rnd(4)) plan.reg_op(0, ENERGY_BASE + 4 * rnd(BINS + 64), 0);
    reg_wait();
    xing_drain();
    while (expected_q.size() != 0) step();
    repeat (10) step();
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

  task automatic test_saturated();
    int weights[4][2] = '{'{-2048, 2047}, '{2047, -2048}, '{-2048, -2048}, '{2047, 2047}};
    for (int b = 0; b < BINS; b++) plan.write_cut(b, b % 3 == 0 ? SAT : 0, b % 2 == 0 ? SAT : 1);
    random_bins();
    for (int w = 0; w < 4; w++) begin
      image_c prior = make_image("full"), token_img = make_image("full");
      for (int p = 0; p < ROWS; p++) begin
        plan.write_weight(0, p, weights[w][0]);
        plan.write_weight(1, p, weights[w][1]);
      end
      if (w == 0) begin
        // every tower counts whatever its cut, so these follow from the
        // specification alone: 256 x 1023, and 2047 x 261 888 / 1024 rounded down
        sums_t s;
        reg_wait();
        s = m.committed().sums(token_img);
        check_value("ET of a full core", s.et, 261888);
        check_value("Ex at -2048", s.ex, -523776);
        check_value("Ey at 2047", s.ey, 523520);
        check_value("saturation", s.sat, 1);
      end
      commit(prior, token_img, 10, 10);
      queue(make_image("full"), 10);
      queue(make_image("env_only"), 10);
      queue(make_image("one_sat"), 10);
      queue(make_image("full"), 10);
      xing_drain();
    end
    // alternating signs from row to row
    for (int p = 0; p < ROWS; p++) begin
      plan.write_weight(0, p, (p % 2) ? 2047 : -2048);
      plan.write_weight(1, p, (p % 3) ? -2048 : 2047);
    end
    commit(make_image("full"), make_image("full"), 10, 10);
    queue(make_image("full"), 10);
    xing_drain();
  endtask

  task automatic test_negative_weight();
    for (int b = 0; b < BINS; b++) plan.write_cut(b, 0, 0);
    for (int n = 0; n < 6; n++) begin
      image_c prior = make_image("big_rows"), token_img = make_image("big_rows");
      for (int p = 0; p < ROWS; p++) begin
        int cos_value = (n == 0) ? -1 : (n == 1) ? -2048 : -1 - int'(rnd(2048));
        int sin_value = (n < 2 || rnd(2)) ? -1 - int'(rnd(2048)) : int'(rnd(2048));
        plan.write_weight(0, p, cos_value);
        plan.write_weight(1, p, sin_value);
      end
      // exact edges of the unsigned range: 8192 and the largest row sum
      prior.set_row_sum(n % ROWS, 8192);
      token_img.set_row_sum(n % ROWS, 16368);
      token_img.set_row_sum((n + 5) % ROWS, 8192);
      commit(prior, token_img, 10, 10 + rnd(3));
      repeat (3) queue(make_image("big_rows"), 10);
      queue(make_image("full"), 10);
      xing_drain();
    end
  endtask

  task automatic test_noise_cuts();
    int unsigned cut_values[3] = '{0, 1, SAT};
    for (int n = 0; n < 9; n++) begin
      int unsigned bin_list[COLS];
      int unsigned order[$];
      for (int b = 0; b < BINS; b++) order.push_back(b);
      order.shuffle();
      for (int c = 0; c < COLS; c++) bin_list[c] = order[c];
      if (n == 0) begin
        bin_list[0] = 0;
        bin_list[7] = 24;
      end
      // every pair of em and hadronic cuts over the columns, other bins random
      for (int b = 0; b < BINS; b++) plan.write_cut(b, plan.random_cut(), plan.random_cut());
      for (int c = 0; c < COLS; c++)
      plan.write_cut(bin_list[c], cut_values[(n+c)%3], cut_values[(n/3+c)%3]);
      for (int p = 0; p < ROWS; p++) begin
        plan.write_weight(0, p, plan.random_weight());
        plan.write_weight(1, p, plan.random_weight());
      end
      set_bins(bin_list);
      commit(make_image("edges"), make_image("edges"), 10, 10);
      queue(make_image("edges"), 10);
      // drawn next to the cuts now active
      queue(make_image("near_cut"), 10);
      queue(make_image("small"), 11);
      queue(make_image("edges"), 10);
      xing_drain();
    end
  endtask


  // weights and cuts change for every row, with towers in every row of
  // the crossings before and at the token
  task automatic test_commit_rows();
    for (int n = 0; n < epochs; n++) begin
      int unsigned bin_list[COLS];
      xing_run = 1;
      for (int b = 0; b < BINS; b++) plan.write_cut(b, rnd(450), rnd(450));
      reg_wait();
      for (int p = 0; p < ROWS; p++) begin
        int cos_value, sin_value;
        do cos_value = plan.random_weight(); while (cos_value == m.cos_shadow[p]);
        do sin_value = plan.random_weight(); while (sin_value == m.sin_shadow[p]);
        plan.write_weight(0, p, cos_value);
        plan.write_weight(1, p, sin_value);
      end
      for (int c = 0; c < COLS; c++) bin_list[c] = rnd(BINS);
      set_bins(bin_list);
      reg_wait();
      xing_run = 0;
      commit(make_image("rows"), make_image("rows"), 10 + ((n % 3 == 2) ? rnd(4) : 0), 10);
      queue(make_image("rows"), 10);
      xing_drain();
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
      commit(random_image(), random_image(), 10 + rnd(max_gap - 9), 10 + rnd(max_gap - 9));
    end
  endtask

  // reset a chosen number of cycles after an image, with its predecessor
  // still in the multipliers
  task automatic reset_at(int offset, int length, bit token);
    image_c second = make_image("rows");
    reg_wait();
    xing_drain();
    queue(make_image("random"), 10);
    second.reset_length = length;
    queue(second, offset, token);
    xing_drain();
  endtask

  task automatic test_reset_mid();
    int offsets[$] = '{1, 2, 7, 8, 9, 10, 12, 16, 17, 18, 19, 20, 21};
    foreach (offsets[i]) begin
      plan.new_tables();
      random_bins();
      commit(make_image("rows"), make_image("random"), 10, 10);
      plan.new_tables();
      reset_at(offsets[i], 1 + rnd(3), offsets[i] % 2);
      // tables read zero and weigh nothing after the reset
      if (i % 3 == 0) plan.read_all();
      queue(make_image("rows"), 10);
      queue(make_image("random"), 10);
      reg_wait();
      xing_drain();
      while (expected_q.size() != 0) step();
    end
    // token crossings cut short before and after their weight copy
    plan.new_tables();
    reset_at(4, 1, 1);
    queue(make_image("rows"), 10);
    xing_drain();
    plan.new_tables();
    reset_at(11, 2, 1);
    queue(make_image("rows"), 10);
    xing_drain();
    plan.read_all();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 4;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 10;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));
    watchdog = 40000 + epochs * 20000;
    $display("energy bench: test %s, seed %0d, %0d epochs, gaps 10 to %0d", test, seed, epochs,
             max_gap);

    m.reset();
    set_bins('{0, 1, 2, 3, 4, 5, 6, 7});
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
      "saturated": test_saturated();
      "negative_weight": test_negative_weight();
      "noise_cuts": test_noise_cuts();
      "commit_rows": test_commit_rows();
      "reset_mid": test_reset_mid();
      "random": test_random();
      default: $fatal(1, "unknown test %s", test);
    endcase
    reg_wait();
    xing_drain();
    while (expected_q.size() != 0) step();
    repeat (30) step();

    $display(
        "  %0d crossings checked of %0d sent (%0d with the token, %0d saturated, %0d with a negative and %0d with a positive Ex or Ey)",
        checked, sent, token_seen, sat_seen, negative_seen, positive_seen);
    $display(
        "  %0d register accesses, %0d commits (%0d changing the sums of both crossings), %0d crossings with towers under their cut, %0d cut by reset",
        reg_checked, commits, commits_visible, uncounted_seen, resets_cut);
    if (test == "commit_rows" && commits_visible != commits) begin
      errors++;
      $error("%0d of %0d commits left a crossing's sums unchanged", commits - commits_visible,
             commits);
    end
    if (errors == 0 && checked == sent && checked > 0 && token_seen > 0 && commits > 0
        && (test == "reset_mid" || negative_seen > 0 && positive_seen > 0)
        && (test != "reset_mid" || resets_cut > 0)
        && (test != "noise_cuts" && test != "random" || uncounted_seen > 0)) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d of %0d crossings checked", errors, checked, sent);
    end
    $finish;
  end

endmodule
