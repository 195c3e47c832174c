`timescale 1ns / 1ps

module tb;
  import sum_model_pkg::*;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   s_image_valid = 1'b0;
  logic [               `BCP_IMAGE_W-1:0] s_image_towers = '0;
  logic [               `BCP_IMAGE_W-1:0] s_image_raw = '0;
  logic [               `BCP_NUM_POS-1:0] s_image_link_err = '0;
  logic [               `BCP_BUNCH_W-1:0] s_image_bunch = '0;
  logic [                 `BCP_SEQ_W-1:0] s_image_seq = '0;
  logic                                   s_image_token = 1'b0;
  logic [             `BCP_NUM_LINKS-1:0] s_image_zeroed = '0;
  wire                                    m_valid;
  wire  [                 `BCP_COL_W-1:0] m_col;
  wire  [            `BCP_EM_PAIRS_W-1:0] m_em_pairs;
  wire  [           `BCP_HAD_CORES_W-1:0] m_had_core;
  wire  [               `BCP_RINGS_W-1:0] m_em_ring;
  wire  [               `BCP_RINGS_W-1:0] m_had_ring;
  wire  [             `BCP_ROI_COL_W-1:0] m_roi_prev;
  wire  [             `BCP_ROI_COL_W-1:0] m_roi_cur;
  wire  [             `BCP_ROI_COL_W-1:0] m_roi_next;
  wire  [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] m_roi_core;
  wire  [           `BCP_WIN_PER_COL-1:0] m_sat;
  wire  [           `BCP_WIN_PER_COL-1:0] m_link_err;
  wire  [               `BCP_BUNCH_W-1:0] m_bunch;
  wire  [                 `BCP_SEQ_W-1:0] m_seq;
  wire                                    m_token;
  wire  [             `BCP_NUM_LINKS-1:0] m_zeroed;

  always #1.25 clk = ~clk;

  bcp_sum_engine dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_image_valid   (s_image_valid),
      .s_image_towers  (s_image_towers),
      .s_image_raw     (s_image_raw),
      .s_image_link_err(s_image_link_err),
      .s_image_bunch   (s_image_bunch),
      .s_image_seq     (s_image_seq),
      .s_image_token   (s_image_token),
      .s_image_zeroed  (s_image_zeroed),
      .m_valid         (m_valid),
      .m_col           (m_col),
      .m_em_pairs      (m_em_pairs),
      .m_had_core      (m_had_core),
      .m_em_ring       (m_em_ring),
      .m_had_ring      (m_had_ring),
      .m_roi_prev      (m_roi_prev),
      .m_roi_cur       (m_roi_cur),
      .m_roi_next      (m_roi_next),
      .m_roi_core      (m_roi_core),
      .m_sat           (m_sat),
      .m_link_err      (m_link_err),
      .m_bunch         (m_bunch),
      .m_seq           (m_seq),
      .m_token         (m_token),
      .m_zeroed        (m_zeroed)
  );

  // one expected column at a given cycle
  class expect_c;
    longint  cycle;
    image_c  img;
    column_c sums;
  endclass

  class scoreboard_c;
    expect_c pending       [$];
    int      errors             = 0;
    int      columns            = 0;
    int      added              = 0;
    int      raw_differs        = 0;
    int      kinds[string];

    function void add(image_c img, longint image_cycle);
      for (int c = 0; c < COLS; c++) begin
        expect_c x = new();
        x.cycle = image_cycle + 5 + c;
        x.img   = img;
        x.sums  = new();
        x.sums.compute(img, c);
        pending.push_back(x);
        added++;
      end
    endfunction

    function void flush();
      added -= pending.size();
      pending.delete();
    endfunction

    function void report(string what, expect_c x, logic [1023:0] expected, logic [1023:0] seen);
      errors++;
      if (errors <= 20)
        $error(
            "%s mismatch: image %s bunch %0d column %0d: expected %0h seen %0h",
            what,
            x.img.kind,
            x.img.bunch,
            x.sums.col,
            expected,
            seen
        );
    endfunction

    function void check(longint cycle);
      if (pending.size() != 0 && pending[0].cycle < cycle) begin
        $error("column %0d of image %s expected at cycle %0d was never seen", pending[0].sums.col,
               pending[0].img.kind, pending[0].cycle);
        errors++;
        void'(pending.pop_front());
      end
      if (pending.size() != 0 && pending[0].cycle == cycle) begin
        expect_c x = pending.pop_front();
        column_c s = x.sums;
        columns++;
        kinds[x.img.kind]++;
        if (m_valid !== 1'b1 || m_col !== 3'(s.col))
          report("valid/column", x, {s.col, 1'b1}, {m_col, m_valid});
        if (m_em_pairs !== s.pairs_bits()) report("em pairs", x, s.pairs_bits(), m_em_pairs);
        if (m_had_core !== s.had_core_bits()) report("had core", x, s.had_core_bits(), m_had_core);
        if (m_em_ring !== s.em_ring_bits()) report("em ring", x, s.em_ring_bits(), m_em_ring);
        if (m_had_ring !== s.had_ring_bits()) report("had ring", x, s.had_ring_bits(), m_had_ring);
        if (m_roi_prev !== s.rroi_bits(0)) report("raw roi prev", x, s.rroi_bits(0), m_roi_prev);
        if (m_roi_cur !== s.rroi_bits(1)) report("raw roi cur", x, s.rroi_bits(1), m_roi_cur);
        if (m_roi_next !== s.rroi_bits(2)) report("raw roi next", x, s.rroi_bits(2), m_roi_next);
        if (m_roi_core !== s.roi_bits()) report("roi core", x, s.roi_bits(), m_roi_core);
        if (s.roi_bits() != s.rroi_bits(1) [14+:224]) raw_differs++;
        if (m_sat !== s.sat_bits()) report("saturation", x, s.sat_bits(), m_sat);
        if (m_link_err !== s.err_bits()) report("link error", x, s.err_bits(), m_link_err);
        if (m_bunch !== 12'(x.img.bunch) || m_seq !== 10'(x.img.seq) || m_token !== x.img.token
            || m_zeroed !== 12'(x.img.zeroed))
          report("tags", x, {x.img.bunch[11:0], x.img.seq[9:0], x.img.token, x.img.zeroed[11:0]}, {
                 m_bunch, m_seq, m_token, m_zeroed});
      end else if (m_valid !== 1'b0) begin
        $error("m_valid %b at cycle %0d with no column expected", m_valid, cycle);
        errors++;
      end
    endfunction
  endclass

  scoreboard_c sb;
  image_gen_c  gen;
  longint      cycle = 0;
  longint      watchdog;
  int unsigned seed;
  int          images;
  int          max_gap;
  int          reset_at;
  string       kinds     [$];
  string       kind_arg;

  // check this cycle's outputs, then drive its inputs
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    if (rst_n) sb.check(cycle);
  endtask

  task automatic scramble();
    for (int i = 0; i < `BCP_IMAGE_W / 32 + 1; i++) begin
      if (32 * i + 31 < `BCP_IMAGE_W) s_image_towers[32*i+:32] = $urandom;
    end
    for (int i = 0; i < `BCP_IMAGE_W / 32 + 1; i++) begin
      if (32 * i + 31 < `BCP_IMAGE_W) s_image_raw[32*i+:32] = $urandom;
    end
    s_image_link_err = {14{$urandom}};
    s_image_bunch = 12'($urandom);
  endtask

  task automatic send(image_c img, int gap);
    s_image_valid    = 1'b1;
    s_image_towers   = img.towers_bits();
    s_image_raw      = img.raw_bits();
    s_image_link_err = img.err_bits();
    s_image_bunch    = 12'(img.bunch);
    s_image_seq      = 10'(img.seq);
    s_image_token    = img.token;
    s_image_zeroed   = 12'(img.zeroed);
    sb.add(img, cycle);
    step();
    s_image_valid = 1'b0;
    // the image is held for ten cycles and may change after that
    for (int i = 1; i < gap; i++) begin
      if (i >= 10) scramble();
      step();
    end
  endtask

  function automatic void split_kinds();
    int start = 0;
    for (int i = 0; i <= kind_arg.len(); i++) begin
      if (i == kind_arg.len() || kind_arg[i] == ",") begin
        if (i > start) kinds.push_back(kind_arg.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("images=%d", images)) images = 40;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 10;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("kinds=%s", kind_arg))
      kind_arg = "random,small,high,full,zero,sparse,plateau,blocks,diagonal,sat_core,sat_ring,edge";
    split_kinds();
    void'($urandom(seed));
    gen = new();
    sb = new();
    watchdog = 200 + images * (max_gap + 10);
    $display("sum_engine bench: seed %0d, %0d images, gaps 10 to %0d", seed, images, max_gap);

    // random state before reset
    scramble();
    repeat (3) step();
    rst_n = 1'b1;
    repeat (2) step();

    for (int n = 0; n < images; n++) begin
      string kind;
      int gap;
      kind = (n < kinds.size()) ? kinds[n] : kinds[gen.rnd(kinds.size())];
      gap  = 10 + gen.rnd(max_gap - 9);
      if (n == reset_at) begin
        // reset in the middle of a sweep, then start afresh
        send(gen.make(kind), 4 + gen.rnd(6));
        rst_n = 1'b0;
        sb.flush();
        step();
        step();
        rst_n = 1'b1;
        step();
      end
      send(gen.make(kind), gap);
    end
    repeat (20) step();

    if (sb.pending.size() != 0) begin
      $error("%0d expected columns never seen", sb.pending.size());
      sb.errors++;
    end
    foreach (sb.kinds[k]) $display("  %s: %0d columns", k, sb.kinds[k]);
    $display("  %0d columns with corrected RoI cores other than the raw ones", sb.raw_differs);
    if (sb.errors == 0 && sb.columns == sb.added && sb.columns >= images * COLS
        && sb.raw_differs > 0) begin
      $display("TEST PASSED (%0d columns checked)", sb.columns);
    end else begin
      $error("TEST FAILED: %0d errors, %0d columns checked", sb.errors, sb.columns);
    end
    $finish;
  end

endmodule
