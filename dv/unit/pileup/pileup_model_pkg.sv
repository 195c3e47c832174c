package pileup_model_pkg;

  localparam int ENV_PHI = 19;
  localparam int ENV_ETA = 11;
  localparam int LAYERS = 2;
  localparam int NUM_POS = 418;
  localparam int RINGS = 22;
  localparam int CORE_FIRST = 1;
  localparam int CORE_LAST = 16;
  localparam int CORE_COLS = 8;
  localparam int BINS = 25;
  localparam int SAT = 1023;
  localparam int CEIL_MAX = 1023;
  localparam int SCALE_MAX = 255;
  localparam int OFFSET_MAX = 255;
  localparam int NUM_STRIP_POS = 153;
  localparam int STRIP_BYTES = 612;
  localparam int NUM_LINKS = 12;
  localparam int STRIP_LINKS = 10;

  localparam int PU_BASE = 'h07000;
  localparam int LAYER_STRIDE = 'h80;

  typedef struct {
    int unsigned ceil;
    int unsigned scale;
    int unsigned offset;
  } entry_t;

  function automatic int pos(int layer, int row, int col);
    return (layer * ENV_PHI + row) * ENV_ETA + col;
  endfunction

  function automatic int ring_of(int layer, int col);
    return layer * ENV_ETA + col;
  endfunction

  // core column whose bin an environment column takes
  function automatic int bin_column(int col);
    if (col - 1 < 0) return 0;
    if (col - 1 > CORE_COLS - 1) return CORE_COLS - 1;
    return col - 1;
  endfunction

  // K(n) rounded up, K(0) = 0
  function automatic int unsigned reciprocal(int n);
    if (n == 0) return 0;
    return (65536 + n - 1) / n;
  endfunction

  function automatic int unsigned entry_word(entry_t e);
    return e.ceil | (e.scale << 10) | (e.offset << 18);
  endfunction

  function automatic entry_t entry_of_word(int unsigned word);
    entry_t e;
    e.ceil   = word & 'h3ff;
    e.scale  = (word >> 10) & 'hff;
    e.offset = (word >> 18) & 'hff;
    return e;
  endfunction

  function automatic int unsigned subtract(int unsigned t, int unsigned s);
    if (t == SAT) return SAT;
    return (t > s) ? t - s : 0;
  endfunction

  class image_c;
    int unsigned tower           [      NUM_POS];
    bit          live            [      NUM_POS];
    bit          link_err        [      NUM_POS];
    int unsigned strip           [  STRIP_BYTES];
    bit          strip_link_error[NUM_STRIP_POS];
    int unsigned bunch;
    int unsigned seq;
    bit          token;
    int unsigned zeroed;
    int unsigned strip_zeroed;
    string       kind;
    int          gap;
    int          reset_length;
    longint      cycle;

    // expected outputs
    int unsigned corrected       [      NUM_POS];
    int unsigned estimate        [        RINGS];
    int unsigned count           [        RINGS];

    function logic [4179:0] towers_bits();
      for (int i = 0; i < NUM_POS; i++) towers_bits[10*i+:10] = tower[i][9:0];
    endfunction

    function logic [4179:0] corrected_bits();
      for (int i = 0; i < NUM_POS; i++) corrected_bits[10*i+:10] = corrected[i][9:0];
    endfunction

    function logic [417:0] live_bits();
      for (int i = 0; i < NUM_POS; i++) live_bits[i] = live[i];
    endfunction

    function logic [417:0] link_err_bits();
      for (int i = 0; i < NUM_POS; i++) link_err_bits[i] = link_err[i];
    endfunction

    function logic [4895:0] strips_bits();
      for (int i = 0; i < STRIP_BYTES; i++) strips_bits[8*i+:8] = strip[i][7:0];
    endfunction

    function logic [152:0] strip_link_error_bits();
      for (int i = 0; i < NUM_STRIP_POS; i++) strip_link_error_bits[i] = strip_link_error[i];
    endfunction

    function image_c copy();
      image_c other = new this;
      return other;
    endfunction

    // the estimate of one ring, from its core rows
    function int unsigned ring_estimate(int ring, entry_t e, output int unsigned sum, output int n);
      int layer = ring / ENV_ETA;
      int col = ring % ENV_ETA;
      longint unsigned scaled;
      longint unsigned value;
      sum = 0;
      n   = 0;
      for (int y = CORE_FIRST; y <= CORE_LAST; y++) begin
        int p = pos(layer, y, col);
        sum += (tower[p] < e.ceil) ? tower[p] : e.ceil;
        n += live[p];
      end
      scaled = longint'(sum) * reciprocal(n) * e.scale;
      value  = (scaled >> 23) + e.offset;
      return (value > SAT) ? SAT : int'(value);
    endfunction

    // corrected image with the given ring entries
    function void correct(entry_t entries[RINGS]);
      for (int r = 0; r < RINGS; r++) begin
        int unsigned sum;
        int n;
        estimate[r] = ring_estimate(r, entries[r], sum, n);
        count[r] = n;
        for (int y = 0; y < ENV_PHI; y++) begin
          int p = pos(r / ENV_ETA, y, r % ENV_ETA);
          corrected[p] = subtract(tower[p], estimate[r]);
        end
      end
    endfunction

    // the corrected image differs between two sets of entries
    function bit entries_matter(entry_t a[RINGS], entry_t b[RINGS]);
      image_c one = copy();
      image_c two = copy();
      one.correct(a);
      two.correct(b);
      for (int p = 0; p < NUM_POS; p++) if (one.corrected[p] != two.corrected[p]) return 1;
      return 0;
    endfunction

    // a position that is not live reads zero
    function void set_tower(int p, int unsigned value, bit is_live = 1);
      live[p]  = is_live;
      tower[p] = is_live ? value : 0;
    endfunction
  endclass

  // PU_TABLE shadow, the column bins of the decision engine and the active ring entries
  class tables_c;
    entry_t      shadow    [   LAYERS] [BINS];
    int unsigned bin_shadow[CORE_COLS];
    entry_t      active    [    RINGS];

    function void reset();
      foreach (shadow[l, b]) shadow[l][b] = '{0, 0, 0};
      foreach (active[r]) active[r] = '{0, 0, 0};
      for (int c = 0; c < CORE_COLS; c++) bin_shadow[c] = c;
    endfunction

    function entry_t ring_entry(int ring);
      int layer = ring / ENV_ETA;
      int col = ring % ENV_ETA;
      return shadow[layer][bin_shadow[bin_column(col)]];
    endfunction

    function void commit();
      for (int r = 0; r < RINGS; r++) active[r] = ring_entry(r);
    endfunction

    function tables_c copy();
      tables_c t = new();
      t.shadow = shadow;
      t.bin_shadow = bin_shadow;
      t.active = active;
      return t;
    endfunction

    // expected answer to a register access; a write changes the shadow
    function void reg_expect(bit write, int unsigned byte_addr, int unsigned data,
                             output int unsigned expected, output bit expected_err);
      int unsigned offset = byte_addr - PU_BASE;
      int layer = offset / LAYER_STRIDE;
      int b = (offset % LAYER_STRIDE) / 4;
      expected = 0;
      expected_err = 0;
      if (byte_addr >= PU_BASE && offset % 4 == 0 && layer < LAYERS && b < BINS) begin
        if (write) shadow[layer][b] = entry_of_word(data);
        else expected = entry_word(shadow[layer][b]);
      end else expected_err = 1;
    endfunction
  endclass

endpackage
