package shape_model_pkg;

  localparam int ENV_PHI = 19;
  localparam int ENV_ETA = 11;
  localparam int NUM_POS = 418;
  localparam int STRIP_PHI = 17;
  localparam int STRIP_ETA = 9;
  localparam int NUM_STRIP_POS = 153;
  localparam int WINS = 16;
  localparam int COLS = 8;
  localparam int STRIP_MAX = 255;
  localparam int TOWER_MAX = 1023;

  // peak choice of a window
  localparam int TIE_NONE = 0;
  localparam int TIE_NEIGHBOR = 1;
  localparam int TIE_CENTROID = 2;
  localparam int TIE_LOWER = 3;

  class image_c;
    int unsigned strip    [NUM_STRIP_POS] [4];
    bit          strip_err[NUM_STRIP_POS];
    int unsigned tower    [      NUM_POS];
    int unsigned zeroed;
    string       kind;

    static function int pos(int layer, int p, int e);
      return (layer * ENV_PHI + p + 1) * ENV_ETA + e + 1;
    endfunction

    static function int strip_pos(int p, int e);
      return STRIP_ETA * p + e;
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

    function logic [4895:0] strips_bits();
      for (int q = 0; q < NUM_STRIP_POS; q++)
      for (int k = 0; k < 4; k++) strips_bits[32*q+8*k+:8] = strip[q][k][7:0];
    endfunction

    function logic [152:0] strip_err_bits();
      for (int q = 0; q < NUM_STRIP_POS; q++) strip_err_bits[q] = strip_err[q];
    endfunction

    function logic [4179:0] towers_bits();
      for (int i = 0; i < NUM_POS; i++) towers_bits[10*i+:10] = tower[i][9:0];
    endfunction
  endclass

  // one window, formed on its own from the images
  class window_c;
    int          p;
    int          e;
    int unsigned s             [8];
    int unsigned e8;
    int unsigned e3;
    int unsigned w;
    int unsigned c;
    int unsigned h;
    int          kstar;
    int          tie;
    int          maxima;
    int unsigned concentration;
    int unsigned width;
    int unsigned had_fraction;
    bit          strip_sat;
    bit          link_error;
    int unsigned strip_top;

    function int unsigned at(int k);
      return (k < 0 || k > 7) ? 0 : s[k];
    endfunction

    function int unsigned neighbors(int k);
      return at(k - 1) + at(k + 1);
    endfunction

    function void from_strips(int unsigned profile[8], int unsigned core_em, int unsigned core_had);
      s = profile;
      c = core_em;
      h = core_had;
      shape();
    endfunction

    function void compute(image_c img, int wp, int we);
      int q[4];
      p = wp;
      e = we;
      q[0] = image_c::strip_pos(p, e);
      q[1] = image_c::strip_pos(p + 1, e);
      q[2] = image_c::strip_pos(p, e + 1);
      q[3] = image_c::strip_pos(p + 1, e + 1);
      for (int k = 0; k < 4; k++) begin
        s[k]   = img.strip[q[0]][k] + img.strip[q[1]][k];
        s[k+4] = img.strip[q[2]][k] + img.strip[q[3]][k];
      end
      c = img.em(p, e) + img.em(p + 1, e) + img.em(p, e + 1) + img.em(p + 1, e + 1);
      h = img.had(p, e) + img.had(p + 1, e) + img.had(p, e + 1) + img.had(p + 1, e + 1);
      strip_top = 0;
      link_error = 0;
      for (int j = 0; j < 4; j++) begin
        if (img.strip_err[q[j]]) link_error = 1;
        for (int k = 0; k < 4; k++)
        if (img.strip[q[j]][k] > strip_top) strip_top = img.strip[q[j]][k];
      end
      strip_sat = (strip_top == STRIP_MAX);
      shape();
    endfunction

    function void shape();
      int unsigned top = 0;
      int unsigned top_neighbors = 0;
      int unsigned least_moment = '1;
      int neighbor_ties = 0;
      int moment_ties = 0;

      e8 = 0;
      for (int k = 0; k < 8; k++) e8 += s[k];

      // largest value, then the largest neighbor sum, then the smallest W(k), then the lowest k
      for (int k = 0; k < 8; k++) if (s[k] > top) top = s[k];
      maxima = 0;
      for (int k = 0; k < 8; k++)
      if (s[k] == top) begin
        maxima++;
        if (neighbors(k) > top_neighbors) top_neighbors = neighbors(k);
      end
      for (int k = 0; k < 8; k++)
      if (s[k] == top && neighbors(k) == top_neighbors) begin
        neighbor_ties++;
        if (second_moment(k) < least_moment) least_moment = second_moment(k);
      end
      kstar = -1;
      for (int k = 0; k < 8; k++)
      if (s[k] == top && neighbors(k) == top_neighbors && second_moment(k) == least_moment) begin
        moment_ties++;
        if (kstar < 0) kstar = k;
      end
      if (maxima == 1) tie = TIE_NONE;
      else if (neighbor_ties == 1) tie = TIE_NEIGHBOR;
      else if (moment_ties == 1) tie = TIE_CENTROID;
      else tie = TIE_LOWER;

      e3 = three_sum(kstar);
      w = second_moment(kstar);

      // codes as the specification's table writes them
      concentration = concentration_code(e3);
      width = width_code(w);
      if (c + h == 0) had_fraction = 0;
      else had_fraction = min255((256 * h) / (c + h));
    endfunction

    function int unsigned three_sum(int peak);
      return at(peak - 1) + at(peak) + at(peak + 1);
    endfunction

    function int unsigned second_moment(int peak);
      int unsigned sum = 0;
      for (int k = 0; k < 8; k++) begin
        int distance = k - peak;
        sum += s[k] * int'(distance * distance);
      end
      return sum;
    endfunction

    function int unsigned concentration_code(int unsigned three);
      return (e8 == 0) ? 255 : min255((256 * three) / e8);
    endfunction

    function int unsigned width_code(int unsigned moment);
      if (e8 == 0) return 0;
      if (moment >= 4 * e8) return 255;
      return (64 * moment) / e8;
    endfunction

    static function int unsigned min255(int unsigned value);
      return (value > 255) ? 255 : value;
    endfunction
  endclass

  class column_c;
    int      col;
    window_c win [WINS];

    function void compute(image_c img, int c);
      col = c;
      for (int p = 0; p < WINS; p++) begin
        win[p] = new();
        win[p].compute(img, p, c);
      end
    endfunction

    function logic [127:0] concentration_bits();
      for (int p = 0; p < WINS; p++) concentration_bits[8*p+:8] = win[p].concentration[7:0];
    endfunction

    function logic [127:0] width_bits();
      for (int p = 0; p < WINS; p++) width_bits[8*p+:8] = win[p].width[7:0];
    endfunction

    function logic [127:0] had_fraction_bits();
      for (int p = 0; p < WINS; p++) had_fraction_bits[8*p+:8] = win[p].had_fraction[7:0];
    endfunction

    function logic [15:0] strip_sat_bits();
      for (int p = 0; p < WINS; p++) strip_sat_bits[p] = win[p].strip_sat;
    endfunction

    function logic [15:0] link_error_bits();
      for (int p = 0; p < WINS; p++) link_error_bits[p] = win[p].link_error;
    endfunction
  endclass

  // a window to place: s(0) to s(7) and the core sums, or -1 for random core sums
  class profile_c;
    int unsigned s [8];
    int          c;
    int          h;

    function new(int unsigned values[8], int core_em = -1, int core_had = -1);
      s = values;
      c = core_em;
      h = core_had;
    endfunction

    function profile_c mirror();
      int unsigned m[8];
      profile_c x;
      for (int k = 0; k < 8; k++) m[k] = s[7-k];
      x = new(m, c, h);
      return x;
    endfunction
  endclass

  // stimulus images; draws come from the calling thread, which the bench seeds
  class image_gen_c;
    profile_c lists[string][$];
    int       next[string];
    int       dropped           = 0;

    function int unsigned rnd(int unsigned range);
      int unsigned r = $urandom;
      return (range == 0) ? r : (r % range);
    endfunction

    function int unsigned between(int unsigned low, int unsigned high);
      return low + rnd(high - low + 1);
    endfunction

    function void add(string kind, int unsigned values[8], int core_em = -1, int core_had = -1,
                      bit both = 0);
      profile_c x = new(values, core_em, core_had);
      lists[kind].push_back(x);
      if (both) lists[kind].push_back(x.mirror());
    endfunction

    function new();
      build_examples();
      build_ties();
      build_plateaus();
      build_limits();
      build_codes();
    endfunction

    // the worked examples of the specification
    function void build_examples();
      add("examples", '{0, 0, 0, 100, 100, 10, 0, 0});
      add("examples", '{0, 0, 10, 100, 100, 0, 0, 0});
      add("examples", '{510, 0, 0, 0, 0, 0, 0, 510});
      add("examples", '{0, 0, 0, 80, 0, 20, 0, 0});
      add("examples", '{0, 0, 25, 0, 100, 0, 25, 0});
      add("examples", '{0, 0, 0, 70, 0, 0, 0, 30});
      add("examples", '{0, 0, 100, 0, 100, 0, 0, 10});
      add("examples", '{10, 0, 0, 100, 0, 100, 0, 0});
      add("examples", '{0, 0, 0, 0, 0, 0, 0, 0});
      add("examples", '{0, 0, 0, 80, 0, 20, 0, 0}, 90, 10);
      add("examples", '{0, 0, 0, 80, 0, 20, 0, 0}, 300, 20);
      add("examples", '{0, 0, 0, 80, 0, 20, 0, 0}, 0, 5);
      add("examples", '{0, 0, 0, 80, 0, 20, 0, 0}, 0, 0);
    endfunction

    function void build_ties();
      add("ties", '{0, 0, 0, 100, 100, 10, 0, 0}, -1, -1, 1);
      add("ties", '{0, 0, 0, 255, 255, 1, 0, 0}, -1, -1, 1);
      add("ties", '{510, 510, 509, 0, 0, 0, 0, 0}, -1, -1, 1);

      // three equal maxima
      add("ties", '{50, 0, 50, 0, 50, 0, 0, 0}, -1, -1, 1);
      add("ties", '{0, 50, 10, 50, 0, 50, 20, 0}, -1, -1, 1);
      add("ties", '{0, 0, 80, 80, 80, 0, 0, 0}, -1, -1, 1);
      add("ties", '{20, 90, 5, 90, 5, 90, 20, 0}, -1, -1, 1);
      add("ties", '{77, 3, 77, 0, 0, 4, 77, 0}, -1, -1, 1);
      add("ties", '{300, 300, 0, 0, 0, 0, 300, 300}, -1, -1, 1);

      // equal neighbor sums on an uneven profile: the lower k wins, and the mirror differs
      add("ties", '{50, 0, 50, 0, 0, 5, 0, 0}, -1, -1, 1);

      // every pair of tied peaks with the left neighbor sum below, equal to and above the right
      for (int i = 0; i < 8; i++)
      for (int j = i + 1; j < 8; j++)
      for (int relation = 0; relation < 3; relation++) begin
        for (int attempt = 0; attempt < 400; attempt++) begin
          int unsigned v[8];
          window_c x = new();
          int unsigned left, right;
          for (int k = 0; k < 8; k++) v[k] = 10 * rnd(5);
          v[i]  = 60;
          v[j]  = 60;
          x.s   = v;
          left  = x.neighbors(i);
          right = x.neighbors(j);
          if ((relation == 0 && left < right) || (relation == 1 && left == right)
              || (relation == 2 && left > right)) begin
            add("ties", v);
            break;
          end
        end
      end

      // peaks tied on their neighbor sums, with the centroid on either side of them or between
      for (int i = 0; i < 8; i++)
      for (int j = i + 1; j < 8; j++)
      for (int relation = 0; relation < 3; relation++) begin
        for (int attempt = 0; attempt < 2000; attempt++) begin
          int unsigned v[8];
          window_c x = new();
          int balance;
          for (int k = 0; k < 8; k++) v[k] = (rnd(2) == 0) ? 0 : 10 * rnd(3);
          v[i] = 60;
          v[j] = 60;
          x.from_strips(v, 0, 0);
          if (x.neighbors(i) != x.neighbors(j)) continue;
          balance = int'(x.second_moment(i)) - int'(x.second_moment(j));
          if ((relation == 0 && balance < 0) || (relation == 1 && balance == 0)
              || (relation == 2 && balance > 0)) begin
            add("ties", v);
            break;
          end
        end
      end
      add("ties", '{0, 0, 100, 0, 100, 0, 0, 10}, -1, -1, 1);
      add("ties", '{0, 0, 100, 0, 100, 0, 0, 0});
      add("ties", '{0, 100, 0, 100, 0, 100, 0, 0}, -1, -1, 1);
      add("ties", '{7, 100, 0, 100, 0, 100, 0, 3}, -1, -1, 1);
      add("ties", '{255, 0, 255, 0, 255, 0, 255, 0}, -1, -1, 1);
      add("ties", '{510, 0, 0, 510, 0, 0, 0, 510}, -1, -1, 1);

      // three peaks with random neighbors
      for (int n = 0; n < 24; n++) begin
        int unsigned v[8];
        int unsigned peak = between(20, 510);
        for (int k = 0; k < 8; k++) v[k] = rnd(peak);
        for (int m = 0; m < 3; m++) v[rnd(8)] = peak;
        add("ties", v);
      end
    endfunction

    // runs of equal strips at every start and length, with every kind of outside neighbor
    function void build_plateaus();
      int unsigned peaks[4] = '{60, 255, 510, 1};
      for (int length = 1; length <= 8; length++)
      for (int start = 0; start + length <= 8; start++)
      for (int left = 0; left < 3; left++)
      for (int right = 0; right < 3; right++) begin
        int unsigned v[8];
        int unsigned peak = peaks[rnd(4)];
        int unsigned outside[3];
        if ((start == 0 && left != 0) || (start + length == 8 && right != 0)) continue;
        outside = '{0, peak / 2, peak - 1};
        for (int k = 0; k < 8; k++) v[k] = (peak > 2) ? rnd(peak / 3) : 0;
        for (int k = start; k < start + length; k++) v[k] = peak;
        if (start > 0) v[start-1] = outside[left];
        if (start + length < 8) v[start+length] = outside[right];
        add("plateau", v);
      end
    endfunction

    // W - 4 E8 = target with the peak at m, from one strip at distance 1 and one at distance 3
    function void width_limit(string kind, int m, int target, int unsigned peak);
      int unsigned v[8];
      window_c check = new();
      int d1 = (m + 1 <= 7) ? m + 1 : m - 1;
      int d3 = (m + 3 <= 7) ? m + 3 : m - 3;
      int d2 = (m + 2 <= 7) ? m + 2 : m - 2;
      int three = (4 * int'(peak) + target + 4) / 5;
      while ((5 * three - 4 * int'(peak) - target) % 3 != 0) three++;
      for (int k = 0; k < 8; k++) v[k] = 0;
      v[m]  = peak;
      v[d3] = three;
      v[d1] = (5 * three - 4 * int'(peak) - target) / 3;
      v[d2] = rnd(peak);

      // keep it only where the peak stayed at m
      check.from_strips(v, 0, 0);
      if (check.kstar == m && int'(check.w) - 4 * int'(check.e8) == target) add(kind, v);
      else dropped++;
    endfunction

    function void build_limits();
      // E8 = 0 with every kind of core sum
      add("limits", '{0, 0, 0, 0, 0, 0, 0, 0}, 0, 0);
      add("limits", '{0, 0, 0, 0, 0, 0, 0, 0}, 0, 5);
      add("limits", '{0, 0, 0, 0, 0, 0, 0, 0}, 5, 0);
      add("limits", '{0, 0, 0, 0, 0, 0, 0, 0}, 4092, 4092);
      add("limits", '{0, 0, 0, 0, 0, 0, 0, 0});

      // strips at their largest
      add("limits", '{510, 0, 0, 0, 0, 0, 0, 510});
      add("limits", '{510, 510, 510, 510, 510, 510, 510, 510});
      add("limits", '{510, 0, 0, 0, 0, 0, 0, 0}, -1, -1, 1);
      add("limits", '{510, 1, 1, 1, 1, 1, 1, 510}, -1, -1, 1);
      add("limits", '{510, 509, 0, 0, 0, 0, 0, 510}, -1, -1, 1);

      // W at 4 E8 - 1, 4 E8 and 4 E8 + 1
      for (int m = 0; m < 8; m++)
      for (int target = -1; target <= 1; target++) begin
        width_limit("limits", m, target, between(100, 510));
        width_limit("limits", m, target, between(20, 60));
      end

      // E3 = E8 and E3 = E8 - 1 at every peak position
      for (int m = 0; m < 8; m++) begin
        int unsigned v[8];
        int far = (m < 4) ? 7 : 0;
        for (int k = 0; k < 8; k++) v[k] = 0;
        v[m] = between(2, 510);
        if (m > 0) v[m-1] = rnd(v[m]);
        if (m < 7) v[m+1] = rnd(v[m]);
        add("limits", v);
        v[far] = 1;
        add("limits", v);
      end

      // a quotient of 255 below the limit: E3 < E8 and C > 0
      add("limits", '{0, 0, 0, 510, 0, 0, 0, 1}, -1, -1, 1);
      add("limits", '{0, 0, 510, 510, 510, 0, 0, 6}, -1, -1, 1);
      add("limits", '{0, 0, 510, 510, 510, 0, 0, 7}, -1, -1, 1);
      add("limits", '{0, 0, 0, 254, 0, 0, 0, 1}, 1, 255);
      add("limits", '{0, 0, 0, 0, 0, 0, 0, 0}, 1, 4091);
      add("limits", '{0, 0, 0, 0, 0, 0, 0, 0}, 16, 4076);

      add("limits", '{1, 0, 0, 200, 99, 0, 0, 0}, -1, -1, 1);
      add("limits", '{0, 0, 0, 100, 3, 0, 0, 34}, -1, -1, 1);
      add("limits", '{0, 0, 0, 50, 0, 0, 0, 0}, 1, 300);
      add("limits", '{0, 0, 0, 50, 0, 0, 0, 0}, 700, 0);

      // C = 0 with H above 0, and C + H = 0
      add("limits", '{0, 0, 0, 90, 40, 0, 0, 0}, 0, 1);
      add("limits", '{0, 0, 0, 90, 40, 0, 0, 0}, 0, 4092);
      add("limits", '{0, 0, 0, 90, 40, 0, 0, 0}, 0, 517);
      add("limits", '{0, 0, 0, 90, 40, 0, 0, 0}, 0, 0);
      add("limits", '{3, 200, 0, 0, 0, 0, 0, 0}, 4092, 0);
      add("limits", '{3, 200, 0, 0, 0, 0, 0, 0}, 4092, 4092);
    endfunction

    // each code one below, at and one above a value of interest
    function void build_codes();
      // concentration 254, 255 and the half
      add("codes", '{0, 0, 50, 100, 30, 0, 1, 0}, -1, -1, 1);
      add("codes", '{0, 0, 0, 100, 0, 0, 0, 100});
      add("codes", '{0, 0, 0, 100, 0, 0, 0, 101});
      add("codes", '{0, 0, 1, 101, 0, 0, 0, 100});
      add("codes", '{0, 0, 0, 255, 0, 0, 0, 1}, -1, -1, 1);
      add("codes", '{0, 0, 0, 255, 0, 0, 0, 2}, -1, -1, 1);
      add("codes", '{40, 40, 40, 40, 40, 40, 40, 40});

      // width 0, 1 and 2
      add("codes", '{0, 0, 0, 200, 0, 0, 0, 0}, -1, -1, 1);
      add("codes", '{490, 7, 0, 0, 0, 0, 0, 0}, -1, -1, 1);
      add("codes", '{490, 8, 0, 0, 0, 0, 0, 0}, -1, -1, 1);
      add("codes", '{490, 10, 0, 0, 0, 0, 0, 0}, -1, -1, 1);
      add("codes", '{490, 15, 0, 0, 0, 0, 0, 0}, -1, -1, 1);
      add("codes", '{490, 16, 0, 0, 0, 0, 0, 0}, -1, -1, 1);

      // width 253 to 255 below the limit, where 64 W / E8 runs out of room
      for (int m = 0; m < 8; m++)
      for (int target = -8; target <= -1; target++) width_limit("codes", m, target, between(8, 40));

      // hadronic fraction 0, 1, 2, 127 to 129, 253 to 255
      begin
        int pairs[22][2] = '{
            '{100, 0},
            '{4092, 1},
            '{256, 1},
            '{255, 1},
            '{254, 1},
            '{127, 1},
            '{126, 1},
            '{101, 100},
            '{100, 100},
            '{100, 101},
            '{99, 101},
            '{4092, 4092},
            '{1, 126},
            '{1, 127},
            '{1, 128},
            '{1, 254},
            '{1, 255},
            '{2, 509},
            '{2, 510},
            '{0, 1},
            '{0, 4092},
            '{0, 0}
        };
        for (int n = 0; n < 22; n++)
        add("codes", '{0, 0, 30, 60, 0, 0, 0, 0}, pairs[n][0], pairs[n][1]);
      end
    endfunction

    // a core sum split over four towers
    function void split_core(image_c img, int p, int e, int layer, int unsigned total);
      int unsigned part[4];
      int unsigned rest = total;
      for (int j = 0; j < 4; j++) part[j] = 0;
      while (rest > 0) begin
        int j = rnd(4);
        int unsigned room = TOWER_MAX - part[j];
        int unsigned take = (rest < 64) ? rest : between(1, rest);
        if (take > room) take = room;
        part[j] += take;
        rest -= take;
      end
      for (int j = 0; j < 4; j++) begin
        int tp = p + j % 2, te = e + j / 2;
        if (layer == 0) img.set_em(tp, te, part[j]);
        else img.set_had(tp, te, part[j]);
      end
    endfunction

    function int unsigned random_core();
      case (rnd(
          4
      ))
        0: return 0;
        1: return rnd(64);
        2: return rnd(4093);
        default: return rnd(600);
      endcase
    endfunction

    // s(k) split over the two phi rows of the core, each strip 0 to 255
    function void place(image_c img, int p, int e, profile_c x);
      for (int k = 0; k < 8; k++) begin
        int column = e + k / 4;
        int unsigned low = (x.s[k] > STRIP_MAX) ? x.s[k] - STRIP_MAX : 0;
        int unsigned high = (x.s[k] < STRIP_MAX) ? x.s[k] : STRIP_MAX;
        int unsigned a = between(low, high);
        img.strip[image_c::strip_pos(p, column)][k%4]   = a;
        img.strip[image_c::strip_pos(p+1, column)][k%4] = x.s[k] - a;
      end
      split_core(img, p, e, 0, (x.c < 0) ? random_core() : x.c);
      split_core(img, p, e, 1, (x.h < 0) ? random_core() : x.h);
    endfunction

    // the windows of one parity, which share no strip or core tower
    function void grid(int parity, int slot, output int p, output int e);
      p = 2 * (slot % 8) + parity;
      e = 2 * (slot / 8) + parity;
    endfunction

    function int list_size(string kind);
      return lists.exists(kind) ? lists[kind].size() : 0;
    endfunction

    function bit is_list(string kind);
      return lists.exists(kind);
    endfunction

    function void fill_strips(image_c img, int unsigned range);
      foreach (img.strip[q, k]) img.strip[q][k] = rnd(range);
    endfunction

    function void fill_towers(image_c img, int unsigned range);
      foreach (img.tower[i]) img.tower[i] = rnd(range);
    endfunction

    // environment border towers, which the unit never reads
    function void fill_border(image_c img);
      for (int layer = 0; layer < 2; layer++)
      for (int p = -1; p <= 17; p++)
      for (int e = -1; e <= 9; e++)
      if (p < 0 || p > 16 || e < 0 || e > 8) img.tower[image_c::pos(layer, p, e)] = rnd(1024);
    endfunction

    // directed: the next 32 profiles of a list in the grid of one parity
    // random: 32 profiles drawn from it
    function image_c make(string kind, int parity = -1, bit in_order = 0);
      image_c img = new();
      img.kind = kind;
      foreach (img.strip[q, k]) img.strip[q][k] = 0;
      foreach (img.strip_err[q]) img.strip_err[q] = 0;
      foreach (img.tower[i]) img.tower[i] = 0;
      if (parity < 0) parity = rnd(2);

      if (is_list(kind)) begin
        // the row and column that this grid leaves out get random strips
        for (int p = 0; p < STRIP_PHI; p++)
        for (int e = 0; e < STRIP_ETA; e++)
        if (p == 16 * (1 - parity) || e == 8 * (1 - parity))
          for (int k = 0; k < 4; k++) img.strip[image_c::strip_pos(p, e)][k] = rnd(256);
        for (int slot = 0; slot < 32; slot++) begin
          int p, e, n;
          grid(parity, slot, p, e);
          if (in_order) begin
            n = next[kind] % lists[kind].size();
            next[kind]++;
          end else n = rnd(lists[kind].size());
          place(img, p, e, lists[kind][n]);
        end
      end else
        case (kind)
          "random": begin
            fill_strips(img, 256);
            fill_towers(img, 1024);
          end
          "small": begin
            // many equal strips, so many ties
            fill_strips(img, 4);
            fill_towers(img, 4);
          end
          "tie_heavy": begin
            // strips of a few values, so that peaks, neighbor sums and W(k) often tie
            int unsigned values[4] = '{0, 0, 30, 60};
            foreach (img.strip[q, k]) img.strip[q][k] = values[rnd(4)];
            fill_towers(img, 1024);
          end
          "high": begin
            foreach (img.strip[q, k]) img.strip[q][k] = between(240, 255);
            foreach (img.tower[i]) img.tower[i] = between(1000, 1023);
          end
          "sparse": begin
            int n = 1 + rnd(20);
            for (int j = 0; j < n; j++) img.strip[rnd(NUM_STRIP_POS)][rnd(4)] = between(1, 255);
            n = rnd(20);
            for (int j = 0; j < n; j++) img.tower[rnd(NUM_POS)] = between(1, 1023);
          end
          "zero": ;
          "mixed": begin
            foreach (img.strip[q, k])
            case (rnd(
                4
            ))
              0: img.strip[q][k] = 0;
              1: img.strip[q][k] = rnd(4);
              2: img.strip[q][k] = between(250, 255);
              default: img.strip[q][k] = rnd(256);
            endcase
            foreach (img.tower[i])
            img.tower[i] = (rnd(3) == 0) ? 0 : (rnd(3) == 0) ? 1023 : rnd(1024);
          end
          "saturation": begin
            // a strip of 255 or 254 at every strip of every core position, one per window
            fill_strips(img, 200);
            fill_towers(img, 1024);
            for (int slot = 0; slot < 32; slot++) begin
              int p, e;
              grid(parity, slot, p, e);
              p += slot % 2;
              e += (slot / 2) % 2;
              img.strip[image_c::strip_pos(p, e)][(slot/4)%4] = (slot < 16) ? 255 : 254;
            end
          end
          "strips_full": foreach (img.strip[q, k]) img.strip[q][k] = 255 - parity;
          "towers_full": begin
            fill_strips(img, 256);
            foreach (img.tower[i]) img.tower[i] = 1023;
          end
          "towers_mix": begin
            fill_strips(img, 256);
            for (int slot = 0; slot < 32; slot++) begin
              int p, e;
              grid(parity, slot, p, e);
              case (slot % 5)
                0: split_core(img, p, e, 0, 4092);
                1: split_core(img, p, e, 1, 4092);
                2: begin
                  split_core(img, p, e, 0, 4092);
                  split_core(img, p, e, 1, 4092);
                end
                3: img.set_em(p + rnd(2), e + rnd(2), 1023);
                default: img.set_had(p + rnd(2), e + rnd(2), 1023);
              endcase
            end
          end
          "edge": begin
            // the last strip row and column, which only windows phi 15 and eta 7 reach
            for (int p = 0; p < STRIP_PHI; p++)
            for (int e = 0; e < STRIP_ETA; e++)
            if (p == 16 || e == 8) begin
              int q = image_c::strip_pos(p, e);
              for (int k = 0; k < 4; k++) img.strip[q][k] = (rnd(6) == 0) ? 255 : rnd(256);
              img.strip_err[q] = (rnd(3) == 0);
              img.set_em(p, e, rnd(1024));
              img.set_had(p, e, rnd(1024));
            end
          end
          default: $fatal(1, "unknown image kind %s", kind);
        endcase
      fill_border(img);

      case (rnd(
          4
      ))
        0: ;
        1: foreach (img.strip_err[q]) img.strip_err[q] |= (rnd(32) == 0);
        2: img.strip_err[rnd(NUM_STRIP_POS)] = 1;
        3: foreach (img.strip_err[q]) img.strip_err[q] |= (rnd(2) == 0);
      endcase
      img.zeroed = rnd(1024);
      return img;
    endfunction
  endclass

endpackage
