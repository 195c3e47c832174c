`timescale 1ns / 1ps

module tb;
  import sum_model_pkg::*;

  localparam int SETS = 16;
  localparam int BINS = 25;
  localparam int DEC_BASE = 'h08000;
  localparam int SET_MODE_ADDR = 'h09000;
  localparam int COL_BIN_BASE = 'h09010;
  localparam int SHAPE_ENABLE_BASE = 'h09040;
  localparam int THR_C_BASE = 'h09400;
  localparam int REG_TARGETS = 1;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   drv_valid = 1'b0;
  logic [                 `BCP_COL_W-1:0] drv_col = '0;
  logic [            `BCP_EM_PAIRS_W-1:0] drv_em_pairs = '0;
  logic [           `BCP_HAD_CORES_W-1:0] drv_had_core = '0;
  logic [               `BCP_RINGS_W-1:0] drv_em_ring = '0;
  logic [               `BCP_RINGS_W-1:0] drv_had_ring = '0;
  logic [             `BCP_ROI_COL_W-1:0] drv_roi_prev = '0;
  logic [             `BCP_ROI_COL_W-1:0] drv_roi_cur = '0;
  logic [             `BCP_ROI_COL_W-1:0] drv_roi_next = '0;
  logic [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] drv_roi_core = '0;
  logic [           `BCP_WIN_PER_COL-1:0] drv_sat = '0;
  logic [           `BCP_WIN_PER_COL-1:0] drv_link_err = '0;
  logic [               `BCP_BUNCH_W-1:0] drv_bunch = '0;
  logic [                 `BCP_SEQ_W-1:0] drv_seq = '0;
  logic                                   drv_token = 1'b0;
  logic [             `BCP_NUM_LINKS-1:0] drv_zeroed = '0;
  logic                                   commit_pending = 1'b0;
  logic                                   img_valid = 1'b0;
  logic [               `BCP_IMAGE_W-1:0] img_towers = '0;
  logic [               `BCP_IMAGE_W-1:0] img_raw = '0;
  logic [               `BCP_NUM_POS-1:0] img_link_err = '0;
  logic [               `BCP_BUNCH_W-1:0] img_bunch = '0;
  logic [                 `BCP_SEQ_W-1:0] img_seq = '0;
  logic                                   img_token = 1'b0;
  logic [             `BCP_NUM_LINKS-1:0] img_zeroed = '0;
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
  bit                                     chain = 1'b0;
  logic [         `BCP_SHAPE_CODES_W-1:0] s_concentration = '0;
  logic [         `BCP_SHAPE_CODES_W-1:0] s_width = '0;
  logic [         `BCP_SHAPE_CODES_W-1:0] s_had_fraction = '0;
  logic [           `BCP_WIN_PER_COL-1:0] s_strip_sat = '0;
  logic [           `BCP_WIN_PER_COL-1:0] s_strip_link_err = '0;
  logic [       `BCP_NUM_STRIP_LINKS-1:0] s_strip_zeroed = '0;

  // with +chain the sum engine feeds the decision engine
  wire                                    s_valid = chain ? se_valid : drv_valid;
  wire  [                 `BCP_COL_W-1:0] s_col = chain ? se_col : drv_col;
  wire  [            `BCP_EM_PAIRS_W-1:0] s_em_pairs = chain ? se_em_pairs : drv_em_pairs;
  wire  [           `BCP_HAD_CORES_W-1:0] s_had_core = chain ? se_had_core : drv_had_core;
  wire  [               `BCP_RINGS_W-1:0] s_em_ring = chain ? se_em_ring : drv_em_ring;
  wire  [               `BCP_RINGS_W-1:0] s_had_ring = chain ? se_had_ring : drv_had_ring;
  wire  [             `BCP_ROI_COL_W-1:0] s_roi_prev = chain ? se_roi_prev : drv_roi_prev;
  wire  [             `BCP_ROI_COL_W-1:0] s_roi_cur = chain ? se_roi_cur : drv_roi_cur;
  wire  [             `BCP_ROI_COL_W-1:0] s_roi_next = chain ? se_roi_next : drv_roi_next;
  wire  [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] s_roi_core = chain ? se_roi_core : drv_roi_core;
  wire  [           `BCP_WIN_PER_COL-1:0] s_sat = chain ? se_sat : drv_sat;
  wire  [           `BCP_WIN_PER_COL-1:0] s_link_err = chain ? se_link_err : drv_link_err;
  wire  [               `BCP_BUNCH_W-1:0] s_bunch = chain ? se_bunch : drv_bunch;
  wire  [                 `BCP_SEQ_W-1:0] s_seq = chain ? se_seq : drv_seq;
  wire                                    s_token = chain ? se_token : drv_token;
  wire  [             `BCP_NUM_LINKS-1:0] s_zeroed = chain ? se_zeroed : drv_zeroed;
  wire                                    m_valid;
  wire  [                 `BCP_COL_W-1:0] m_col;
  wire  [                `BCP_HITS_W-1:0] m_hits;
  wire  [           `BCP_WIN_PER_COL-1:0] m_tau;
  wire  [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] m_em_et;
  wire  [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] m_tau_et;
  wire  [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] m_roi;
  wire  [           `BCP_WIN_PER_COL-1:0] m_local_max;
  wire  [           `BCP_WIN_PER_COL-1:0] m_sat;
  wire  [           `BCP_WIN_PER_COL-1:0] m_link_err;
  wire  [               `BCP_BUNCH_W-1:0] m_bunch;
  wire  [                 `BCP_SEQ_W-1:0] m_seq;
  wire                                    m_token;
  wire  [          `BCP_ZEROED_ALL_W-1:0] m_zeroed;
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
      .s_image_bunch   (img_bunch),
      .s_image_seq     (img_seq),
      .s_image_token   (img_token),
      .s_image_zeroed  (img_zeroed),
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

  bcp_decision dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_valid         (s_valid),
      .s_col           (s_col),
      .s_em_pairs      (s_em_pairs),
      .s_had_core      (s_had_core),
      .s_em_ring       (s_em_ring),
      .s_had_ring      (s_had_ring),
      .s_roi_prev      (s_roi_prev),
      .s_roi_cur       (s_roi_cur),
      .s_roi_next      (s_roi_next),
      .s_roi_core      (s_roi_core),
      .s_sat           (s_sat),
      .s_link_err      (s_link_err),
      .s_bunch         (s_bunch),
      .s_seq           (s_seq),
      .s_token         (s_token),
      .s_zeroed        (s_zeroed),
      .commit_pending  (commit_pending),
      .s_concentration (s_concentration),
      .s_width         (s_width),
      .s_had_fraction  (s_had_fraction),
      .s_strip_sat     (s_strip_sat),
      .s_strip_link_err(s_strip_link_err),
      .s_strip_zeroed  (s_strip_zeroed),
      .m_valid         (m_valid),
      .m_col           (m_col),
      .m_hits          (m_hits),
      .m_tau           (m_tau),
      .m_em_et         (m_em_et),
      .m_tau_et        (m_tau_et),
      .m_roi           (m_roi),
      .m_local_max     (m_local_max),
      .m_sat           (m_sat),
      .m_link_err      (m_link_err),
      .m_bunch         (m_bunch),
      .m_seq           (m_seq),
      .m_token         (m_token),
      .m_zeroed        (m_zeroed),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_write     (s_reg_write),
      .s_reg_read      (s_reg_read),
      .s_reg_sel       (s_reg_sel),
      .m_reg_rdata     (m_reg_rdata),
      .m_reg_ack       (m_reg_ack),
      .m_reg_err       (m_reg_err)
  );

  typedef struct {
    int unsigned cluster;
    int unsigned em_iso;
    int unsigned had_iso;
    int unsigned had_core;
    int unsigned shape;
  } thr_t;

  function automatic int unsigned shape_field(int unsigned row, int t);
    return (row >> (8 * t)) & 'hff;
  endfunction

  // one crossing of window sums as driven into the unit
  class xing_c;
    string       kind;
    int unsigned pair         [    COLS][  WINS] [4];
    int unsigned had_core     [    COLS][  WINS];
    int unsigned em_ring      [    COLS][  WINS];
    int unsigned had_ring     [    COLS][  WINS];
    // raw cores rroi(p', e') at [p' + 1][e' + 1], p' = -1 to 16, e' = -1 to 8
    int unsigned rroi         [ROI_ROWS][COLS+2];
    // corrected cores roi(p, c) of the windows
    int unsigned core         [    COLS][  WINS];
    bit          sat          [    COLS][  WINS];
    bit          err          [    COLS][  WINS];
    // shape unit outputs, 8-bit codes of concentration, width and hadronic fraction
    int unsigned code         [    COLS][  WINS] [3];
    bit          strip_sat    [    COLS][  WINS];
    bit          strip_err    [    COLS][  WINS];
    int unsigned strip_zeroed;
    int unsigned bunch;
    int unsigned seq;
    bit          token;
    int unsigned zeroed;
    image_c      img;
    int          gap;
    int          columns_sent;
    bit          reset_after;

    // bus images of column c, laid out as the internal buses
    function logic [703:0] pairs_bits(int c);
      for (int p = 0; p < WINS; p++)
      for (int q = 0; q < 4; q++) pairs_bits[44*p+11*q+:11] = pair[c][p][q][10:0];
    endfunction

    function logic [191:0] had_core_bits(int c);
      for (int p = 0; p < WINS; p++) had_core_bits[12*p+:12] = had_core[c][p][11:0];
    endfunction

    function logic [223:0] ring_bits(int c, bit hadronic);
      for (int p = 0; p < WINS; p++)
      ring_bits[14*p+:14] = hadronic ? had_ring[c][p][13:0] : em_ring[c][p][13:0];
    endfunction

    function logic [251:0] rroi_bits(int e);
      for (int r = 0; r < ROI_ROWS; r++) rroi_bits[14*r+:14] = rroi[r][e][13:0];
    endfunction

    function logic [223:0] core_bits(int c);
      for (int p = 0; p < WINS; p++) core_bits[14*p+:14] = core[c][p][13:0];
    endfunction

    function logic [15:0] flag_bits(int c, bit link_error);
      for (int p = 0; p < WINS; p++) flag_bits[p] = link_error ? err[c][p] : sat[c][p];
    endfunction
  endclass

  // expected decisions of one column
  class dec_c;
    longint            cycle;
    xing_c             x;
    int                col;
    bit                hit       [WINS] [SETS];
    bit                tau       [WINS];
    int unsigned       em_et     [WINS];
    int unsigned       tau_et    [WINS];
    int unsigned       roi       [WINS];
    bit                local_max [WINS];
    // the tests of each set apart, for the coverage counts
    bit                base_pass [WINS] [SETS];
    bit          [2:0] shape_fail[WINS] [SETS];
    bit                tau_mode  [SETS];
    int unsigned       shape_en  [SETS];
    int unsigned       shape_thr [SETS];
  endclass

  // register and threshold model
  class model_c;
    thr_t        shadow             [SETS] [BINS];
    bit          mode_shadow        [SETS];
    int unsigned shape_enable_shadow[SETS];
    int unsigned col_bin_shadow     [COLS];
    thr_t        active             [COLS] [SETS];
    bit          active_mode        [SETS];
    int unsigned active_shape_enable[SETS];
    int unsigned active_bin         [COLS];

    function void reset();
      thr_t t = '{4095, 1023, 1023, 1023, 'hffff00};
      for (int k = 0; k < SETS; k++) begin
        for (int b = 0; b < BINS; b++) shadow[k][b] = t;
        for (int c = 0; c < COLS; c++) active[c][k] = t;
        mode_shadow[k] = 0;
        active_mode[k] = 0;
        shape_enable_shadow[k] = 0;
        active_shape_enable[k] = 0;
      end
      for (int c = 0; c < COLS; c++) begin
        col_bin_shadow[c] = c;
        active_bin[c] = c;
      end
    endfunction

    function void commit();
      for (int c = 0; c < COLS; c++)
      for (int k = 0; k < SETS; k++) active[c][k] = shadow[k][col_bin_shadow[c]];
      active_mode = mode_shadow;
      active_shape_enable = shape_enable_shadow;
      active_bin = col_bin_shadow;
    endfunction

    function int unsigned sat_at(int unsigned value, int unsigned limit);
      return (value > limit) ? limit : value;
    endfunction

    // bit t set where shape test t fails: concentration below its minimum, width or hadronic
    // fraction above its maximum
    function bit [2:0] shape_failures(int unsigned code[3], int unsigned row);
      shape_failures[0] = code[0] < shape_field(row, 0);
      shape_failures[1] = code[1] > shape_field(row, 1);
      shape_failures[2] = code[2] > shape_field(row, 2);
    endfunction

    // the algorithm of the interface specification, window by window
    function dec_c decide(xing_c x, int c);
      dec_c d = new();
      d.x   = x;
      d.col = c;
      for (int k = 0; k < SETS; k++) begin
        d.tau_mode[k]  = k >= 8 && active_mode[k];
        d.shape_en[k]  = active_shape_enable[k];
        d.shape_thr[k] = active[c][k].shape;
      end
      for (int p = 0; p < WINS; p++) begin
        int unsigned centre = x.rroi[p+1][c+1];
        int unsigned em_et = 0, tau_et = 0;
        int unsigned em_iso = sat_at(x.em_ring[c][p], 1023);
        int unsigned had_iso = sat_at(x.had_ring[c][p], 1023);
        int unsigned core_iso = sat_at(x.had_core[c][p], 1023);
        for (int q = 0; q < 4; q++) begin
          if (x.pair[c][p][q] > em_et) em_et = x.pair[c][p][q];
          if (sat_at(x.pair[c][p][q] + x.had_core[c][p], 4095) > tau_et)
            tau_et = sat_at(x.pair[c][p][q] + x.had_core[c][p], 4095);
        end
        d.em_et[p] = em_et;
        d.tau_et[p] = tau_et;
        d.roi[p] = x.core[c][p];
        d.local_max[p] = centre > x.rroi[p+2][c] && centre > x.rroi[p+2][c+1]
            && centre > x.rroi[p+2][c+2] && centre > x.rroi[p+1][c+2] && centre >= x.rroi[p][c]
            && centre >= x.rroi[p][c+1] && centre >= x.rroi[p][c+2] && centre >= x.rroi[p+1][c];
        d.tau[p] = 0;
        for (int k = 0; k < SETS; k++) begin
          thr_t t = active[c][k];
          bit em_test = 0, tau_test = 0, pass;
          bit [2:0] shape_fail;
          for (int q = 0; q < 4; q++) begin
            if (x.pair[c][p][q] > t.cluster) em_test = 1;
            if (sat_at(x.pair[c][p][q] + x.had_core[c][p], 4095) > t.cluster) tau_test = 1;
          end
          em_test = em_test && em_iso < t.em_iso && had_iso < t.had_iso && core_iso < t.had_core;
          tau_test = tau_test && em_iso < t.em_iso && had_iso < t.had_iso;

          // shape tests of the em test, passed by strip saturation
          shape_fail = shape_failures(x.code[c][p], t.shape);
          d.shape_fail[p][k] = shape_fail;
          d.base_pass[p][k] = d.tau_mode[k] ? tau_test : em_test;
          if (!x.strip_sat[c][p] && (shape_fail & active_shape_enable[k][2:0]) != 0) em_test = 0;

          pass = d.tau_mode[k] ? tau_test : em_test;
          d.hit[p][k] = d.local_max[p] && (pass || x.sat[c][p]);
          if (d.hit[p][k] && k >= 8 && active_mode[k]) d.tau[p] = 1;
        end
      end
      return d;
    endfunction

    // expected answer to a register access, where a refused write changes nothing
    function void reg_expect(bit write, int unsigned byte_addr, int unsigned data, bit pending,
                             output int unsigned expected, output bit expected_err);
      int k, b;
      bit half_b;
      int unsigned offset = byte_addr - DEC_BASE;
      expected = 0;
      expected_err = 0;
      k = offset / 'h100;
      b = (offset % 'h100) / 8;
      half_b = (offset % 8) == 4;
      if (byte_addr >= DEC_BASE && offset < 'h1000 && b < BINS) begin
        if (write) begin
          if (pending) expected_err = 1;
          else if (half_b) begin
            shadow[k][b].had_iso  = data & 'h3ff;
            shadow[k][b].had_core = (data >> 16) & 'h3ff;
          end else begin
            shadow[k][b].cluster = data & 'hfff;
            shadow[k][b].em_iso  = (data >> 16) & 'h3ff;
          end
        end else if (half_b) expected = shadow[k][b].had_iso | (shadow[k][b].had_core << 16);
        else expected = shadow[k][b].cluster | (shadow[k][b].em_iso << 16);
      end else if (byte_addr >= THR_C_BASE && byte_addr < THR_C_BASE + 'h80 * SETS
                   && (byte_addr - THR_C_BASE) % 'h80 / 4 < BINS) begin
        k = (byte_addr - THR_C_BASE) / 'h80;
        b = (byte_addr - THR_C_BASE) % 'h80 / 4;
        if (write) begin
          if (pending) expected_err = 1;
          else shadow[k][b].shape = data & 'hffffff;
        end else expected = shadow[k][b].shape;
      end else if (byte_addr >= SHAPE_ENABLE_BASE && byte_addr < SHAPE_ENABLE_BASE + 4 * SETS) begin
        k = (byte_addr - SHAPE_ENABLE_BASE) / 4;
        if (write) begin
          if (pending) expected_err = 1;
          else shape_enable_shadow[k] = data & 7;
        end else expected = shape_enable_shadow[k];
      end else if (byte_addr == SET_MODE_ADDR) begin
        if (write) begin
          if (pending) expected_err = 1;
          else for (int s = 8; s < SETS; s++) mode_shadow[s] = data[s];
        end else for (int s = 8; s < SETS; s++) expected[s] = mode_shadow[s];
      end else if (byte_addr >= COL_BIN_BASE && byte_addr < COL_BIN_BASE + 4 * COLS) begin
        int c = (byte_addr - COL_BIN_BASE) / 4;
        if (write) begin
          if (pending || data > 24) expected_err = 1;
          else col_bin_shadow[c] = data;
        end else expected = col_bin_shadow[c];
      end else expected_err = 1;
    endfunction
  endclass

  model_c m = new();

  // checks every output cycle
  dec_c   pending              [   $];
  int     errors = 0;
  int     columns = 0;
  int     added = 0;
  int     hits_seen = 0;
  int     tau_seen = 0;
  int     max_seen = 0;
  int     sat_hits = 0;
  int     plain_hits = 0;
  int     diagonal_checked = 0;
  int     core_differs = 0;
  int     token_crossings = 0;
  int     commits_visible = 0;
  bit     bin_used             [BINS];
  int     mode_used            [SETS]   [   2];
  bit     lm_map               [COLS]   [WINS];
  longint cycle = 0;
  longint watchdog;
  event   tick;

  // shape runs: own stream, case name and counts of what the checked columns exercised
  bit     shape_on = 1'b0;
  string  shape_case = "";
  int     test_seed;
  int     shape_seen           [string];

  function automatic int unsigned test_rand();
    return $random(test_seed);
  endfunction

  function automatic void seen(string what);
    if (shape_seen.exists(what)) shape_seen[what]++;
    else shape_seen[what] = 1;
  endfunction

  covergroup shape_cg with function sample (
      int set,
      int unsigned concentration,
      int unsigned width,
      int unsigned had_fraction,
      int unsigned enable,
      bit strip_sat,
      bit tau_mode
  );
    cp_set: coverpoint set {bins set[] = {[0 : SETS - 1]};}
    cp_concentration: coverpoint concentration {
      bins zero = {0}; bins mid = {[1 : 254]}; bins full = {255};
    }
    cp_width: coverpoint width {bins zero = {0}; bins mid = {[1 : 254]}; bins full = {255};}
    cp_had_fraction: coverpoint had_fraction {
      bins zero = {0}; bins mid = {[1 : 254]}; bins full = {255};
    }
    cp_enable: coverpoint enable {bins enable[] = {[0 : 7]};}
    cp_strip_sat: coverpoint strip_sat;
    cp_tau_mode: coverpoint tau_mode;
    set_concentration: cross cp_set, cp_concentration;
    set_width: cross cp_set, cp_width;
    set_had_fraction: cross cp_set, cp_had_fraction;
    set_enable: cross cp_set, cp_enable;
    enable_strip_sat: cross cp_enable, cp_strip_sat;
    enable_mode: cross cp_enable, cp_tau_mode;
  endgroup

  shape_cg shape_cover = new();

  // what each checked window did to the shape tests of each set
  function automatic void shape_count(dec_c d);
    for (int p = 0; p < WINS; p++) begin
      int unsigned code[3] = d.x.code[d.col][p];
      bit strip_sat = d.x.strip_sat[d.col][p];
      bit tower_sat = d.x.sat[d.col][p];
      seen($sformatf("link error %0d strip %0d", d.x.err[d.col][p], d.x.strip_err[d.col][p]));
      for (int k = 0; k < SETS; k++) begin
        int unsigned enable = d.shape_en[k];
        bit [2:0] failing = d.shape_fail[p][k] & enable[2:0];
        shape_cover.sample(k, code[0], code[1], code[2], enable, strip_sat, d.tau_mode[k]);
        if (!d.local_max[p]) continue;
        if (d.tau_mode[k]) begin
          if (failing != 0 && d.base_pass[p][k] && !tower_sat && !strip_sat)
            seen($sformatf("tau set %0d hits with failing shape tests", k));
          continue;
        end
        if (d.base_pass[p][k] && !tower_sat && !strip_sat) begin
          // windows that the shape tests alone decide
          seen($sformatf("enable %0d failing %0d", enable, d.shape_fail[p][k]));
          if (failing != 0) seen("em set shape failure");
          for (int t = 0; t < 3; t++) begin
            int delta = int'(code[t]) - int'(shape_field(d.shape_thr[k], t));
            if (enable[t] && (failing & ~(3'b1 << t)) == 0 && delta >= -1 && delta <= 1)
              seen($sformatf("test %0d at threshold %0d", t, delta));
          end
          if (enable == 7 && d.shape_thr[k] == 'hffff00 && code[0] == 0 && code[1] == 255
              && code[2] == 255)
            seen("reset thresholds pass extreme codes");
        end
        if (failing != 0 && strip_sat && d.base_pass[p][k] && !tower_sat)
          seen("strip saturation passes failing shape tests");
        if (failing != 0 && tower_sat && !strip_sat)
          seen("tower saturation passes failing shape tests");
      end
    end
  endfunction

  function automatic void fail(string what, dec_c d, string detail);
    errors++;
    if (errors <= 20)
      $error(
          "%s mismatch: crossing %s bunch %0d column %0d: %s",
          what,
          d.x.kind,
          d.x.bunch,
          d.col,
          detail
      );
  endfunction

  function automatic void check_outputs();
    if (pending.size() != 0 && pending[0].cycle < cycle) begin
      errors++;
      $error("column %0d expected at cycle %0d was never seen", pending[0].col, pending[0].cycle);
      void'(pending.pop_front());
    end
    if (pending.size() != 0 && pending[0].cycle == cycle) begin
      dec_c d = pending.pop_front();
      columns++;
      if (m_valid !== 1'b1 || m_col !== 3'(d.col))
        fail("valid/column", d, $sformatf("seen valid %b column %0d", m_valid, m_col));
      for (int p = 0; p < WINS; p++) begin
        logic [15:0] hits_expected;
        for (int k = 0; k < SETS; k++) hits_expected[k] = d.hit[p][k];
        if (m_hits[16*p+:16] !== hits_expected)
          fail("hits", d, $sformatf(
               "window %0d em_et %0d tau_et %0d sat %0d: expected %h seen %h",
               p,
               d.em_et[p],
               d.tau_et[p],
               d.x.sat[d.col][p],
               hits_expected,
               m_hits[16*p+:16]
               ));
        if (m_tau[p] !== d.tau[p])
          fail("tau", d, $sformatf("window %0d expected %b seen %b", p, d.tau[p], m_tau[p]));
        if (m_em_et[12*p+:12] !== 12'(d.em_et[p]))
          fail("em_et", d, $sformatf(
               "window %0d expected %0d seen %0d", p, d.em_et[p], m_em_et[12*p+:12]));
        if (m_tau_et[12*p+:12] !== 12'(d.tau_et[p]))
          fail("tau_et", d, $sformatf(
               "window %0d expected %0d seen %0d", p, d.tau_et[p], m_tau_et[12*p+:12]));
        if (m_roi[14*p+:14] !== 14'(d.roi[p]))
          fail("roi", d, $sformatf("window %0d expected %0d seen %0d", p, d.roi[p], m_roi[14*p+:14]
               ));
        if (m_local_max[p] !== d.local_max[p])
          fail("local max", d, $sformatf(
               "window %0d expected %b seen %b", p, d.local_max[p], m_local_max[p]));
        if (m_sat[p] !== d.x.sat[d.col][p]
            || m_link_err[p] !== (d.x.err[d.col][p] | d.x.strip_err[d.col][p]))
          fail("flags", d, $sformatf(
               "window %0d expected sat %b err %b seen %b %b",
               p,
               d.x.sat[d.col][p],
               d.x.err[d.col][p] | d.x.strip_err[d.col][p],
               m_sat[p],
               m_link_err[p]
               ));
        if (d.local_max[p] && d.roi[p] != d.x.rroi[p+1][d.col+1]) core_differs++;
        hits_seen += $countones(hits_expected);
        tau_seen += d.tau[p];
        max_seen += d.local_max[p];
        if (d.x.sat[d.col][p] && d.local_max[p]) sat_hits++;
        if (!d.x.sat[d.col][p]) plain_hits += $countones(hits_expected);
        lm_map[d.col][p] = m_local_max[p];
      end
      if (m_bunch !== 12'(d.x.bunch) || m_seq !== 10'(d.x.seq) || m_token !== d.x.token
          || m_zeroed !== {10'(d.x.strip_zeroed), 12'(d.x.zeroed)})
        fail("tags", d, $sformatf(
             "seen bunch %0d seq %0d token %b zeroed %h", m_bunch, m_seq, m_token, m_zeroed));
      shape_count(d);
      if (d.col == COLS - 1) check_crossing(d.x);
    end else if (m_valid !== 1'b0) begin
      errors++;
      $error("m_valid %b at cycle %0d with no column expected", m_valid, cycle);
    end
  endfunction

  // whole-crossing properties taken from the specification directly
  function automatic void check_crossing(xing_c x);
    for (int c = 0; c < COLS; c++)
    for (int p = 0; p < WINS; p++) begin
      if (!lm_map[c][p]) continue;
      for (int dc = -1; dc <= 1; dc++)
      for (int dp = -1; dp <= 1; dp++) begin
        if ((dc != 0 || dp != 0) && c + dc >= 0 && c + dc < COLS && p + dp >= 0 && p + dp < WINS
            && lm_map[c+dc][p+dp]) begin
          errors++;
          $error("local maxima (%0d,%0d) and (%0d,%0d) are neighbors in crossing %s", p, c, p + dp,
                 c + dc, x.kind);
        end
      end
    end
    if (x.kind == "diagonal") begin
      // equal cores of 100 at (4,3) and (5,2), and (5,2) wins on its non-strict side
      diagonal_checked++;
      if (lm_map[2][5] !== 1'b1 || lm_map[3][4] !== 1'b0) begin
        errors++;
        $error("diagonal plateau: local max (5,2) %b (4,3) %b, expected 1 0", lm_map[2][5],
               lm_map[3][4]);
      end
    end
  endfunction

  // shape unit outputs of each column, for the cycle before its expected output
  typedef struct {
    longint cycle;
    xing_c  x;
    int     col;
  } shape_slot_t;

  shape_slot_t shape_slots[$];

  function automatic void shape_slot(xing_c x, int c, longint out_cycle);
    shape_slot_t slot;
    slot.cycle = out_cycle - 1;
    slot.x     = x;
    slot.col   = c;
    shape_slots.push_back(slot);
  endfunction

  // codes of the column due in stage 3, or noise in a cycle with none
  function automatic void drive_shape();
    while (shape_slots.size() != 0 && shape_slots[0].cycle < cycle) void'(shape_slots.pop_front());
    if (shape_slots.size() != 0 && shape_slots[0].cycle == cycle) begin
      shape_slot_t slot = shape_slots.pop_front();
      for (int p = 0; p < WINS; p++) begin
        s_concentration[8*p+:8] = 8'(slot.x.code[slot.col][p][0]);
        s_width[8*p+:8]         = 8'(slot.x.code[slot.col][p][1]);
        s_had_fraction[8*p+:8]  = 8'(slot.x.code[slot.col][p][2]);
        s_strip_sat[p]          = slot.x.strip_sat[slot.col][p];
        s_strip_link_err[p]     = slot.x.strip_err[slot.col][p];
      end
      s_strip_zeroed = 10'(slot.x.strip_zeroed);
    end else begin
      s_concentration  = {4{$urandom}};
      s_width          = {4{$urandom}};
      s_had_fraction   = {4{$urandom}};
      s_strip_sat      = 16'($urandom);
      s_strip_link_err = 16'($urandom);
      s_strip_zeroed   = 10'($urandom);
    end
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (cycle > watchdog) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    if (rst_n) check_outputs();
    drive_shape();
    ->tick;
  end

  task automatic step();
    @(tick);
  endtask

  // crossings from images through the sum model, or of free sums
  class stim_c;
    image_gen_c gen = new();

    // values at and around the edges of a range, or anywhere in it
    function int unsigned edge_value(int unsigned top, int unsigned knee);
      case ($urandom % 8)
        0: return 0;
        1: return 1;
        2: return knee - 1;
        3: return knee;
        4: return (knee < top) ? knee + 1 : top - 1;
        5: return top;
        6: return $urandom % 64;
        default: return $urandom % (top + 1);
      endcase
    endfunction


    function xing_c from_image(string kind);
      xing_c   x = new();
      image_c  img = gen.make(kind);
      column_c s = new();
      x.kind = kind;
      x.img  = img;
      for (int c = 0; c < COLS; c++) begin
        s.compute(img, c);
        for (int p = 0; p < WINS; p++) begin
          for (int q = 0; q < 4; q++) x.pair[c][p][q] = s.pair[p][q];
          x.had_core[c][p] = s.had_core[p];
          x.em_ring[c][p]  = s.em_ring[p];
          x.had_ring[c][p] = s.had_ring[p];
          x.sat[c][p]      = s.sat[p];
          x.err[c][p]      = s.err[p];
        end
      end
      for (int r = 0; r < ROI_ROWS; r++)
      for (int e = 0; e < COLS + 2; e++) x.rroi[r][e] = img.rroi(r - 1, e - 1);
      for (int c = 0; c < COLS; c++) for (int p = 0; p < WINS; p++) x.core[c][p] = img.roi(p, c);
      return x;
    endfunction

    // corrected cores at most the raw ones, as the subtraction gives them, and mostly below
    function void lower_cores(xing_c x);
      for (int c = 0; c < COLS; c++)
      for (int p = 0; p < WINS; p++) begin
        int unsigned raw = x.rroi[p+1][c+1];
        x.core[c][p] = ($urandom % 4 == 0) ? raw : $urandom % (raw + 1);
      end
    endfunction

    // crossings of free sums, drawn near the thresholds' edges
    function xing_c from_sums();
      xing_c x = new();
      int unsigned roi_range = ($urandom % 3 == 0) ? 8185 : 2 + $urandom % 3;
      x.kind = "sums";
      for (int c = 0; c < COLS; c++)
      for (int p = 0; p < WINS; p++) begin
        for (int q = 0; q < 4; q++) x.pair[c][p][q] = edge_value(2046, ($urandom % 2) ? 2046 : 300);
        x.had_core[c][p] = edge_value(4092, 1023);
        x.em_ring[c][p] = edge_value(12276, 1023);
        x.had_ring[c][p] = edge_value(12276, 1023);
        x.sat[c][p] = ($urandom % 16 == 0);
        x.err[c][p] = ($urandom % 4 == 0);
      end
      for (int r = 0; r < ROI_ROWS; r++)
      for (int e = 0; e < COLS + 2; e++) x.rroi[r][e] = $urandom % roi_range;
      lower_cores(x);
      return x;
    endfunction
  endclass

  stim_c stim = new();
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

  // the shape inputs and shape registers draw from their own stream, so the other stimulus of a
  // seed stays as it was before they existed
  int shape_seed;

  function automatic int unsigned shape_rand();
    return $random(shape_seed);
  endfunction

  function automatic int unsigned code_value();
    case (shape_rand() % 6)
      0: return 0;
      1: return 255;
      2: return 127 + shape_rand() % 3;
      default: return shape_rand() % 256;
    endcase
  endfunction

  function automatic xing_c make_xing(int sums_share);
    xing_c x = (!chain && $urandom % 100 < sums_share) ? stim.from_sums() : stim.from_image(
        image_kinds[$urandom%image_kinds.size()]
    );
    x.bunch  = $urandom % 3564;
    x.seq    = $urandom % 1024;
    x.token  = 0;
    x.zeroed = $urandom % 4096;
    for (int c = 0; c < COLS; c++)
    for (int p = 0; p < WINS; p++) begin
      for (int t = 0; t < 3; t++) x.code[c][p][t] = code_value();
      x.strip_sat[c][p] = (shape_rand() % 8 == 0);
      x.strip_err[c][p] = (shape_rand() % 4 == 0);
    end
    x.strip_zeroed = shape_rand() % 1024;
    if (shape_on) shape_codes(x);
    return x;
  endfunction

  // shape thresholds at the ends of the range and anywhere between
  function automatic int unsigned shape_thr_value();
    case (test_rand() % 8)
      0: return 0;
      1: return 1;
      2: return 254;
      3: return 255;
      4: return 127 + test_rand() % 3;
      default: return test_rand() % 256;
    endcase
  endfunction

  function automatic int unsigned clamp_code(int value);
    return (value < 0) ? 0 : (value > 255) ? 255 : value;
  endfunction

  // codes of shape runs: most at a threshold of a random set of the column, old or new, give
  // or take one
  function automatic void shape_codes(xing_c x);
    for (int c = 0; c < COLS; c++)
    for (int p = 0; p < WINS; p++) begin
      for (int t = 0; t < 3; t++) begin
        int k = test_rand() % SETS;
        int unsigned row = (test_rand() % 2) ? m.active[c][k].shape
            : m.shadow[k][m.col_bin_shadow[c]].shape;
        if (test_rand() % 4 == 0) x.code[c][p][t] = shape_thr_value();
        else x.code[c][p][t] = clamp_code(int'(shape_field(row, t)) + int'(test_rand() % 3) - 1);
      end
      x.strip_sat[c][p] = (test_rand() % 6 == 0);
    end
  endfunction

  task automatic drive_idle();
    drv_valid    = 1'b0;
    drv_col      = 3'($urandom);
    drv_em_pairs = {22{$urandom}};
    drv_roi_cur  = {8{$urandom}};
    drv_roi_core = {7{$urandom}};
    drv_token    = 1'($urandom);
  endtask

  // an image into the sum engine, whose columns reach this unit five cycles on and leave it
  // five after that
  task automatic send_image(xing_c x, int gap);
    for (int c = 0; c < COLS; c++) begin
      dec_c d;
      for (int k = 0; k < SETS; k++) mode_used[k][m.active_mode[k]]++;
      bin_used[m.active_bin[c]] = 1;
      d = m.decide(x, c);
      d.cycle = cycle + 10 + c;
      shape_slot(x, c, d.cycle);
      pending.push_back(d);
      added++;
    end
    img_valid    = 1'b1;
    img_towers   = x.img.towers_bits();
    img_raw      = x.img.raw_bits();
    img_link_err = x.img.err_bits();
    img_bunch    = 12'(x.bunch);
    img_seq      = 10'(x.seq);
    img_token    = x.token;
    img_zeroed   = 12'(x.zeroed);
    step();
    img_valid = 1'b0;
    for (int i = 1; i < gap; i++) begin
      if (i >= 10) begin
        img_towers   = {131{$urandom}};
        img_raw      = {131{$urandom}};
        img_link_err = {14{$urandom}};
        img_token    = 1'($urandom);
      end
      step();
    end
  endtask

  // one crossing: eight columns on consecutive cycles, then idle up to the gap
  task automatic send(xing_c x, int gap, int columns_sent = COLS);
    if (x.token && commit_pending) begin
      // count token crossings whose hits would differ under the old thresholds
      bit changed = 0;
      dec_c old_dec[COLS];
      for (int c = 0; c < COLS; c++) old_dec[c] = m.decide(x, c);
      m.commit();
      token_crossings++;
      for (int c = 0; c < COLS; c++) begin
        dec_c after = m.decide(x, c);
        if (after.hit != old_dec[c].hit || after.tau != old_dec[c].tau) changed = 1;
      end
      commits_visible += changed;
    end
    if (chain) begin
      send_image(x, gap);
      return;
    end
    for (int c = 0; c < columns_sent; c++) begin
      dec_c d;
      for (int k = 0; k < SETS; k++) mode_used[k][m.active_mode[k]]++;
      bin_used[m.active_bin[c]] = 1;
      d = m.decide(x, c);
      d.cycle = cycle + 5;
      shape_slot(x, c, d.cycle);
      pending.push_back(d);
      added++;
      drv_valid    = 1'b1;
      drv_col      = 3'(c);
      drv_em_pairs = x.pairs_bits(c);
      drv_had_core = x.had_core_bits(c);
      drv_em_ring  = x.ring_bits(c, 0);
      drv_had_ring = x.ring_bits(c, 1);
      drv_sat      = x.flag_bits(c, 0);
      drv_link_err = x.flag_bits(c, 1);
      drv_roi_prev = x.rroi_bits(c);
      drv_roi_cur  = x.rroi_bits(c + 1);
      drv_roi_next = x.rroi_bits(c + 2);
      drv_roi_core = x.core_bits(c);
      drv_bunch    = 12'(x.bunch);
      drv_seq      = 10'(x.seq);
      drv_token    = x.token;
      drv_zeroed   = 12'(x.zeroed);
      step();
    end
    for (int i = columns_sent; i < gap; i++) begin
      drive_idle();
      step();
    end
  endtask

  `include "bcp_reg_master.svh"

  task automatic reg_check(bit write, int unsigned byte_addr, int unsigned data);
    int unsigned expected;
    bit expected_err;
    m.reg_expect(write, byte_addr, data, commit_pending, expected, expected_err);
    reg_check_access(0, write, byte_addr, data, expected, expected_err);
  endtask

  function automatic int unsigned thr_addr(int k, int b, bit half_b);
    return DEC_BASE + 'h100 * k + 8 * b + (half_b ? 4 : 0);
  endfunction

  function automatic int unsigned random_thr_word(bit half_b);
    int unsigned low = half_b ? stim.edge_value(
        1023, 1023
    ) : stim.edge_value(
        4095, ($urandom % 2) ? 2046 : 300
    );
    int unsigned high = stim.edge_value(1023, ($urandom % 2) ? 1023 : 100);
    // stray bits outside the fields must be ignored
    return low | (high << 16) | (($urandom % 4 == 0) ? 32'hfc00f000 & $urandom : 0);
  endfunction

  // register accesses queued by the sequences and run by one task
  typedef struct {
    bit          write;
    int unsigned addr;
    int unsigned data;
  } reg_op_t;

  reg_op_t reg_ops[$];

  function automatic void reg_op(bit write, int unsigned byte_addr, int unsigned data);
    reg_op_t op;
    op.write = write;
    op.addr  = byte_addr;
    op.data  = data;
    reg_ops.push_back(op);
  endfunction

  task automatic reg_run();
    while (reg_ops.size() != 0) begin
      reg_op_t op = reg_ops.pop_front();
      reg_check(op.write, op.addr, op.data);
    end
  endtask

  function automatic void reg_reset_values();
    for (int k = 0; k < SETS; k++)
    for (int b = 0; b < BINS; b++) begin
      reg_op(0, thr_addr(k, b, 0), 0);
      reg_op(0, thr_addr(k, b, 1), 0);
    end
    for (int k = 0; k < SETS; k++) begin
      for (int b = 0; b < BINS; b++) reg_op(0, THR_C_BASE + 'h80 * k + 4 * b, 0);
      reg_op(0, SHAPE_ENABLE_BASE + 4 * k, 0);
    end
    reg_op(0, SET_MODE_ADDR, 0);
    for (int c = 0; c < COLS; c++) reg_op(0, COL_BIN_BASE + 4 * c, 0);
  endfunction

  function automatic void reg_unlisted();
    reg_op(0, DEC_BASE + 'h100 * ($urandom % 16) + 8 * (25 + $urandom % 7), 0);
    reg_op(1, DEC_BASE + 'h100 * ($urandom % 16) + 8 * (25 + $urandom % 7) + 4, $urandom);
    reg_op(0, SET_MODE_ADDR + 4 * (1 + $urandom % 3), 0);
    reg_op(1, COL_BIN_BASE + 4 * COLS + 4 * ($urandom % 4), 0);
    reg_op(0, SHAPE_ENABLE_BASE + 4 * SETS + 4 * (shape_rand() % 224), 0);
    reg_op(1, THR_C_BASE + 'h80 * (shape_rand() % 16) + 4 * (25 + shape_rand() % 7), shape_rand());
    reg_op(0, THR_C_BASE + 'h80 * SETS + 4 * (shape_rand() % 8), 0);
    reg_op(0, DEC_BASE + 'h1ffc, 0);
  endfunction

  function automatic void reg_new_config(int writes, int bin_offset);
    int unsigned chosen_bin[COLS];
    for (int c = 0; c < COLS; c++)
    chosen_bin[c] = (bin_offset >= 0) ? (c + bin_offset) % BINS : $urandom % BINS;
    // every set of the bins about to be used, then scattered others
    for (int c = 0; c < COLS; c++)
    for (int k = 0; k < SETS; k++) begin
      reg_op(1, thr_addr(k, chosen_bin[c], 0), random_thr_word(0));
      reg_op(1, thr_addr(k, chosen_bin[c], 1), random_thr_word(1));
    end
    for (int i = 0; i < writes; i++) begin
      int k = $urandom % SETS, b = $urandom % BINS;
      bit half_b = $urandom % 2;
      reg_op(1, thr_addr(k, b, half_b), random_thr_word(half_b));
      if ($urandom % 4 == 0) reg_op(0, thr_addr(k, b, half_b), 0);
      // shape thresholds share the row, with stray bits above the fields
      if (shape_rand() % 3 == 0) begin
        reg_op(1, THR_C_BASE + 'h80 * k + 4 * b, shape_rand());
        reg_op(0, thr_addr(k, b, !half_b), 0);
        reg_op(0, THR_C_BASE + 'h80 * k + 4 * b, 0);
      end
    end
    // shape tests stay off, the bits above the enables are ignored
    reg_op(1, SHAPE_ENABLE_BASE + 4 * (shape_rand() % SETS), shape_rand() & 32'hfffffff8);
    reg_op(1, SET_MODE_ADDR, $urandom);
    reg_op(0, SET_MODE_ADDR, 0);
    if (shape_on) begin
      // shape runs: thresholds of the bins about to be used and enables of every set
      for (int c = 0; c < COLS; c++)
      for (int k = 0; k < SETS; k++) begin
        int unsigned row = shape_thr_value() | (shape_thr_value() << 8)
            | (shape_thr_value() << 16) | ((test_rand() % 4 == 0) ? test_rand() & 'hff000000 : 0);
        reg_op(1, THR_C_BASE + 'h80 * k + 4 * chosen_bin[c], row);
      end
      for (int k = 0; k < SETS; k++) begin
        reg_op(1, SHAPE_ENABLE_BASE + 4 * k, (test_rand() % 4 == 0) ? 0 : test_rand());
        reg_op(0, SHAPE_ENABLE_BASE + 4 * k, 0);
      end
    end
    for (int c = 0; c < COLS; c++) begin
      if ($urandom % 5 == 0)
        reg_op(1, COL_BIN_BASE + 4 * c,
               ($urandom % 2) ? 25 + $urandom % 7 : 32'h20 << ($urandom % 27));
      reg_op(1, COL_BIN_BASE + 4 * c, chosen_bin[c]);
      reg_op(0, COL_BIN_BASE + 4 * c, 0);
    end
  endfunction

  // a shadow write while pending must be refused and change nothing
  function automatic void reg_while_pending(int accesses);
    for (int i = 0; i < accesses; i++) begin
      int k = $urandom % SETS, b = $urandom % BINS;
      bit half_b = $urandom % 2;
      case ($urandom % 4)
        0: reg_op(1, thr_addr(k, b, half_b), random_thr_word(half_b));
        1:
        reg_op(1, ($urandom % 2) ? SET_MODE_ADDR : COL_BIN_BASE + 4 * ($urandom % 8),
               $urandom % 25);
        default: reg_op(0, thr_addr(k, b, half_b), 0);
      endcase
    end
    reg_op(1, THR_C_BASE + 'h80 * (shape_rand() % SETS) + 4 * (shape_rand() % BINS), shape_rand());
    reg_op(1, SHAPE_ENABLE_BASE + 4 * (shape_rand() % SETS), shape_rand());
  endfunction

  int unsigned seed;
  int          epochs;
  int          max_gap;
  int          sums_share;
  int          pending_wait;
  bit          cover_all;
  bit          xing_run;
  bit          xing_busy;
  xing_c       xing_queue   [$];

  // one worker sends every crossing, queued ones first, random ones while running
  task automatic xing_worker();
    forever begin
      xing_c x = null;
      if (xing_queue.size() != 0) x = xing_queue.pop_front();
      else if (xing_run) begin
        x = make_xing(sums_share);
        x.gap = 10 + $urandom % (max_gap - 9);
        x.columns_sent = COLS;
      end
      if (x == null) step();
      else begin
        xing_busy = 1;
        send(x, x.gap, x.columns_sent);
        // a reset that cuts a crossing short must come right after its last column
        if (x.reset_after) begin
          rst_n = 1'b0;
          drive_idle();
        end
        xing_busy = 0;
      end
    end
  endtask

  task automatic xing_drain();
    while (xing_queue.size() != 0 || xing_busy) step();
  endtask

  function automatic void queue_xing(xing_c x, int gap, int columns_sent = COLS);
    x.gap = gap;
    x.columns_sent = columns_sent;
    xing_queue.push_back(x);
  endfunction

  task automatic commit_epoch(int writes, int bin_offset);
    // new shadow values while crossings run on the old ones
    xing_run = 1;
    reg_new_config(writes, bin_offset);
    reg_run();
    commit_pending = 1'b1;
    reg_while_pending(2 + $urandom % 4);
    reg_run();
    repeat (pending_wait) step();
    xing_run = 0;
    xing_drain();
    // the token crossing, then a few more before the commit completes
    begin
      // free sums give the token crossing many windows near the thresholds
      xing_c x = make_xing(100);
      x.token = 1;
      queue_xing(x, 10 + $urandom % (max_gap - 9));
    end
    repeat (1 + $urandom % 3) queue_xing(make_xing(sums_share), 10 + $urandom % (max_gap - 9));
    xing_drain();
    commit_pending = 1'b0;
  endtask

  // directed shape cases: free sums with a local maximum on every other window of every other
  // column, all passing a cluster threshold of 100 and the isolation thresholds
  int unsigned directed_bin         [COLS];
  int          directed_commits = 0;

  function automatic xing_c grid_xing();
    xing_c x = new();
    int phi_offset = test_rand() % 2, eta_offset = test_rand() % 2;
    x.kind = "shape";
    for (int c = 0; c < COLS; c++)
    for (int p = 0; p < WINS; p++) begin
      for (int q = 0; q < 4; q++) x.pair[c][p][q] = 101 + test_rand() % 1946;
      x.had_core[c][p] = test_rand() % 1023;
      x.em_ring[c][p] = test_rand() % 1023;
      x.had_ring[c][p] = test_rand() % 1023;
      x.sat[c][p] = 0;
      x.err[c][p] = test_rand() % 2;
      x.strip_sat[c][p] = 0;
      x.strip_err[c][p] = test_rand() % 2;
      for (int t = 0; t < 3; t++) x.code[c][p][t] = test_rand() % 256;
    end
    for (int r = 0; r < ROI_ROWS; r++)
    for (int e = 0; e < COLS + 2; e++)
    x.rroi[r][e] = ((r + phi_offset) % 2 == 0 && (e + eta_offset) % 2 == 0) ? 100 + test_rand() % 8000
        : test_rand() % 100;
    for (int c = 0; c < COLS; c++)
    for (int p = 0; p < WINS; p++) x.core[c][p] = test_rand() % (x.rroi[p+1][c+1] + 1);
    x.bunch = test_rand() % 3564;
    x.seq = test_rand() % 1024;
    x.token = 0;
    x.zeroed = test_rand() % 4096;
    x.strip_zeroed = test_rand() % 1024;
    return x;
  endfunction

  // code of test t that fails or passes a threshold, where it can
  function automatic int unsigned shape_code(int t, int unsigned threshold, bit failing);
    if (t == 0) begin
      if (failing && threshold > 0) return test_rand() % threshold;
      return threshold + test_rand() % (256 - threshold);
    end
    if (failing && threshold < 255) return threshold + 1 + test_rand() % (255 - threshold);
    return test_rand() % (threshold + 1);
  endfunction

  // thresholds that every code but a few fails
  function automatic int unsigned strict_row();
    return (128 + test_rand() % 128) | ((test_rand() % 128) << 8) | ((test_rand() % 128) << 16);
  endfunction

  // bins, cluster and isolation thresholds of the directed crossings, then the shape settings
  function automatic void directed_config(int unsigned enable[SETS], int unsigned set_mode,
                                          bit write_thr_c, int unsigned row_kind);
    for (int c = 0; c < COLS; c++) begin
      directed_bin[c] = test_rand() % BINS;
      reg_op(1, COL_BIN_BASE + 4 * c, directed_bin[c]);
    end
    for (int c = 0; c < COLS; c++)
    for (int k = 0; k < SETS; k++) begin
      reg_op(1, thr_addr(k, directed_bin[c], 0), 100 | (1023 << 16));
      reg_op(1, thr_addr(k, directed_bin[c], 1), 'h03ff03ff);
      if (write_thr_c) begin
        int unsigned row;
        case (row_kind)
          0: row = shape_thr_value() | (shape_thr_value() << 8) | (shape_thr_value() << 16);
          1:
          row = (64 + test_rand() % 128) | ((64 + test_rand() % 128) << 8)
              | ((64 + test_rand() % 128) << 16);
          default: row = strict_row();
        endcase
        reg_op(1, THR_C_BASE + 'h80 * k + 4 * directed_bin[c], row);
      end
      reg_op(0, THR_C_BASE + 'h80 * k + 4 * directed_bin[c], 0);
    end
    for (int k = 0; k < SETS; k++) begin
      reg_op(1, SHAPE_ENABLE_BASE + 4 * k, enable[k] | (test_rand() & 32'hfffffff8));
      reg_op(0, SHAPE_ENABLE_BASE + 4 * k, 0);
    end
    reg_op(1, SET_MODE_ADDR, set_mode);
  endfunction

  // the queued writes, then a commit at a token crossing of the grid
  task automatic directed_commit();
    xing_c x;
    reg_run();
    commit_pending = 1'b1;
    repeat (40) step();
    x = grid_xing();
    x.token = 1;
    queue_xing(x, 10);
    xing_drain();
    commit_pending = 1'b0;
    directed_commits++;
  endtask

  task automatic directed_crossings(int count, int code_kind);
    repeat (count) begin
      xing_c x = grid_xing();
      for (int c = 0; c < COLS; c++)
      for (int p = 0; p < WINS; p++) begin
        int k = test_rand() % SETS;
        int unsigned row = m.active[c][k].shape;
        case (code_kind)
          // one test of one set at its threshold give or take one, the others passing that set
          0: begin
            int t = test_rand() % 3;
            for (int u = 0; u < 3; u++) x.code[c][p][u] = (u == 0) ? 255 : 0;
            x.code[c][p][t] = clamp_code(int'(shape_field(row, t)) + int'(test_rand() % 3) - 1);
          end
          // each test of one set failing or passing at random
          1:
          for (int t = 0; t < 3; t++)
          x.code[c][p][t] = shape_code(t, shape_field(row, t), test_rand() % 2);
          // failing codes, saturated strips on some windows and towers on a few
          2: begin
            for (int t = 0; t < 3; t++) x.code[c][p][t] = shape_code(t, shape_field(row, t), 1);
            x.strip_sat[c][p] = test_rand() % 2;
            x.sat[c][p] = (test_rand() % 8 == 0);
          end
          // the ends of the range
          3: for (int t = 0; t < 3; t++) x.code[c][p][t] = (test_rand() % 2) ? 0 : 255;
          // every pairing of the two link-error flags
          default: begin
            x.err[c][p] = p % 2;
            x.strip_err[c][p] = (p / 2) % 2;
          end
        endcase
      end
      queue_xing(x, 10 + test_rand() % 6);
    end
    xing_drain();
  endtask

  task automatic shape_directed();
    int unsigned enable[SETS];
    if (chain && shape_case != "random")
      $fatal(1, "the directed shape cases need free sums, not +chain");
    case (shape_case)
      "edges": begin
        for (int k = 0; k < SETS; k++) enable[k] = (k % 2) ? 7 : 1 + test_rand() % 7;
        directed_config(enable, 0, 1, 0);
        directed_commit();
        directed_crossings(16, 0);
      end
      "enables": begin
        // every set takes every enable value once
        for (int turn = 0; turn < 8; turn++) begin
          for (int k = 0; k < SETS; k++) enable[k] = (k + turn) % 8;
          directed_config(enable, 0, 1, 1);
          directed_commit();
          directed_crossings(2, 1);
        end
      end
      "strip_sat": begin
        for (int k = 0; k < SETS; k++) enable[k] = 7;
        directed_config(enable, 0, 1, 2);
        directed_commit();
        directed_crossings(8, 2);
      end
      "tau": begin
        // tau mode ignores the shape settings, which must still apply once back in em mode
        for (int k = 0; k < SETS; k++) enable[k] = 7;
        directed_config(enable, 'hff00, 1, 2);
        directed_commit();
        directed_crossings(8, 2);
        reg_op(1, SET_MODE_ADDR, 0);
        directed_commit();
        directed_crossings(4, 2);
      end
      "reset_thr": begin
        for (int k = 0; k < SETS; k++) enable[k] = 7;
        directed_config(enable, 0, 0, 0);
        directed_commit();
        directed_crossings(8, 3);
        directed_crossings(4, 1);
      end
      "commit": begin
        // the crossing before the token on the old shape settings, the token crossing on the new
        repeat (4) begin
          xing_c earlier, token_xing;
          model_c next_model;
          int changed = 0;
          for (int k = 0; k < SETS; k++) enable[k] = test_rand() % 8;
          directed_config(enable, test_rand() << 8, 1, 1);
          reg_run();
          next_model = new m;
          next_model.commit();
          commit_pending = 1'b1;
          repeat (40) step();
          earlier = grid_xing();
          for (int c = 0; c < COLS; c++)
          for (int p = 0; p < WINS; p++)
          for (int t = 0; t < 3; t++) begin
            int k = test_rand() % SETS;
            int unsigned row = (test_rand() % 2) ? m.active[c][k].shape
                : next_model.active[c][k].shape;
            earlier.code[c][p][t] =
                clamp_code(int'(shape_field(row, t)) + int'(test_rand() % 3) - 1);
          end
          token_xing = new earlier;
          token_xing.token = 1;
          token_xing.bunch = (earlier.bunch + 1) % 3564;
          for (int c = 0; c < COLS; c++) begin
            dec_c old_dec = m.decide(earlier, c), new_dec = next_model.decide(earlier, c);
            if (old_dec.hit != new_dec.hit) changed++;
          end
          if (changed == 0) begin
            errors++;
            $error("commit case: the new shape settings change no hit of the crossing");
          end
          queue_xing(earlier, 10);
          queue_xing(token_xing, 10);
          xing_drain();
          commit_pending = 1'b0;
          directed_commits++;
        end
      end
      "link_err": directed_crossings(8, 4);
      "random": ;
      default: $fatal(1, "unknown shape case %s", shape_case);
    endcase
  endtask

  // what each case must have exercised in the checked columns
  function automatic void shape_require();
    string required[$];
    case (shape_case)
      "edges":
      for (int t = 0; t < 3; t++)
      for (int delta = -1; delta <= 1; delta++)
      required.push_back($sformatf("test %0d at threshold %0d", t, delta));
      "enables":
      for (int e = 0; e < 8; e++)
      for (int f = 0; f < 8; f++) required.push_back($sformatf("enable %0d failing %0d", e, f));
      "strip_sat": begin
        required.push_back("strip saturation passes failing shape tests");
        required.push_back("tower saturation passes failing shape tests");
      end
      "tau": begin
        for (int k = 8; k < SETS; k++)
        required.push_back($sformatf("tau set %0d hits with failing shape tests", k));
      end
      "reset_thr": required.push_back("reset thresholds pass extreme codes");
      "link_err":
      for (int e = 0; e < 4; e++)
      required.push_back($sformatf("link error %0d strip %0d", e % 2, e / 2));
      default: ;
    endcase
    required.push_back("em set shape failure");
    foreach (required[i])
    if (!shape_seen.exists(required[i])) begin
      errors++;
      $error("shape case %s never saw: %s", shape_case, required[i]);
    end else $display("  %s: %0d", required[i], shape_seen[required[i]]);
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 4;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 10;
    if (!$value$plusargs("sums_share=%d", sums_share)) sums_share = 50;
    if (!$value$plusargs("pending_wait=%d", pending_wait)) pending_wait = 20;
    cover_all = $test$plusargs("cover_all");
    chain = $test$plusargs("chain");
    shape_on = $value$plusargs("shape=%s", shape_case);
    void'($urandom(seed));
    shape_seed = seed;
    test_seed  = seed ^ 'h5a3c96e1;
    watchdog   = 20000 + epochs * 40000 + (shape_on ? 40000 : 0);
    $display("decision bench: seed %0d, %0d commits, gaps 10 to %0d, %0d%% free sums%s", seed,
             epochs, max_gap, chain ? 0 : sums_share, chain ? ", fed by the sum engine" : "");

    m.reset();
    drive_idle();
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

    if (shape_on) begin
      shape_directed();
      xing_drain();
    end

    // diagonal plateau and saturation
    begin
      automatic xing_c x = stim.from_image("diagonal");
      x.bunch = 1;
      queue_xing(x, 10);
      x = stim.from_image("sat_ring");
      x.bunch = 2;
      queue_xing(x, 10);
      xing_drain();
    end

    for (int n = 0; n < epochs; n++)
    commit_epoch(cover_all ? 200 : 40, cover_all ? 8 * (n % 4) : -1);

    // reset in the middle of a crossing brings back the reset thresholds
    begin
      automatic xing_c x = make_xing(sums_share);
      x.reset_after = 1;
      queue_xing(x, 5, 5);
      xing_drain();
      x.reset_after = 0;
      added -= pending.size();
      pending.delete();
      shape_slots.delete();
      drive_idle();
      m.reset();
      step();
      step();
      rst_n = 1'b1;
      step();
      xing_run = 1;
      repeat (6) reg_op(0, thr_addr($urandom % SETS, $urandom % BINS, $urandom % 2), 0);
      reg_op(0, SET_MODE_ADDR, 0);
      reg_run();
      xing_run = 0;
      xing_drain();
      queue_xing(x, 10);
      xing_drain();
    end

    // rows written before the reset read as the reset row again, whatever the RAM holds
    if (shape_case == "reset_thr") begin
      int unsigned enable[SETS];
      string key = "reset thresholds pass extreme codes";
      int earlier_count;
      earlier_count = shape_seen.exists(key) ? shape_seen[key] : 0;
      for (int k = 0; k < SETS; k++) enable[k] = 7;
      directed_config(enable, 0, 0, 0);
      directed_commit();
      directed_crossings(8, 3);
      if (shape_seen[key] == earlier_count) begin
        errors++;
        $error("no window checked the reset shape thresholds after the reset");
      end else $display("  %s after the reset: %0d", key, shape_seen[key] - earlier_count);
    end
    repeat (10) step();

    if (pending.size() != 0) begin
      errors++;
      $error("%0d expected columns never seen", pending.size());
    end
    $display(
        "  %0d columns, %0d local maxima, %0d hits (%0d unsaturated), %0d tau windows, %0d saturated maxima",
        columns, max_seen, hits_seen, plain_hits, tau_seen, sat_hits);
    $display(
        "  %0d commits at the token (%0d changing the token crossing's hits), %0d diagonal crossings",
        token_crossings, commits_visible, diagonal_checked);
    $display("  %0d local maxima whose corrected core differs from the raw one", core_differs);
    if (cover_all) begin
      for (int b = 0; b < BINS; b++)
      if (!bin_used[b]) begin
        errors++;
        $error("eta bin %0d was never active", b);
      end
      for (int k = 8; k < SETS; k++)
      if (mode_used[k][0] == 0 || mode_used[k][1] == 0) begin
        errors++;
        $error("set %0d was not used in both modes", k);
      end
    end
    if (shape_on) begin
      shape_require();
      $display("  shape case %s: %0d directed commits, %0d kinds of window seen", shape_case,
               directed_commits, shape_seen.num());
    end
    if (errors == 0 && columns == added && token_crossings == epochs + directed_commits
        && diagonal_checked > 0 && core_differs > 0
        && plain_hits > 0 && tau_seen > 0 && sat_hits > 0
        && commits_visible > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors, %0d of %0d columns checked", errors, columns, added);
    end
    $finish;
  end

endmodule
