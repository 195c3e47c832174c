`include "bcp_defines.vh"

module tb;

  localparam int WORDS = `BCP_WORDS_PER_XING;
  localparam int OBJECTS = `BCP_NUM_OBJECTS;
  localparam int WORD0_CYCLE = 16;
  localparam bit [31:0] CHECK_CRC = 32'hAF4881B8;

  // stimulus kinds, one per release
  localparam int RANDOM = 0;
  localparam int TIES = 1;
  localparam int UNUSED = 2;
  localparam int OVERFLOW_OWN = 3;
  localparam int OVERFLOW_A = 4;
  localparam int OVERFLOW_B = 5;
  localparam int OVERFLOW_MERGE = 6;
  localparam int SATURATE = 7;
  localparam int TREE_OWN = 8;
  localparam int TREE_ZEROED_A = 9;
  localparam int TREE_ZEROED_B = 10;
  localparam int TREE_A = 11;
  localparam int TREE_B = 12;
  localparam int KINDS = 13;

  // seeded xorshift generator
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

  // bit-serial reflected crc-32 of words 0 to 8, each lsb first
  function automatic bit [31:0] frame_crc(bit [63:0] words[WORDS]);
    bit [31:0] crc = 32'hFFFFFFFF;
    for (int w = 0; w < WORDS - 1; w++) begin
      for (int b = 0; b < 64; b++) begin
        bit feedback = crc[0] ^ words[w][b];
        crc = crc >> 1;
        if (feedback) crc ^= 32'hEDB88320;
      end
    end
    return ~crc;
  endfunction

  class release_t;
    int number;
    int kind;
    bit [63:0] own[OBJECTS];
    bit [47:0] own_mults;
    bit own_overflow;
    bit own_tree_error;
    bit [1:0] enable;
    bit [1:0] used;
    bit [63:0] lane[2][WORDS];
    bit [11:0] bunch;
    bit [9:0] seq;
    bit token;
    bit delay_change;
    bit [63:0] words[WORDS];
    // outcome of the model, for the scenario counts
    int merged;
    bit overflow_sources[4];
    bit tree_sources[5];
    bit saturated;
    bit all_equal;
  endclass

  // side order of the interface specification: does a go before b
  function automatic bit goes_first(bit [63:0] a, int input_a, int pos_a, bit [63:0] b, int input_b,
                                    int pos_b);
    int key_a = a[56] ? a[47:36] : a[35:24];
    int key_b = b[56] ? b[47:36] : b[35:24];
    int group_a = a[4:1] / 2 + 8 * (a[7:5] / 2);
    int group_b = b[4:1] / 2 + 8 * (b[7:5] / 2);
    if (key_a != key_b) return key_a > key_b;
    if (a[55:48] != b[55:48]) return a[55:48] < b[55:48];
    if (group_a != group_b) return group_a < group_b;
    if (input_a != input_b) return input_a < input_b;
    return pos_a < pos_b;
  endfunction

  // expected side frame
  function automatic void predict(release_t r);
    bit [63:0] word[$];
    int source[$];
    int position[$];
    bit list_overflow[3];
    bit [1:0] zeroed = r.enable & ~r.used;
    bit overflow;
    bit tree_error;

    // candidates: valid words of the own list and of each used list
    for (int i = 0; i < OBJECTS; i++) begin
      if (r.own[i][0]) begin
        word.push_back(r.own[i]);
        source.push_back(0);
        position.push_back(i);
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (!r.used[k]) continue;
      for (int i = 1; i <= OBJECTS; i++) begin
        if (r.lane[k][i][0]) begin
          word.push_back(r.lane[k][i]);
          source.push_back(k + 1);
          position.push_back(i);
        end
      end
    end

    // plain insertion sort
    for (int i = 1; i < word.size(); i++) begin
      for (int j = i; j > 0; j--) begin
        if (!goes_first(word[j], source[j], position[j], word[j-1], source[j-1], position[j-1]))
          break;
        begin
          bit [63:0] w = word[j];
          int s = source[j];
          int p = position[j];
          word[j] = word[j-1];
          source[j] = source[j-1];
          position[j] = position[j-1];
          word[j-1] = w;
          source[j-1] = s;
          position[j-1] = p;
        end
      end
    end
    r.merged = word.size();

    r.words  = '{default: '0};
    for (int i = 0; i < OBJECTS && i < word.size(); i++) r.words[1+i] = word[i];

    r.saturated = 1'b0;
    for (int k = 0; k < 16; k++) begin
      int sum = r.own_mults[3*k+:3];
      for (int l = 0; l < 2; l++) if (r.used[l]) sum += r.lane[l][0][16+3*k+:3];
      if (sum > 7) r.saturated = 1'b1;
      r.words[0][16+3*k+:3] = sum > 7 ? 7 : sum;
    end

    r.overflow_sources[0] = r.own_overflow;
    r.overflow_sources[1] = r.used[0] && r.lane[0][0][12];
    r.overflow_sources[2] = r.used[1] && r.lane[1][0][12];
    r.overflow_sources[3] = word.size() > OBJECTS;
    overflow = r.overflow_sources[0] || r.overflow_sources[1] || r.overflow_sources[2] ||
        r.overflow_sources[3];

    r.tree_sources[0] = r.own_tree_error;
    r.tree_sources[1] = zeroed[0];
    r.tree_sources[2] = zeroed[1];
    r.tree_sources[3] = r.used[0] && r.lane[0][0][13];
    r.tree_sources[4] = r.used[1] && r.lane[1][0][13];
    tree_error = 1'b0;
    foreach (r.tree_sources[i]) tree_error |= r.tree_sources[i];

    r.words[0][11:0] = r.bunch;
    r.words[0][12] = overflow;
    r.words[0][13] = tree_error;
    r.words[0][14] = zeroed[0];
    r.words[0][15] = zeroed[1];
    r.words[WORDS-1][31:0] = frame_crc(r.words);
  endfunction

  // device under test
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         s_valid;
  logic [  3:0] s_index;
  logic [127:0] s_data;
  logic [  1:0] s_used;
  logic [511:0] s_list_objects;
  logic [ 47:0] s_list_mults;
  logic         s_list_overflow;
  logic         s_list_tree_error;
  logic [  1:0] s_list_enable;
  logic [ 11:0] s_bunch;
  logic [  9:0] s_seq;
  logic         s_token;
  logic         s_delay_change;
  logic [ 63:0] m_side_data;
  logic         m_side_valid;
  logic         m_side_sof;
  logic [  9:0] m_side_seq;
  logic         side_commit_done;

  bcp_side_merge dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_valid          (s_valid),
      .s_index          (s_index),
      .s_data           (s_data),
      .s_used           (s_used),
      .s_list_objects   (s_list_objects),
      .s_list_mults     (s_list_mults),
      .s_list_overflow  (s_list_overflow),
      .s_list_tree_error(s_list_tree_error),
      .s_list_enable    (s_list_enable),
      .s_bunch          (s_bunch),
      .s_seq            (s_seq),
      .s_token          (s_token),
      .s_delay_change   (s_delay_change),
      .m_side_data      (m_side_data),
      .m_side_valid     (m_side_valid),
      .m_side_sof       (m_side_sof),
      .m_side_seq       (m_side_seq),
      .side_commit_done (side_commit_done)
  );

  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  typedef struct {
    release_t release_item;
    int word;
  } slot_t;

  int unsigned seed = 1;
  int releases = 2000;
  int mode = 0;
  int max_gap = 12;
  int errors = 0;
  int words_checked = 0;
  int frames_checked = 0;
  int back_to_back = 0;
  int done_seen = 0;
  int done_expected = 0;
  int token_without_change = 0;
  int kind_count[KINDS];
  int full_equal = 0;
  int unsorted_lists = 0;
  int hole_lists = 0;
  int duplicate_lists = 0;
  int ignored_words = 0;
  int overflow_only[4];
  int tree_only[5];
  int saturated_frames = 0;
  int all_unused = 0;
  int disabled_both = 0;
  int merged_full = 0;

  rng_t rng;
  slot_t due[longint];
  slot_t drive_at[longint];

  function automatic bit [11:0] random_key();
    case (rng.below(
        4
    ))
      0: return rng.below(4);
      1: return 12'hFFF - rng.below(3);
      default: return rng.next();
    endcase
  endfunction

  function automatic bit [7:0] random_chip();
    case (rng.below(
        4
    ))
      0: return 0;
      1: return 1;
      2: return 8'hFF;
      default: return rng.next();
    endcase
  endfunction

  // side object word in the layout of the specification
  function automatic bit [63:0] make_object(bit [7:0] chip, bit [11:0] key, bit key_tau, int group);
    bit [63:0] w = '0;
    w[0] = 1'b1;
    w[4:1] = 2 * (group % 8) + rng.below(2);
    w[7:5] = 2 * (group / 8) + rng.below(2);
    w[23:8] = rng.next() | 1;
    w[35:24] = key_tau ? 12'(rng.next()) : key;
    w[47:36] = key_tau ? key : 12'(rng.next());
    w[55:48] = chip;
    w[56] = key_tau;
    w[62] = rng.chance(10);
    w[63] = rng.chance(10);
    return w;
  endfunction

  function automatic bit [63:0] random_object(bit [7:0] chip);
    return make_object(chip, random_key(), rng.chance(50), rng.below(32));
  endfunction

  // a word without its valid bit, zero or not
  function automatic bit [63:0] hole();
    bit [63:0] w = rng.chance(50) ? 64'h0 : rng.next();
    w[0] = 1'b0;
    return w;
  endfunction

  // own list as the object selector gives it: distinct groups, larger key first
  function automatic void own_list(release_t r, int count, bit [7:0] chip);
    bit taken[32];
    r.own = '{default: '0};
    for (int i = 0; i < count; i++) begin
      int g;
      do g = rng.below(32); while (taken[g]);
      taken[g] = 1'b1;
      r.own[i] = make_object(chip, random_key(), rng.chance(50), g);
    end
    for (int i = 1; i < count; i++) begin
      for (int j = i; j > 0; j--) begin
        if (!goes_first(r.own[j], 0, 1, r.own[j-1], 0, 0)) break;
        begin
          bit [63:0] w = r.own[j];
          r.own[j]   = r.own[j-1];
          r.own[j-1] = w;
        end
      end
    end
  endfunction

  // received list: sorted or not, with holes and duplicates
  function automatic void lane_list(release_t r, int k, int count);
    bit [63:0] objects[$];
    bit [7:0] chip = random_chip();
    int place[OBJECTS];
    bit sorted = rng.chance(50);
    bit spread = rng.chance(50);

    for (int i = 0; i < count; i++) begin
      if (rng.chance(30)) chip = random_chip();
      objects.push_back(random_object(chip));
    end
    if (count > 1 && rng.chance(15)) objects[rng.below(count)] = objects[rng.below(count)];
    if (count > 0 && rng.chance(10)) begin
      int i = rng.below(OBJECTS);
      if (r.own[i][0]) objects[rng.below(count)] = r.own[i];
    end
    if (sorted) begin
      for (int i = 1; i < count; i++) begin
        for (int j = i; j > 0; j--) begin
          if (!goes_first(objects[j], 0, 1, objects[j-1], 0, 0)) break;
          begin
            bit [63:0] w = objects[j];
            objects[j]   = objects[j-1];
            objects[j-1] = w;
          end
        end
      end
    end

    // positions: the first count words, or spread with holes between
    for (int i = 0; i < OBJECTS; i++) place[i] = i;
    if (spread) begin
      for (int i = OBJECTS - 1; i > 0; i--) begin
        int j = rng.below(i + 1);
        int t = place[i];
        place[i] = place[j];
        place[j] = t;
      end
      for (int i = 1; i < count; i++) begin
        for (int j = i; j > 0 && place[j] < place[j-1]; j--) begin
          int t = place[j];
          place[j]   = place[j-1];
          place[j-1] = t;
        end
      end
    end
    for (int i = 1; i <= OBJECTS; i++) r.lane[k][i] = hole();
    for (int i = 0; i < count; i++) r.lane[k][1+place[i]] = objects[i];
  endfunction

  function automatic void lane_header(release_t r, int k);
    r.lane[k][0] = rng.next();
    r.lane[k][0][12] = rng.chance(10);
    r.lane[k][0][13] = rng.chance(10);
    if (rng.chance(20)) for (int s = 0; s < 16; s++) r.lane[k][0][16+3*s+:3] = 5 + rng.below(3);
    r.lane[k][WORDS-1] = rng.next();
  endfunction

  // equal keys, chip ids and groups on every list, told apart by the other fields
  function automatic void equal_lists(release_t r);
    bit [11:0] key = random_key();
    bit [7:0] chip = random_chip();
    int group = rng.below(32);
    bit full = rng.chance(25);
    r.enable = 2'b11;
    r.used = 2'b11;
    r.own = '{default: '0};
    for (int i = 0; i < OBJECTS; i++) begin
      r.own[i] = make_object(chip, key, rng.chance(50), group);
    end
    if (!full && rng.chance(50))
      for (int i = 1 + rng.below(OBJECTS); i < OBJECTS; i++) r.own[i] = '0;
    for (int k = 0; k < 2; k++) begin
      for (int i = 1; i <= OBJECTS; i++) begin
        r.lane[k][i] = full || rng.chance(75) ? make_object(chip, key, rng.chance(50), group) :
            hole();
      end
    end
  endfunction

  function automatic release_t new_release(int number, int kind);
    release_t r = new;
    bit [7:0] chip = random_chip();
    r.number = number;
    r.kind = kind;
    r.bunch = rng.below(3564);
    r.seq = rng.next();
    r.token = rng.chance(10);
    r.delay_change = rng.chance(50);
    for (int s = 0; s < 16; s++)
    r.own_mults[3*s+:3] = rng.chance(20) ? 5 + rng.below(3) : rng.below(8);
    r.enable = rng.chance(80) ? rng.next() : 2'b11;
    r.used   = r.enable & (rng.chance(75) ? 2'b11 : 2'(rng.next()));
    own_list(r, rng.below(OBJECTS + 1), chip);
    r.own_overflow   = r.own[OBJECTS-1][0] && rng.chance(30);
    r.own_tree_error = rng.chance(10);
    for (int k = 0; k < 2; k++) begin
      lane_header(r, k);
      lane_list(r, k, rng.below(OBJECTS + 1));
      // a disabled input gives zero words
      if (!r.enable[k] && rng.chance(50)) r.lane[k] = '{default: '0};
    end

    case (kind)
      TIES: equal_lists(r);
      UNUSED: begin
        r.used = 2'b00;
        if (rng.chance(30)) r.enable = 2'b00;
      end
      OVERFLOW_OWN, OVERFLOW_A, OVERFLOW_B, TREE_OWN, TREE_ZEROED_A, TREE_ZEROED_B, TREE_A, TREE_B:
      begin
        // no other source of the flag, at most eight objects
        own_list(r, rng.below(5), chip);
        r.own_overflow = 1'b0;
        r.own_tree_error = 1'b0;
        r.enable = 2'b11;
        r.used = 2'b11;
        for (int k = 0; k < 2; k++) begin
          lane_list(r, k, rng.below(3));
          r.lane[k][0][12] = 1'b0;
          r.lane[k][0][13] = 1'b0;
        end
        case (kind)
          OVERFLOW_OWN: begin
            own_list(r, OBJECTS, chip);
            r.own_overflow = 1'b1;
            r.used = 2'b00;
          end
          OVERFLOW_A: r.lane[0][0][12] = 1'b1;
          OVERFLOW_B: r.lane[1][0][12] = 1'b1;
          TREE_OWN: r.own_tree_error = 1'b1;
          TREE_ZEROED_A: r.used[0] = 1'b0;
          TREE_ZEROED_B: r.used[1] = 1'b0;
          TREE_A: r.lane[0][0][13] = 1'b1;
          TREE_B: r.lane[1][0][13] = 1'b1;
          default: ;
        endcase
        // unused lists keep their flags, which must not show
        for (int k = 0; k < 2; k++) if (!r.used[k]) r.lane[k][0][13:12] = 2'b11;
      end
      OVERFLOW_MERGE: begin
        r.own_overflow = 1'b0;
        r.used = r.enable;
        for (int k = 0; k < 2; k++) r.lane[k][0][12] = 1'b0;
        own_list(r, 4 + rng.below(5), chip);
        r.enable[0] = 1'b1;
        r.used[0]   = 1'b1;
        lane_list(r, 0, 5 + rng.below(4));
      end
      SATURATE: begin
        r.enable = 2'b11;
        r.used   = 2'b11;
        for (int s = 0; s < 16; s++) begin
          r.own_mults[3*s+:3] = 7 - rng.below(3);
          r.lane[0][0][16+3*s+:3] = 7 - rng.below(3);
          r.lane[1][0][16+3*s+:3] = rng.below(8);
        end
      end
      default: ;
    endcase
    predict(r);
    return r;
  endfunction

  // lane word index of a release, or random data between releases
  task automatic drive(release_t r, int index, bit valid);
    s_valid <= valid;
    s_index <= valid ? index : 4'(rng.next());
    if (!valid) begin
      s_data            <= {rng.next(), rng.next()};
      s_used            <= rng.next();
      s_list_objects    <= {8{rng.next()}};
      s_list_mults      <= rng.next();
      s_list_overflow   <= rng.next();
      s_list_tree_error <= rng.next();
      s_list_enable     <= rng.next();
      s_bunch           <= rng.next();
      s_seq             <= rng.next();
      s_token           <= rng.next();
      s_delay_change    <= rng.next();
      return;
    end
    s_data <= {r.lane[1][index], r.lane[0][index]};
    // lane usage is known only with word 9
    s_used <= index == WORDS - 1 ? r.used : 2'(rng.next());
    for (int i = 0; i < OBJECTS; i++) s_list_objects[64*i+:64] <= r.own[i];
    s_list_mults      <= r.own_mults;
    s_list_overflow   <= r.own_overflow;
    s_list_tree_error <= r.own_tree_error;
    s_list_enable     <= r.enable;
    s_bunch           <= r.bunch;
    s_seq             <= r.seq;
    s_token           <= r.token;
    s_delay_change    <= r.delay_change;
  endtask

  task automatic check_cycle();
    slot_t slot;
    bit [63:0] expected;
    bit done;
    if (!due.exists(cycle)) begin
      if (m_side_valid !== 1'b0 || m_side_sof !== 1'b0 || m_side_data !== '0 ||
          side_commit_done !== 1'b0) begin
        $error("cycle %0d: expected idle port, seen valid %b sof %b data %h commit done %b", cycle,
               m_side_valid, m_side_sof, m_side_data, side_commit_done);
        errors++;
      end
      return;
    end
    slot = due[cycle];
    due.delete(cycle);
    expected = slot.release_item.words[slot.word];
    done = slot.word == WORDS - 1 && slot.release_item.token && slot.release_item.delay_change;
    words_checked++;
    if (m_side_valid !== 1'b1 || m_side_sof !== (slot.word == 0) || m_side_data !== expected ||
        m_side_seq !== slot.release_item.seq || side_commit_done !== done) begin
      $error("release %0d (kind %0d) word %0d: expected sof %0b data %h seq %0d done %0b",
             slot.release_item.number, slot.release_item.kind, slot.word, slot.word == 0, expected,
             slot.release_item.seq, done);
      $display("  seen valid %b sof %b data %h seq %0d done %b", m_side_valid, m_side_sof,
               m_side_data, m_side_seq, side_commit_done);
      errors++;
    end
    if (side_commit_done === 1'b1) done_seen++;
    if (slot.word == WORDS - 1) frames_checked++;
  endtask

  // scenario counts from the model's outcome
  task automatic count(release_t r);
    int overflow_count = 0;
    int tree_count = 0;
    kind_count[r.kind]++;
    foreach (r.overflow_sources[i]) overflow_count += r.overflow_sources[i];
    foreach (r.tree_sources[i]) tree_count += r.tree_sources[i];
    foreach (r.overflow_sources[i])
      if (r.overflow_sources[i] && overflow_count == 1) overflow_only[i]++;
    foreach (r.tree_sources[i]) if (r.tree_sources[i] && tree_count == 1) tree_only[i]++;
    if (r.saturated) saturated_frames++;
    if (r.used == 0) all_unused++;
    if (r.enable == 0) disabled_both++;
    if (r.merged >= OBJECTS) merged_full++;
    if (r.token && r.delay_change) done_expected++;
    if (r.token && !r.delay_change) token_without_change++;
    if (r.kind == TIES && r.merged == 3 * OBJECTS) full_equal++;
    for (int k = 0; k < 2; k++) begin
      bit seen_hole = 1'b0;
      bit holes = 1'b0;
      bit unsorted = 1'b0;
      bit duplicate = 1'b0;
      int last = -1;
      if (!r.used[k]) begin
        for (int i = 1; i <= OBJECTS; i++) if (r.lane[k][i][0]) ignored_words++;
        continue;
      end
      for (int i = 1; i <= OBJECTS; i++) begin
        if (!r.lane[k][i][0]) begin
          seen_hole = 1'b1;
          continue;
        end
        if (seen_hole) holes = 1'b1;
        if (last > 0 && goes_first(r.lane[k][i], 0, 1, r.lane[k][last], 0, 0)) unsorted = 1'b1;
        for (int j = 1; j < i; j++) if (r.lane[k][j] == r.lane[k][i]) duplicate = 1'b1;
        last = i;
      end
      hole_lists += holes;
      unsorted_lists += unsorted;
      duplicate_lists += duplicate;
    end
  endtask

  task automatic require(bit condition, string what);
    if (!condition) begin
      $error("scenario not reached in this run: %s", what);
      errors++;
    end
  endtask

  initial begin
    longint reset_until;
    longint next_release;
    longint last_release;
    longint end_cycle;
    int number;
    release_t r;
    release_t idle;
    bit [63:0] check_words[WORDS];

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("releases=%d", releases));
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("max_gap=%d", max_gap));
    rng = new(seed);
    idle = new;

    // check frame of the interface specification against the crc model
    check_words = '{default: '0};
    check_words[0] = 64'h123;
    for (int k = 0; k < 48; k++) check_words[1+k/6][10*(k%6)+:10] = (7 * k) % 1024;
    if (frame_crc(check_words) !== CHECK_CRC) begin
      $error("crc model gives %h for the check frame, the specification %h", frame_crc(check_words
             ), CHECK_CRC);
      errors++;
    end

    drive(idle, 0, 1'b0);
    reset_until = 2 + rng.below(4);
    next_release = reset_until + 1 + rng.below(3);
    last_release = -100;
    number = 0;
    end_cycle = -1;

    while (end_cycle < 0 || cycle < end_cycle) begin
      @(negedge clk);
      check_cycle();
      rst_n <= cycle > reset_until;

      // a release S drives its lane words from S + 2 and expects word 0 in S + 16
      if (number < releases && cycle == next_release) begin
        int kind;
        case (mode)
          1: kind = TIES;
          2: kind = 2 + rng.below(KINDS - 2);
          default: kind = rng.chance(40) ? RANDOM : rng.below(KINDS);
        endcase
        r = new_release(number, kind);
        count(r);
        for (int w = 0; w < WORDS; w++) begin
          drive_at[cycle+2+w] = '{release_item: r, word: w};
          due[cycle+WORD0_CYCLE+w] = '{release_item: r, word: w};
        end
        if (cycle - last_release == WORDS) back_to_back++;
        last_release = cycle;
        number++;
        next_release = cycle + WORDS + (rng.chance(50) ? 0 : rng.below(max_gap + 1));
        if (number == releases) end_cycle = cycle + WORD0_CYCLE + WORDS + 4;
      end

      if (drive_at.exists(cycle)) begin
        drive(drive_at[cycle].release_item, drive_at[cycle].word, 1'b1);
        drive_at.delete(cycle);
      end else begin
        drive(idle, 0, 1'b0);
      end
    end

    $display("releases %0d: frames checked %0d, words %0d, back to back %0d", releases,
             frames_checked, words_checked, back_to_back);
    $display("releases of each kind: %p", kind_count);
    $display("overflow from one source alone (own, A, B, merge): %p", overflow_only);
    $display("tree error from one source alone (own, zeroed A, zeroed B, A, B): %p", tree_only);
    $display("saturated %0d, all unused %0d, both disabled %0d", saturated_frames, all_unused,
             disabled_both);
    $display("eight or more merged %0d, all 24 equal %0d", merged_full, full_equal);
    $display("used lists unsorted %0d, with holes %0d, with duplicates %0d, ignored words %0d",
             unsorted_lists, hole_lists, duplicate_lists, ignored_words);
    $display("commit done %0d of %0d, token without delay change %0d", done_seen, done_expected,
             token_without_change);

    require(frames_checked == releases, "every release sends its frame");
    require(due.size() == 0, "every expected word seen");
    require(done_seen == done_expected, "side_commit_done on every token frame with a change");
    require(back_to_back > 0, "frames back to back");
    if (mode == 1) begin
      require(full_equal > 0, "24 equal candidates");
    end else begin
      require(done_expected > 0 && token_without_change > 0,
              "token frames with and without change");
      for (int i = 0; i < 4; i++)
      require(overflow_only[i] > 0, $sformatf("overflow source %0d alone", i));
      for (int i = 0; i < 5; i++)
      require(tree_only[i] > 0, $sformatf("tree error source %0d alone", i));
      require(saturated_frames > 0, "saturated multiplicity");
      require(all_unused > 0 && disabled_both > 0, "no input used, both disabled");
      require(ignored_words > 0, "valid words of unused lists");
      require(merged_full > 0, "eight or more objects merged");
    end
    if (mode == 0) begin
      require(kind_count[TIES] > 0, "equal keys on all inputs");
      require(unsorted_lists > 0 && hole_lists > 0 && duplicate_lists > 0,
              "unsorted lists, holes and duplicates");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "watchdog: cycle limit reached in cycle %0d", cycle);
  end

endmodule
