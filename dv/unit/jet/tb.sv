`timescale 1ns / 1ps

module tb;
  import sum_model_pkg::*;

  localparam int SETS = 8;
  localparam int BINS = 25;
  localparam int JETS = 8;
  localparam int GROUPS = 32;
  localparam int MULT_MAX = 7;
  localparam int ET_SAT = 32767;
  localparam int THR_RESET = 'h7fff;
  localparam int JET_BASE = 'h0C000;
  localparam int SIZE_ADDR = 'h0C400;
  localparam int COL_BIN_BASE = 'h09010;
  // image in the cycle of R + 18, sorted jets in R + 39
  localparam int LATENCY = 21;
  // register bus targets
  localparam int DEC_TARGET = 0;
  localparam int JET_TARGET = 1;
  localparam int REG_TARGETS = 2;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   commit_pending = 1'b0;
  logic                                   img_valid = 1'b0;
  logic [               `BCP_IMAGE_W-1:0] img_towers = '0;
  logic [               `BCP_IMAGE_W-1:0] img_raw = '0;
  logic [               `BCP_NUM_POS-1:0] img_link_err = '0;
  logic                                   img_token = 1'b0;
  wire                                    se_valid;
  wire  [                 `BCP_COL_W-1:0] se_col;
  wire  [            `BCP_EM_PAIRS_W-1:0] se_em_pairs;
  wire  [           `BCP_HAD_CORES_W-1:0] se_had_core;
  wire  [               `BCP_RINGS_W-1:0] se_em_ring;
  wire  [               `BCP_RINGS_W-1:0] se_had_ring;
  wire  [             `BCP_ROI_COL_W-1:0] se_roi_prev;
  wire  [             `BCP_ROI_COL_W-1:0] se_roi_cur;
  wire  [             `BCP_ROI_COL_W-1:0] se_roi_next;
  wire  [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] se_roi_core;
  wire  [           `BCP_WIN_PER_COL-1:0] se_sat;
  wire  [           `BCP_WIN_PER_COL-1:0] se_link_err;
  wire  [               `BCP_BUNCH_W-1:0] se_bunch;
  wire  [                 `BCP_SEQ_W-1:0] se_seq;
  wire                                    se_token;
  wire  [             `BCP_NUM_LINKS-1:0] se_zeroed;
  wire                                    dec_valid;
  wire  [                 `BCP_COL_W-1:0] dec_col;
  wire  [                `BCP_HITS_W-1:0] dec_hits;
  wire  [           `BCP_WIN_PER_COL-1:0] dec_tau;
  wire  [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] dec_em_et;
  wire  [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] dec_tau_et;
  wire  [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] dec_roi;
  wire  [           `BCP_WIN_PER_COL-1:0] dec_local_max;
  wire  [           `BCP_WIN_PER_COL-1:0] dec_sat;
  wire  [           `BCP_WIN_PER_COL-1:0] dec_link_err;
  wire  [               `BCP_BUNCH_W-1:0] dec_bunch;
  wire  [                 `BCP_SEQ_W-1:0] dec_seq;
  wire                                    dec_token;
  wire  [          `BCP_ZEROED_ALL_W-1:0] dec_zeroed;
  wire  [            `BCP_COL_BINS_W-1:0] col_bin_shadow;
  wire                                    obj_valid;
  wire  [             `BCP_OBJECTS_W-1:0] obj_words;
  wire  [               `BCP_MULTS_W-1:0] obj_mults;
  wire                                    obj_overflow;
  wire  [               `BCP_BUNCH_W-1:0] obj_bunch;
  wire  [                 `BCP_SEQ_W-1:0] obj_seq;
  wire                                    obj_token;
  wire  [          `BCP_ZEROED_ALL_W-1:0] obj_zeroed;
  wire                                    m_valid;
  wire  [                `BCP_JETS_W-1:0] m_jets;
  wire  [           `BCP_JET_MULTS_W-1:0] m_mults;
  wire                                    m_overflow;
  logic [            `BCP_REG_ADDR_W-1:0] s_reg_addr = '0;
  logic [            `BCP_REG_DATA_W-1:0] s_reg_wdata = '0;
  logic                                   s_reg_write = 1'b0;
  logic                                   s_reg_read = 1'b0;
  logic [                REG_TARGETS-1:0] s_reg_sel = '0;
  wire  [REG_TARGETS*`BCP_REG_DATA_W-1:0] m_reg_rdata;
  wire  [                REG_TARGETS-1:0] m_reg_ack;
  wire  [                REG_TARGETS-1:0] m_reg_err;

  always #1.25 clk = ~clk;

  bcp_sum_engine u_sum_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_image_valid   (img_valid),
      .s_image_towers  (img_towers),
      .s_image_raw     (img_raw),
      .s_image_link_err(img_link_err),
      .s_image_bunch   (12'd0),
      .s_image_seq     (10'd0),
      .s_image_token   (img_token),
      .s_image_zeroed  (12'd0),
      .m_valid         (se_valid),
      .m_col           (se_col),
      .m_em_pairs      (se_em_pairs),
      .m_had_core      (se_had_core),
      .m_em_ring       (se_em_ring),
      .m_had_ring      (se_had_ring),
      .m_roi_prev      (se_roi_prev),
      .m_roi_cur       (se_roi_cur),
      .m_roi_next      (se_roi_next),
      .m_roi_core      (se_roi_core),
      .m_sat           (se_sat),
      .m_link_err      (se_link_err),
      .m_bunch         (se_bunch),
      .m_seq           (se_seq),
      .m_token         (se_token),
      .m_zeroed        (se_zeroed)
  );

  bcp_decision u_decision (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_valid         (se_valid),
      .s_col           (se_col),
      .s_em_pairs      (se_em_pairs),
      .s_had_core      (se_had_core),
      .s_em_ring       (se_em_ring),
      .s_had_ring      (se_had_ring),
      .s_roi_prev      (se_roi_prev),
      .s_roi_cur       (se_roi_cur),
      .s_roi_next      (se_roi_next),
      .s_roi_core      (se_roi_core),
      .s_sat           (se_sat),
      .s_link_err      (se_link_err),
      .s_bunch         (se_bunch),
      .s_seq           (se_seq),
      .s_token         (se_token),
      .s_zeroed        (se_zeroed),
      .commit_pending  (commit_pending),
      .s_concentration ('0),
      .s_width         ('0),
      .s_had_fraction  ('0),
      .s_strip_sat     ('0),
      .s_strip_link_err('0),
      .s_strip_zeroed  ('0),
      .m_valid         (dec_valid),
      .m_col           (dec_col),
      .m_hits          (dec_hits),
      .m_tau           (dec_tau),
      .m_em_et         (dec_em_et),
      .m_tau_et        (dec_tau_et),
      .m_roi           (dec_roi),
      .m_local_max     (dec_local_max),
      .m_sat           (dec_sat),
      .m_link_err      (dec_link_err),
      .m_bunch         (dec_bunch),
      .m_seq           (dec_seq),
      .m_token         (dec_token),
      .m_zeroed        (dec_zeroed),
      .m_col_bin_shadow(col_bin_shadow),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_write     (s_reg_write),
      .s_reg_read      (s_reg_read),
      .s_reg_sel       (s_reg_sel[DEC_TARGET]),
      .m_reg_rdata     (m_reg_rdata[DEC_TARGET*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack       (m_reg_ack[DEC_TARGET]),
      .m_reg_err       (m_reg_err[DEC_TARGET])
  );



  bcp_object_sel u_object_sel (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (dec_valid),
      .s_col      (dec_col),
      .s_hits     (dec_hits),
      .s_tau      (dec_tau),
      .s_em_et    (dec_em_et),
      .s_tau_et   (dec_tau_et),
      .s_roi      (dec_roi),
      .s_local_max(dec_local_max),
      .s_sat      (dec_sat),
      .s_link_err (dec_link_err),
      .s_bunch    (dec_bunch),
      .s_seq      (dec_seq),
      .s_token    (dec_token),
      .s_zeroed   (dec_zeroed),
      .m_valid    (obj_valid),
      .m_objects  (obj_words),
      .m_mults    (obj_mults),
      .m_overflow (obj_overflow),
      .m_bunch    (obj_bunch),
      .m_seq      (obj_seq),
      .m_token    (obj_token),
      .m_zeroed   (obj_zeroed)
  );

  bcp_jet dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_sums_valid    (se_valid),
      .s_sums_col      (se_col),
      .s_em_ring       (se_em_ring),
      .s_had_ring      (se_had_ring),
      .s_roi_core      (se_roi_core),
      .s_sat           (se_sat),
      .s_link_err      (se_link_err),
      .s_sums_token    (se_token),
      .s_dec_valid     (dec_valid),
      .s_dec_col       (dec_col),
      .s_local_max     (dec_local_max),
      .s_col_bin_shadow(col_bin_shadow),
      .commit_pending  (commit_pending),
      .m_valid         (m_valid),
      .m_jets          (m_jets),
      .m_mults         (m_mults),
      .m_overflow      (m_overflow),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_write     (s_reg_write),
      .s_reg_read      (s_reg_read),
      .s_reg_sel       (s_reg_sel[JET_TARGET]),
      .m_reg_rdata     (m_reg_rdata[JET_TARGET*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack       (m_reg_ack[JET_TARGET]),
      .m_reg_err       (m_reg_err[JET_TARGET])
  );

  // one crossing, every window worked out from the image as the specification defines it
  class xing_c;
    image_c      img;
    string       kind;
    bit          token;
    int          reset_at                   = -1;
    int unsigned roi          [WINS][COLS];
    int unsigned jet_et       [WINS][COLS];
    bit          sat          [WINS][COLS];
    bit          err          [WINS][COLS];
    bit          local_max    [WINS][COLS];
    // local maximum by the same rule on the corrected cores, which the unit must not use
    bit          corrected_max[WINS][COLS];

    // declustering rule on the raw or the corrected RoI cores
    function bit max_at(bit raw, int p, int e);
      int unsigned around[3][3];
      for (int dp = -1; dp <= 1; dp++)
      for (int de = -1; de <= 1; de++)
      around[dp+1][de+1] = raw ? img.rroi(p + dp, e + de) : img.roi(p + dp, e + de);
      return around[1][1] > around[2][0] && around[1][1] > around[2][1] &&
          around[1][1] > around[2][2] && around[1][1] > around[1][2] &&
          around[1][1] >= around[0][0] && around[1][1] >= around[0][1] &&
          around[1][1] >= around[0][2] && around[1][1] >= around[1][0];
    endfunction

    function new(image_c image);
      img  = image;
      kind = image.kind;
      for (int p = 0; p < WINS; p++)
        for (int e = 0; e < COLS; e++) begin
          int unsigned em_ring = 0, had_ring = 0;
          int unsigned centre = img.roi(p, e);
          sat[p][e] = 0;
          err[p][e] = 0;
          for (int dp = -1; dp <= 2; dp++)
          for (int de = -1; de <= 2; de++) begin
            if (dp < 0 || dp > 1 || de < 0 || de > 1) begin
              em_ring += img.em(p + dp, e + de);
              had_ring += img.had(p + dp, e + de);
            end
            for (int layer = 0; layer < 2; layer++) begin
              int i = image_c::pos(layer, p + dp, e + de);
              if (img.tower[i] == TOWER_SAT) sat[p][e] = 1;
              if (img.link_err[i]) err[p][e] = 1;
            end
          end
          roi[p][e] = centre;
          jet_et[p][e] = centre + em_ring + had_ring;
          local_max[p][e] = max_at(1, p, e);
          corrected_max[p][e] = max_at(0, p, e);
        end
    endfunction
  endclass

  // expected output of one crossing
  class result_c;
    longint             cycle;
    xing_c              x;
    bit          [31:0] jets      [JETS];
    int unsigned        mults     [SETS];
    bit                 overflow;
    int                 jet_count;
  endclass

  // register and threshold model
  class model_c;
    int unsigned shadow        [BINS] [SETS];
    bit          size_shadow   [SETS];
    int unsigned col_bin_shadow[COLS];
    int unsigned active        [COLS] [SETS];
    bit          active_size   [SETS];
    int unsigned active_bin    [COLS];

    function void reset();
      for (int j = 0; j < SETS; j++) begin
        for (int b = 0; b < BINS; b++) shadow[b][j] = THR_RESET;
        for (int c = 0; c < COLS; c++) active[c][j] = THR_RESET;
        size_shadow[j] = 0;
        active_size[j] = 0;
      end
      for (int c = 0; c < COLS; c++) begin
        col_bin_shadow[c] = c;
        active_bin[c] = c;
      end
    endfunction

    function void commit();
      for (int c = 0; c < COLS; c++)
      for (int j = 0; j < SETS; j++) active[c][j] = shadow[col_bin_shadow[c]][j];
      active_size = size_shadow;
      active_bin  = col_bin_shadow;
    endfunction

    function int unsigned compared(xing_c x, int p, int e, int j);
      return active_size[j] ? x.roi[p][e] : x.jet_et[p][e];
    endfunction

    function bit passes(xing_c x, int p, int e, int j);
      return x.sat[p][e] || compared(x, p, e, j) > active[e][j];
    endfunction

    // hits, one jet per group, sorted by key with ties to the lower group
    function result_c evaluate(xing_c x);
      result_c r = new();
      int unsigned key_of[$];
      int group_of[$];
      bit [31:0] word_of[$];
      r.x = x;
      for (int j = 0; j < SETS; j++) r.mults[j] = 0;
      for (int g = 0; g < GROUPS; g++) begin
        int gi = g % 8, gj = g / 8;
        for (int e = 2 * gj; e < 2 * gj + 2; e++)
        for (int p = 2 * gi; p < 2 * gi + 2; p++) begin
          bit [7:0] hits = 0;
          if (!x.local_max[p][e]) continue;
          for (int j = 0; j < SETS; j++) hits[j] = passes(x, p, e, j);
          for (int j = 0; j < SETS; j++) r.mults[j] += hits[j];
          if (hits != 0) begin
            int unsigned key = x.sat[p][e] ? ET_SAT : x.jet_et[p][e];
            bit [31:0] word = p | (e << 4) | (key << 7) | (32'(hits) << 22)
                | (32'(x.sat[p][e]) << 30) | (32'(x.err[p][e]) << 31);
            int at = key_of.size();
            while (at > 0 && key_of[at-1] < key) at--;
            key_of.insert(at, key);
            group_of.insert(at, g);
            word_of.insert(at, word);
          end
        end
      end
      r.jet_count = key_of.size();
      for (int k = 0; k < JETS; k++) r.jets[k] = (k < key_of.size()) ? word_of[k] : 0;
      r.overflow = key_of.size() > JETS;
      for (int j = 0; j < SETS; j++) if (r.mults[j] > MULT_MAX) r.mults[j] = MULT_MAX;
      return r;
    endfunction

    // expected answer to a jet register access, where a refused write changes nothing
    function void reg_expect(bit write, int unsigned byte_addr, int unsigned data, bit pending,
                             output int unsigned expected, output bit expected_err);
      int unsigned offset = byte_addr - JET_BASE;
      expected = 0;
      expected_err = 0;
      if (write && pending) expected_err = 1;
      else if (byte_addr >= JET_BASE && offset < 'h400 && (offset % 'h80) / 4 < BINS) begin
        int j = offset / 'h80, b = (offset % 'h80) / 4;
        if (write) shadow[b][j] = data & 'h7fff;
        else expected = shadow[b][j];
      end else if (byte_addr == SIZE_ADDR) begin
        if (write) for (int j = 0; j < SETS; j++) size_shadow[j] = data[j];
        else for (int j = 0; j < SETS; j++) expected[j] = size_shadow[j];
      end else expected_err = 1;
    endfunction
  endclass

  model_c     m = new();
  image_gen_c gen = new();

  // checks in every cycle
  result_c    expected_results    [   $];
  int         errors = 0;
  int         crossings = 0;
  int         added = 0;
  int         jets_seen = 0;
  int         sat_jets = 0;
  int         overflows = 0;
  int         ties = 0;
  int         saturated_mults = 0;
  int         size_decides = 0;
  int         equal_compares = 0;
  int         raw_decides = 0;
  int         token_crossings = 0;
  int         commits_visible = 0;
  bit         bin_used            [BINS];
  longint     cycle = 0;
  longint     watchdog;
  event       tick;

  function automatic void fail(result_c r, string detail);
    errors++;
    if (errors <= 20) $error("crossing %s at cycle %0d: %s", r.x.kind, r.cycle, detail);
  endfunction

  function automatic void check_outputs();
    if (m_valid !== obj_valid) begin
      errors++;
      $error("m_valid %b and the object selector's m_valid %b differ at cycle %0d", m_valid,
             obj_valid, cycle);
    end
    if (expected_results.size() != 0 && expected_results[0].cycle < cycle) begin
      errors++;
      $error("crossing expected at cycle %0d was never seen", expected_results[0].cycle);
      void'(expected_results.pop_front());
    end
    if (expected_results.size() != 0 && expected_results[0].cycle == cycle) begin
      result_c r = expected_results.pop_front();
      crossings++;
      if (m_valid !== 1'b1) fail(r, "m_valid low");
      for (int k = 0; k < JETS; k++) begin
        if (m_jets[32*k+:32] !== r.jets[k])
          fail(r, $sformatf("jet %0d expected %h seen %h", k, r.jets[k], m_jets[32*k+:32]));
        if (r.jets[k] != 0) begin
          jets_seen++;
          sat_jets += r.jets[k][30];
          if (k > 0 && r.jets[k][21:7] == r.jets[k-1][21:7]) ties++;
        end
      end
      for (int j = 0; j < SETS; j++) begin
        if (m_mults[3*j+:3] !== 3'(r.mults[j]))
          fail(r, $sformatf(
               "set %0d multiplicity expected %0d seen %0d", j, r.mults[j], m_mults[3*j+:3]));
        saturated_mults += (r.mults[j] == MULT_MAX);
      end
      if (m_overflow !== r.overflow)
        fail(r, $sformatf(
             "overflow expected %b seen %b (%0d jets)", r.overflow, m_overflow, r.jet_count));
      overflows += r.overflow;
    end else if (m_valid !== 1'b0) begin
      errors++;
      $error("m_valid %b at cycle %0d with no crossing expected", m_valid, cycle);
    end
  endfunction

  // every answer comes one cycle after a request, and no request is taken in reset
  function automatic void check_answer();
    bit requested = rst_n && s_reg_sel[JET_TARGET] && (s_reg_write || s_reg_read);
    if (m_reg_ack[JET_TARGET] !== requested) begin
      errors++;
      $error("register answer %b at cycle %0d, expected %b", m_reg_ack[JET_TARGET], cycle,
             requested);
    end
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (cycle > watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    check_answer();
    if (rst_n) check_outputs();
    ->tick;
  end

  task automatic step();
    @(tick);
  endtask

  string image_kinds[$] = '{
      "random",
      "small",
      "sparse",
      "plateau",
      "blocks",
      "diagonal",
      "sat_core",
      "sat_ring",
      "edge",
      "full",
      "zero",
      "high"
  };

  function automatic xing_c make_xing();
    image_c img = gen.make(image_kinds[$urandom%image_kinds.size()]);
    xing_c  x = new(img);
    x.token = 0;
    return x;
  endfunction

  // counts cases that only an exact compare or the size bit can tell apart
  function automatic void count_edges(xing_c x);
    for (int e = 0; e < COLS; e++)
    for (int p = 0; p < WINS; p++) begin
      if (x.local_max[p][e] != x.corrected_max[p][e]) raw_decides++;
      if (!x.local_max[p][e] || x.sat[p][e]) continue;
      for (int j = 0; j < SETS; j++) begin
        int unsigned thr = m.active[e][j];
        if (m.compared(x, p, e, j) == thr) equal_compares++;
        if (m.active_size[j] && (x.roi[p][e] > thr) != (x.jet_et[p][e] > thr)) size_decides++;
      end
    end
  endfunction

  // an image into the sum engine, held until the next one
  task automatic send(xing_c x, int gap, int reset_at);
    result_c r;
    if (x.token) begin
      result_c old_result = m.evaluate(x);
      m.commit();
      token_crossings++;
      r = m.evaluate(x);
      if (r.jets != old_result.jets || r.mults != old_result.mults || r.overflow != old_result.overflow)
        commits_visible++;
    end else begin
      r = m.evaluate(x);
    end
    for (int c = 0; c < COLS; c++) bin_used[m.active_bin[c]] = 1;
    count_edges(x);
    r.cycle = cycle + LATENCY;
    expected_results.push_back(r);
    added++;
    img_valid    = 1'b1;
    img_towers   = x.img.towers_bits();
    img_raw      = x.img.raw_bits();
    img_link_err = x.img.err_bits();
    img_token    = x.token;
    step();
    img_valid = 1'b0;
    for (int i = 1; i < gap; i++) begin
      if (i == reset_at) begin
        // the crossing in flight is lost and every table returns to its reset value
        rst_n = 1'b0;
        added -= expected_results.size();
        expected_results.delete();
        m.reset();
        repeat (1 + $urandom % 3) step();
        rst_n = 1'b1;
      end
      if (i >= 10) begin
        img_towers   = {131{$urandom}};
        img_raw      = {131{$urandom}};
        img_link_err = {14{$urandom}};
        img_token    = 1'($urandom);
      end
      step();
    end
  endtask

  `include "bcp_reg_master.svh"

  typedef struct {
    bit          jet;
    bit          write;
    int unsigned addr;
    int unsigned data;
  } reg_op_t;

  reg_op_t reg_ops[$];

  function automatic void reg_op(bit write, int unsigned byte_addr, int unsigned data);
    reg_op_t op;
    op.jet   = 1;
    op.write = write;
    op.addr  = byte_addr;
    op.data  = data;
    reg_ops.push_back(op);
  endfunction

  // COL_BIN lives in the decision engine, which must accept the write
  function automatic void col_bin_op(bit write, int c, int unsigned bin);
    reg_op_t op;
    op.jet   = 0;
    op.write = write;
    op.addr  = COL_BIN_BASE + 4 * c;
    op.data  = bin;
    reg_ops.push_back(op);
  endfunction

  task automatic reg_run();
    while (reg_ops.size() != 0) begin
      reg_op_t op = reg_ops.pop_front();
      int unsigned expected;
      bit expected_err;
      if (op.jet) begin
        m.reg_expect(op.write, op.addr, op.data, commit_pending, expected, expected_err);
      end else begin
        expected_err = 0;
        expected = m.col_bin_shadow[(op.addr-COL_BIN_BASE)/4];
        if (op.write) m.col_bin_shadow[(op.addr-COL_BIN_BASE)/4] = op.data;
      end
      reg_check_access(op.jet ? JET_TARGET : DEC_TARGET, op.write, op.addr, op.data, expected,
                       expected_err);
    end
  endtask

  function automatic int unsigned thr_addr(int j, int b);
    return JET_BASE + 'h80 * j + 4 * b;
  endfunction

  function automatic void reg_reset_values();
    for (int j = 0; j < SETS; j++) for (int b = 0; b < BINS; b++) reg_op(0, thr_addr(j, b), 0);
    reg_op(0, SIZE_ADDR, 0);
  endfunction

  function automatic void reg_unlisted();
    repeat (2) begin
      reg_op(0, thr_addr($urandom % SETS, BINS + $urandom % 7), 0);
      reg_op(1, thr_addr($urandom % SETS, BINS + $urandom % 7), $urandom);
    end
    reg_op(0, SIZE_ADDR + 4 * (1 + $urandom % 255), 0);
    reg_op(1, SIZE_ADDR + 4 * (1 + $urandom % 255), $urandom);
    reg_op(0, JET_BASE + 'h800 + 4 * ($urandom % 512), 0);
    reg_op(1, JET_BASE + 'hffc, $urandom);
  endfunction

  // a threshold at, just above or just below a compared sum of the coming crossing
  function automatic int unsigned threshold(xing_c ahead, int c, int j, bit size);
    int p = $urandom % WINS;
    int unsigned near = size ? ahead.roi[p][c] : ahead.jet_et[p][c];
    case ($urandom % 10)
      0: return 0;
      1: return THR_RESET;
      2: return $urandom % 2000;
      3: return $urandom % 33000;
      4: return 32736 + $urandom % 32;
      default: begin
        for (int i = 0; i < WINS; i++) begin
          if (ahead.local_max[(p+i)%WINS][c]) begin
            near = size ? ahead.roi[(p+i)%WINS][c] : ahead.jet_et[(p+i)%WINS][c];
            break;
          end
        end
        return (near == 0) ? $urandom % 2 : near - 1 + $urandom % 3;
      end
    endcase
  endfunction

  function automatic void reg_new_config(xing_c ahead, int writes, int bin_offset);
    int unsigned chosen_bin[COLS];
    bit [SETS-1:0] size = $urandom;
    for (int c = 0; c < COLS; c++)
    chosen_bin[c] = (bin_offset >= 0) ? (c + bin_offset) % BINS : $urandom % BINS;
    // scattered values, then every set of the bins about to be used
    for (int i = 0; i < writes; i++) begin
      int j = $urandom % SETS, b = $urandom % BINS;
      reg_op(1, thr_addr(j, b), $urandom);
      if ($urandom % 3 == 0) reg_op(0, thr_addr(j, b), 0);
    end
    for (int c = 0; c < COLS; c++)
    for (int j = 0; j < SETS; j++) begin
      // stray bits outside the field must be ignored
      int unsigned stray = ($urandom % 4 == 0) ? 32'hffff8000 & $urandom : 0;
      reg_op(1, thr_addr(j, chosen_bin[c]), threshold(ahead, c, j, size[j]) | stray);
    end
    reg_op(1, SIZE_ADDR, size | ($urandom & 32'hffffff00));
    reg_op(0, SIZE_ADDR, 0);
    for (int c = 0; c < COLS; c++) begin
      col_bin_op(1, c, chosen_bin[c]);
      if ($urandom % 2) col_bin_op(0, c, 0);
    end
  endfunction

  // every write is refused while the commit is pending, reads go on
  function automatic void reg_while_pending(int accesses);
    for (int i = 0; i < accesses; i++) begin
      case ($urandom % 4)
        0: reg_op(1, thr_addr($urandom % SETS, $urandom % BINS), $urandom);
        1: reg_op(1, SIZE_ADDR, $urandom);
        default: reg_op(0, thr_addr($urandom % SETS, $urandom % BINS), 0);
      endcase
    end
  endfunction

  int unsigned seed;
  int          epochs;
  int          max_gap;
  int          pending_wait;
  bit          resets;
  bit          cover_all;
  bit          xing_run;
  bit          xing_busy;
  xing_c       xing_queue   [$];

  function automatic int draw_gap();
    return 10 + $urandom % (max_gap - 9);
  endfunction

  // one worker sends every crossing, queued ones first, random ones while running
  task automatic xing_worker();
    forever begin
      xing_c x = null;
      if (xing_queue.size() != 0) x = xing_queue.pop_front();
      else if (xing_run) x = make_xing();
      if (x == null) step();
      else begin
        xing_busy = 1;
        send(x, (x.reset_at > 0) ? 25 : draw_gap(), x.reset_at);
        xing_busy = 0;
      end
    end
  endtask

  task automatic xing_drain();
    while (xing_queue.size() != 0 || xing_busy) step();
  endtask

  // a window whose jets the thresholds can still decide: unsaturated local maximum, jet ET above 1
  function automatic bit decidable(xing_c x);
    for (int e = 0; e < COLS; e++)
    for (int p = 0; p < WINS; p++)
    if (x.local_max[p][e] && !x.sat[p][e] && x.jet_et[p][e] > 1) return 1;
    return 0;
  endfunction

  task automatic commit_epoch(int writes, int bin_offset);
    xing_c ahead = make_xing();
    // a token crossing with no such window would show neither table
    while (!decidable(ahead)) ahead = make_xing();
    ahead.token = 1;
    // new shadow values while crossings run on the old ones
    xing_run = 1;
    reg_new_config(ahead, writes, bin_offset);
    reg_run();
    commit_pending = 1'b1;
    reg_while_pending(2 + $urandom % 4);
    reg_run();
    repeat (pending_wait) step();
    xing_run = 0;
    xing_drain();
    // the token crossing, then a few more before the commit completes
    xing_queue.push_back(ahead);
    repeat (1 + $urandom % 3) xing_queue.push_back(make_xing());
    xing_drain();
    commit_pending = 1'b0;
    // crossings on the new tables
    xing_run = 1;
    repeat (200) step();
    xing_run = 0;
    xing_drain();
  endtask

  // reset in the middle of a crossing brings back the reset tables
  task automatic reset_in_crossing();
    xing_c x = make_xing();
    x.reset_at = 1 + $urandom % 20;
    xing_queue.push_back(x);
    xing_drain();
    xing_run = 1;
    repeat (8) reg_op(0, thr_addr($urandom % SETS, $urandom % BINS), 0);
    reg_op(0, SIZE_ADDR, 0);
    for (int c = 0; c < COLS; c++) col_bin_op(0, c, 0);
    reg_run();
    xing_run = 0;
    xing_drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 4;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 10;
    if (!$value$plusargs("pending_wait=%d", pending_wait)) pending_wait = 20;
    resets = $test$plusargs("resets");
    cover_all = $test$plusargs("cover_all");
    void'($urandom(seed));
    watchdog = 30000 + epochs * 40000;
    $display("jet bench: seed %0d, %0d commits, gaps 10 to %0d%s", seed, epochs, max_gap,
             resets ? ", a reset before every commit" : "");

    m.reset();
    repeat (3) step();
    rst_n = 1'b1;
    step();

    fork
      xing_worker();
    join_none

    // reset values and unlisted addresses while crossings run
    xing_run = 1;
    reg_reset_values();
    reg_unlisted();
    reg_run();
    xing_run = 0;
    xing_drain();

    for (int n = 0; n < epochs; n++) begin
      if (resets && n > 0) reset_in_crossing();
      commit_epoch(cover_all ? 150 : 30, cover_all ? 8 * (n % 4) : -1);
    end
    reset_in_crossing();
    repeat (LATENCY + 5) step();

    if (expected_results.size() != 0) begin
      errors++;
      $error("%0d expected crossings never seen", expected_results.size());
    end
    $display(
        "  %0d crossings, %0d jets (%0d saturated), %0d overflows, %0d ties, %0d multiplicities at 7",
        crossings, jets_seen, sat_jets, overflows, ties, saturated_mults);
    $display("  %0d compares at equality, %0d decided by the size bit", equal_compares,
             size_decides);
    $display("  %0d windows whose local maximum differs between the raw and corrected cores",
             raw_decides);
    $display("  %0d commits at the token (%0d changing the token crossing's jets)",
             token_crossings, commits_visible);
    if (cover_all) begin
      for (int b = 0; b < BINS; b++)
      if (!bin_used[b]) begin
        errors++;
        $error("eta bin %0d was never active", b);
      end
    end
    if (errors == 0 && crossings == added && token_crossings == epochs && jets_seen > 0
        && sat_jets > 0 && overflows > 0 && ties > 0 && saturated_mults > 0
        && equal_compares > 0 && size_decides > 0 && raw_decides > 0 && commits_visible > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d of %0d crossings checked", errors, crossings, added);
    end
    $finish;
  end

endmodule
