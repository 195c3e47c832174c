package sum_model_pkg;

  localparam int ENV_PHI = 19;
  localparam int ENV_ETA = 11;
  localparam int NUM_POS = 418;
  localparam int WINS = 16;
  localparam int COLS = 8;
  localparam int ROI_ROWS = 18;
  localparam int TOWER_SAT = 1023;
  localparam int RINGS = 2 * ENV_ETA;

  // tower holds the corrected image, raw the image before the pile-up subtraction
  class image_c;
    int unsigned tower   [NUM_POS];
    int unsigned raw     [NUM_POS];
    int unsigned pileup  [  RINGS];
    bit          link_err[NUM_POS];
    int unsigned bunch;
    int unsigned seq;
    bit          token;
    int unsigned zeroed;
    string       kind;

    static function int pos(int layer, int p, int e);
      return (layer * ENV_PHI + p + 1) * ENV_ETA + e + 1;
    endfunction

    // core coordinates, p = -1 to 17, e = -1 to 9
    function int unsigned em(int p, int e);
      return tower[pos(0, p, e)];
    endfunction

    function int unsigned had(int p, int e);
      return tower[pos(1, p, e)];
    endfunction

    function void set_em(int p, int e, int unsigned value);
      tower[pos(0, p, e)] = value;
    endfunction

    function void set_had(int p, int e, int unsigned value);
      tower[pos(1, p, e)] = value;
    endfunction

    function int unsigned roi(int p, int e);
      return em(p, e) + em(p + 1, e) + em(p, e + 1) + em(p + 1, e + 1) + had(p, e) + had(p + 1, e) +
          had(p, e + 1) + had(p + 1, e + 1);
    endfunction

    // rroi(p, e), the RoI core of the raw image
    function int unsigned rroi(int p, int e);
      int unsigned sum = 0;
      for (int layer = 0; layer < 2; layer++)
      for (int dp = 0; dp <= 1; dp++)
      for (int de = 0; de <= 1; de++) sum += raw[pos(layer, p+dp, e+de)];
      return sum;
    endfunction

    // every tower of ring (layer, eta column) less its estimate, a saturated tower kept
    function void subtract();
      for (int i = 0; i < NUM_POS; i++) begin
        int unsigned estimate = pileup[(i/(ENV_PHI*ENV_ETA))*ENV_ETA+i%ENV_ETA];
        if (raw[i] == TOWER_SAT) tower[i] = TOWER_SAT;
        else tower[i] = (raw[i] > estimate) ? raw[i] - estimate : 0;
      end
    endfunction

    function logic [4179:0] towers_bits();
      logic [4179:0] bits;
      for (int i = 0; i < NUM_POS; i++) bits[10*i+:10] = tower[i][9:0];
      return bits;
    endfunction

    function logic [4179:0] raw_bits();
      logic [4179:0] bits;
      for (int i = 0; i < NUM_POS; i++) bits[10*i+:10] = raw[i][9:0];
      return bits;
    endfunction

    function logic [417:0] err_bits();
      logic [417:0] bits;
      for (int i = 0; i < NUM_POS; i++) bits[i] = link_err[i];
      return bits;
    endfunction
  endclass

  // every window summed on its own, nothing shared between windows
  class column_c;
    int          col;
    int unsigned pair    [WINS] [       4];
    int unsigned had_core[WINS];
    int unsigned em_ring [WINS];
    int unsigned had_ring[WINS];
    int unsigned roi     [WINS];
    // raw RoI cores of the previous, this and the next window column, p' = -1 to 16
    int unsigned rroi    [   3] [ROI_ROWS];
    bit          sat     [WINS];
    bit          err     [WINS];

    function void compute(image_c img, int c);
      col = c;
      for (int p = 0; p < WINS; p++) begin
        int unsigned em4 = 0, had4 = 0;
        pair[p][0] = img.em(p, c) + img.em(p + 1, c);
        pair[p][1] = img.em(p, c + 1) + img.em(p + 1, c + 1);
        pair[p][2] = img.em(p, c) + img.em(p, c + 1);
        pair[p][3] = img.em(p + 1, c) + img.em(p + 1, c + 1);
        had_core[p] = img.had(p, c) + img.had(p + 1, c) + img.had(p, c + 1) + img.had(p + 1, c + 1);
        roi[p] = img.roi(p, c);
        sat[p] = 0;
        err[p] = 0;
        for (int dp = -1; dp <= 2; dp++) begin
          for (int de = -1; de <= 2; de++) begin
            bit in_core = (dp >= 0 && dp <= 1 && de >= 0 && de <= 1);
            if (!in_core) begin
              em4 += img.em(p + dp, c + de);
              had4 += img.had(p + dp, c + de);
            end
            for (int layer = 0; layer < 2; layer++) begin
              int i = image_c::pos(layer, p + dp, c + de);
              if (img.tower[i] == TOWER_SAT) sat[p] = 1;
              if (img.link_err[i]) err[p] = 1;
            end
          end
        end
        em_ring[p]  = em4;
        had_ring[p] = had4;
      end
      for (int k = 0; k < 3; k++)
      for (int r = 0; r < ROI_ROWS; r++) rroi[k][r] = img.rroi(r - 1, c - 1 + k);
    endfunction

    function logic [703:0] pairs_bits();
      for (int p = 0; p < WINS; p++)
      for (int q = 0; q < 4; q++) pairs_bits[44*p+11*q+:11] = pair[p][q][10:0];
    endfunction

    function logic [191:0] had_core_bits();
      for (int p = 0; p < WINS; p++) had_core_bits[12*p+:12] = had_core[p][11:0];
    endfunction

    function logic [223:0] em_ring_bits();
      for (int p = 0; p < WINS; p++) em_ring_bits[14*p+:14] = em_ring[p][13:0];
    endfunction

    function logic [223:0] had_ring_bits();
      for (int p = 0; p < WINS; p++) had_ring_bits[14*p+:14] = had_ring[p][13:0];
    endfunction

    function logic [223:0] roi_bits();
      for (int p = 0; p < WINS; p++) roi_bits[14*p+:14] = roi[p][13:0];
    endfunction

    function logic [251:0] rroi_bits(int k);
      for (int r = 0; r < ROI_ROWS; r++) rroi_bits[14*r+:14] = rroi[k][r][13:0];
    endfunction

    function logic [15:0] sat_bits();
      for (int p = 0; p < WINS; p++) sat_bits[p] = sat[p];
    endfunction

    function logic [15:0] err_bits();
      for (int p = 0; p < WINS; p++) err_bits[p] = err[p];
    endfunction
  endclass

  // stimulus images of every kind the benches use
  // draws come from the calling thread, which the bench seeds from +seed
  class image_gen_c;
    function int unsigned rnd(int unsigned range);
      int unsigned r = $urandom;
      return (range == 0) ? r : (r % range);
    endfunction

    function image_c make(string kind);
      image_c img = new();
      img.kind = kind;
      foreach (img.tower[i]) img.tower[i] = 0;
      foreach (img.link_err[i]) img.link_err[i] = 0;
      case (kind)
        "random": foreach (img.tower[i]) img.tower[i] = rnd(1024);
        "small": foreach (img.tower[i]) img.tower[i] = rnd(64);
        "high": foreach (img.tower[i]) img.tower[i] = 1000 + rnd(23);
        "full": foreach (img.tower[i]) img.tower[i] = TOWER_SAT;
        "zero": ;
        "sparse": begin
          int n = 1 + rnd(12);
          for (int j = 0; j < n; j++)
          img.tower[rnd(NUM_POS)] = (rnd(4) == 0) ? TOWER_SAT : rnd(1024);
        end
        "plateau": begin
          // equal towers everywhere, so every roi is equal
          int unsigned v = rnd(1024);
          foreach (img.tower[i]) img.tower[i] = v;
        end
        "blocks": begin
          // equal 2x2 sums across window and group boundaries
          int unsigned v = 1 + rnd(200);
          int p0 = rnd(14) - 1, e0 = rnd(7) - 1;
          int h = 2 + rnd(5), w = 2 + rnd(5);
          for (int p = p0; p < p0 + h && p <= 17; p++)
          for (int e = e0; e < e0 + w && e <= 9; e++) img.set_em(p, e, v);
        end
        "diagonal": begin
          img.set_em(5, 3, 50);
          img.set_em(4, 4, 50);
          img.set_em(6, 2, 50);
        end
        "sat_core": img.set_em(rnd(16), rnd(8), TOWER_SAT);
        "sat_ring": begin
          // a 1023 on the isolation ring of window (8, 4), hadronic layer
          int d = rnd(12);
          int ring_p[12] = '{7, 7, 7, 7, 8, 8, 9, 9, 10, 10, 10, 10};
          int ring_e[12] = '{3, 4, 5, 6, 3, 6, 3, 6, 3, 4, 5, 6};
          img.set_had(ring_p[d], ring_e[d], TOWER_SAT);
          img.set_em(8, 4, 30);
          img.set_em(9, 5, 30);
        end
        "edge": begin
          // hot towers on the environment border
          for (int j = 0; j < 6; j++) begin
            int side = rnd(4);
            int p = (side == 0) ? -1 : (side == 1) ? 17 : rnd(19) - 1;
            int e = (side == 2) ? -1 : (side == 3) ? 9 : rnd(11) - 1;
            if (rnd(2) == 0) img.set_em(p, e, rnd(1024));
            else img.set_had(p, e, rnd(1024));
          end
        end
        default: $fatal(1, "unknown image kind %s", kind);
      endcase
      // the kind is drawn as the raw image, then corrected with no, one common or a random
      // estimate per ring, mostly small and now and then up to the full range
      img.raw = img.tower;
      begin
        int mode = rnd(4);
        int unsigned common = rnd(64);
        foreach (img.pileup[r]) begin
          case (mode)
            0: img.pileup[r] = 0;
            1: img.pileup[r] = common;
            default: img.pileup[r] = (rnd(8) == 0) ? rnd(1024) : rnd(48);
          endcase
        end
      end
      img.subtract();
      case (rnd(
          4
      ))
        0: ;
        1: foreach (img.link_err[i]) img.link_err[i] = (rnd(64) == 0);
        2: img.link_err[rnd(NUM_POS)] = 1;
        3: foreach (img.link_err[i]) img.link_err[i] = (rnd(2) == 0);
      endcase
      img.bunch  = rnd(3564);
      img.seq    = rnd(1024);
      img.token  = (rnd(8) == 0);
      img.zeroed = rnd(4096);
      return img;
    endfunction
  endclass

endpackage
