`include "bcp_defines.vh"

module tb;

  localparam int WORDS = `BCP_WORDS_PER_XING;
  localparam int OBJECTS = `BCP_NUM_OBJECTS;
  localparam int JETS = `BCP_JETS_W / `BCP_JET_W;
  localparam int CHECK_BUNCH = 'h123;
  localparam bit [31:0] CHECK_CRC = 32'hAF4881B8;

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

  // byte-wise reflected crc-32 over the little-endian bytes of the words
  class crc_model_t;
    bit [31:0] table_entries[256];

    function new();
      for (int b = 0; b < 256; b++) begin
        bit [31:0] value = b;
        repeat (8) value = value[0] ? (value >> 1) ^ 32'hEDB88320 : value >> 1;
        table_entries[b] = value;
      end
    endfunction

    function bit [31:0] frame_crc(bit [63:0] words[WORDS]);
      bit [31:0] crc = 32'hFFFFFFFF;
      for (int w = 0; w < WORDS - 1; w++) begin
        for (int b = 0; b < 8; b++) begin
          bit [7:0] data = words[w][8*b+:8];
          crc = (crc >> 8) ^ table_entries[(crc^data)&8'hFF];
        end
      end
      return ~crc;
    endfunction
  endclass

  class frame_t;
    int number;
    bit [`BCP_OBJECTS_W-1:0] objects;
    bit [`BCP_MULTS_W-1:0] mults;
    bit overflow;
    bit [`BCP_BUNCH_W-1:0] bunch;
    bit [`BCP_SEQ_W-1:0] seq;
    bit token;
    // tower links in bits 11:0, strip links in bits 21:12
    bit [`BCP_ZEROED_ALL_W-1:0] zeroed;
    bit [63:0] words[WORDS];
    bit check_frame;
    bit [`BCP_JETS_W-1:0] jets;
    bit [`BCP_JET_MULTS_W-1:0] jet_mults;
    bit jet_overflow;
    bit [17:0] et;
    bit signed [19:0] ex;
    bit signed [19:0] ey;
    bit energy_sat;
    bit [63:0] jet_words[WORDS];
  endclass

  // expected frame, from the result frame layout of the interface specification
  function automatic void predict(frame_t f, crc_model_t crc);
    f.words[0] = '0;
    f.words[0][11:0] = f.bunch;
    f.words[0][59:12] = f.mults;
    for (int k = 0; k < OBJECTS; k++) f.words[1+k] = f.objects[64*k+:64];
    f.words[WORDS-1] = '0;
    f.words[WORDS-1][31:0] = crc.frame_crc(f.words);
    f.words[WORDS-1][32] = f.overflow;
    f.words[WORDS-1][44:33] = f.zeroed[11:0];
    f.words[WORDS-1][54:45] = f.zeroed[21:12];

    // jet frame layout of the interface specification
    f.jet_words = '{default: '0};
    f.jet_words[0][11:0] = f.bunch;
    f.jet_words[0][35:12] = f.jet_mults;
    f.jet_words[0][36] = f.jet_overflow;
    f.jet_words[0][48:37] = f.zeroed[11:0];
    f.jet_words[0][63:56] = 8'h1E;
    f.jet_words[1][17:0] = f.et;
    f.jet_words[1][37:18] = f.ex;
    f.jet_words[1][57:38] = f.ey;
    f.jet_words[1][58] = f.energy_sat;
    for (int i = 0; i < JETS; i++) f.jet_words[2+i/2][32*(i%2)+:32] = f.jets[32*i+:32];
    f.jet_words[WORDS-1][31:0] = crc.frame_crc(f.jet_words);
  endfunction

  // device under test
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        s_valid;
  logic [  `BCP_OBJECTS_W-1:0] s_objects;
  logic [    `BCP_MULTS_W-1:0] s_mults;
  logic                        s_overflow;
  logic [    `BCP_BUNCH_W-1:0] s_bunch;
  logic [      `BCP_SEQ_W-1:0] s_seq;
  logic                        s_token;
  logic [`BCP_ZEROED_ALL_W-1:0] s_zeroed;
  logic [     `BCP_WORD_W-1:0] m_result_data;
  logic                        m_result_valid;
  logic                        m_result_sof;
  logic [      `BCP_SEQ_W-1:0] m_result_seq;
  logic                        commit_done;
  logic                        s_jet_valid;
  logic [     `BCP_JETS_W-1:0] s_jets;
  logic [`BCP_JET_MULTS_W-1:0] s_jet_mults;
  logic                        s_jet_overflow;
  logic                        s_energy_valid;
  logic [`BCP_ENERGY_ET_W-1:0] s_energy_et;
  logic [`BCP_ENERGY_XY_W-1:0] s_energy_ex;
  logic [`BCP_ENERGY_XY_W-1:0] s_energy_ey;
  logic                        s_energy_sat;
  logic [     `BCP_WORD_W-1:0] m_jet_data;
  logic                        m_jet_valid;
  logic                        m_jet_sof;

  bcp_out_format dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_objects     (s_objects),
      .s_mults       (s_mults),
      .s_overflow    (s_overflow),
      .s_bunch       (s_bunch),
      .s_seq         (s_seq),
      .s_token       (s_token),
      .s_zeroed      (s_zeroed),
      .s_jet_valid   (s_jet_valid),
      .s_jets        (s_jets),
      .s_jet_mults   (s_jet_mults),
      .s_jet_overflow(s_jet_overflow),
      .s_energy_valid(s_energy_valid),
      .s_energy_et   (s_energy_et),
      .s_energy_ex   (s_energy_ex),
      .s_energy_ey   (s_energy_ey),
      .s_energy_sat  (s_energy_sat),
      .m_result_data (m_result_data),
      .m_result_valid(m_result_valid),
      .m_result_sof  (m_result_sof),
      .m_result_seq  (m_result_seq),
      .commit_done   (commit_done),
      .m_jet_data    (m_jet_data),
      .m_jet_valid   (m_jet_valid),
      .m_jet_sof     (m_jet_sof)
  );

  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  typedef struct {
    frame_t frame;
    int word;
  } slot_t;

  int unsigned seed = 1;
  int frames = 2000;
  int reset_percent = 0;
  int max_gap = 30;
  int errors = 0;
  int words_checked = 0;
  int frames_checked = 0;
  int frames_cut = 0;
  int tokens_done = 0;
  int tokens_expected = 0;
  int back_to_back = 0;
  int ignored_in_reset = 0;
  int check_frames = 0;
  int full_jet_frames = 0;
  int negative_energy_frames = 0;
  int energy_sat_frames = 0;
  int strip_zeroed_frames = 0;
  int strip_only_frames = 0;
  int all_zeroed_frames = 0;

  rng_t rng;
  crc_model_t crc;
  slot_t due[longint];

  // check frame of the interface specification
  function automatic frame_t check_frame(int number);
    frame_t f = new;
    bit [63:0] listed[OBJECTS] = '{
        64'h008c1c0540e01c00,
        64'h0134460fc380c42a,
        64'h01dc701a46216c54,
        64'h02849a24c8c2147e,
        64'h032cc42f4b62bca8,
        64'h03d4ee39ce0364d2,
        64'h047d184450a40cfc,
        64'h0525424ed344b526
    };
    f.number  = number;
    f.objects = '0;
    for (int k = 0; k < 48; k++) f.objects[64*(k/6)+10*(k%6)+:10] = (7 * k) % 1024;
    for (int k = 0; k < OBJECTS; k++) begin
      if (f.objects[64*k+:64] !== listed[k]) begin
        $error("check frame word %0d: towers give %h, the specification lists %h", k + 1,
               f.objects[64*k+:64], listed[k]);
        errors++;
      end
    end
    f.mults = '0;
    f.bunch = CHECK_BUNCH;
    f.overflow = 1'b0;
    f.zeroed = '0;
    f.seq = rng.next();
    f.token = 1'b0;
    f.check_frame = 1'b1;
    random_jets(f);
    predict(f, crc);
    if (f.words[WORDS-1] !== {32'h0, CHECK_CRC}) begin
      $error("crc model gives %h for the check frame, the specification %h", f.words[WORDS-1],
             CHECK_CRC);
      errors++;
    end
    return f;
  endfunction

  // a used jet has at least one hit bit, unused jets are zero
  function automatic void random_jets(frame_t f);
    int used = rng.below(JETS + 1);
    f.jets = '0;
    for (int i = 0; i < used; i++) begin
      f.jets[32*i+:32] = rng.chance(5) ? '1 : rng.next();
      if (f.jets[32*i+22+:8] == 0) f.jets[32*i+22+rng.below(8)] = 1'b1;
    end
    for (int j = 0; j < 8; j++) f.jet_mults[3*j+:3] = rng.below(8);
    f.jet_overflow = used == JETS && rng.chance(50);
    f.et = rng.chance(5) ? '1 : rng.next();
    f.ex = rng.chance(5) ? 20'h80000 : rng.next();
    f.ey = rng.chance(5) ? 20'h7FFFF : rng.next();
    f.energy_sat = rng.chance(10);
  endfunction

  function automatic frame_t random_frame(int number);
    frame_t f = new;
    int used = rng.below(OBJECTS + 1);
    f.number  = number;
    f.objects = '0;
    for (int k = 0; k < used; k++) f.objects[64*k+:64] = rng.chance(5) ? '1 : rng.next();
    for (int k = 0; k < 16; k++) f.mults[3*k+:3] = rng.below(8);
    f.overflow = used == OBJECTS && rng.chance(50);
    f.bunch = rng.chance(5) ? 3563 : rng.below(3564);
    f.seq = rng.next();
    f.token = rng.chance(10);
    f.zeroed = rng.chance(20) ? rng.next() : 0;
    // strip links alone, so that a strip bit in the jet frame shows, and every link
    if (rng.chance(5)) f.zeroed = {10'(rng.next() | 1), 12'h000};
    else if (rng.chance(2)) f.zeroed = '1;
    f.check_frame = 1'b0;
    random_jets(f);
    predict(f, crc);
    return f;
  endfunction

  task automatic drive(frame_t f, bit valid);
    s_valid        <= valid;
    s_objects      <= f.objects;
    s_mults        <= f.mults;
    s_overflow     <= f.overflow;
    s_bunch        <= f.bunch;
    s_seq          <= f.seq;
    s_token        <= f.token;
    s_zeroed       <= f.zeroed;

    s_jet_valid    <= valid;
    s_jets         <= f.jets;
    s_jet_mults    <= f.jet_mults;
    s_jet_overflow <= f.jet_overflow;
    s_energy_valid <= valid;
    s_energy_et    <= f.et;
    s_energy_ex    <= f.ex;
    s_energy_ey    <= f.ey;
    s_energy_sat   <= f.energy_sat;
  endtask

  task automatic check_cycle();
    slot_t slot;
    bit [63:0] expected;
    if (!due.exists(cycle)) begin
      if (m_result_valid !== 1'b0 || m_result_sof !== 1'b0 || commit_done !== 1'b0) begin
        $error("cycle %0d: expected idle port, seen valid %b sof %b commit_done %b", cycle,
               m_result_valid, m_result_sof, commit_done);
        errors++;
      end
      if (m_jet_valid !== 1'b0 || m_jet_sof !== 1'b0 || m_jet_data !== '0) begin
        $error("cycle %0d: expected idle jet port, seen valid %b sof %b data %h", cycle,
               m_jet_valid, m_jet_sof, m_jet_data);
        errors++;
      end
      return;
    end
    slot = due[cycle];
    expected = slot.frame.words[slot.word];
    words_checked++;
    if (m_result_valid !== 1'b1 || m_result_sof !== (slot.word == 0) ||
        m_result_data !== expected || m_result_seq !== slot.frame.seq ||
        commit_done !== (slot.frame.token && slot.word == WORDS - 1)) begin
      $error({"frame %0d word %0d (bunch %0d, token %0b): expected valid 1 sof %0b data %h ",
              "seq %0d commit_done %0b, seen valid %b sof %b data %h seq %0d commit_done %b"},
               slot.frame.number, slot.word, slot.frame.bunch, slot.frame.token, slot.word == 0,
               expected, slot.frame.seq, slot.frame.token && slot.word == WORDS - 1,
               m_result_valid, m_result_sof, m_result_data, m_result_seq, commit_done);
      errors++;
    end
    // the zeroed-link fields alone, from the bit layout of the specification
    if (slot.word == WORDS - 1 && m_result_valid === 1'b1 &&
        (m_result_data[44:33] !== slot.frame.zeroed[11:0] ||
         m_result_data[54:45] !== slot.frame.zeroed[21:12] || m_result_data[63:55] !== '0)) begin
      $error("frame %0d word 9: zeroed links %h, seen tower field %h strip field %h bits 63:55 %h",
             slot.frame.number, slot.frame.zeroed, m_result_data[44:33], m_result_data[54:45],
             m_result_data[63:55]);
      errors++;
    end
    if (slot.word == 0 && m_jet_valid === 1'b1 &&
        (m_jet_data[48:37] !== slot.frame.zeroed[11:0] || m_jet_data[55:49] !== '0)) begin
      $error("frame %0d jet word 0: zeroed links %h, seen tower field %h bits 55:49 %h",
             slot.frame.number, slot.frame.zeroed, m_jet_data[48:37], m_jet_data[55:49]);
      errors++;
    end
    expected = slot.frame.jet_words[slot.word];
    if (m_jet_valid !== 1'b1 || m_jet_sof !== (slot.word == 0) || m_jet_data !== expected) begin
      $error({"frame %0d jet word %0d (bunch %0d): expected valid 1 sof %0b data %h, ",
              "seen valid %b sof %b data %h"}, slot.frame.number, slot.word, slot.frame.bunch,
               slot.word == 0, expected, m_jet_valid, m_jet_sof, m_jet_data);
      errors++;
    end
    if (slot.word == WORDS - 1) begin
      frames_checked++;
      if (slot.frame.jets[32*(JETS-1)+:32] != 0) full_jet_frames++;
      if (slot.frame.ex < 0 || slot.frame.ey < 0) negative_energy_frames++;
      if (slot.frame.energy_sat) energy_sat_frames++;
      if (slot.frame.token) tokens_expected++;
      if (slot.frame.check_frame) check_frames++;
      if (slot.frame.zeroed[21:12] != 0) strip_zeroed_frames++;
      if (slot.frame.zeroed[21:12] != 0 && slot.frame.zeroed[11:0] == 0) strip_only_frames++;
      if (&slot.frame.zeroed) all_zeroed_frames++;
    end
    if (commit_done === 1'b1) tokens_done++;
  endtask

  task automatic require(bit condition, string what);
    if (!condition) begin
      $error("scenario not reached in this run: %s", what);
      errors++;
    end
  endtask

  initial begin
    longint reset_until;
    longint next_start;
    longint last_start;
    longint end_cycle;
    longint reset_at;
    int number;
    frame_t f;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("reset_percent=%d", reset_percent));
    void'($value$plusargs("max_gap=%d", max_gap));
    rng = new(seed);
    crc = new;

    s_valid = 1'b0;
    reset_until = 2 + rng.below(4);
    next_start = reset_until + 1;
    last_start = -100;
    number = 0;
    end_cycle = -1;
    reset_at = -1;

    while (end_cycle < 0 || cycle < end_cycle) begin
      @(negedge clk);
      check_cycle();

      // a reset in mid-frame takes the port idle from the next cycle
      if (cycle == reset_at) reset_until = cycle + rng.below(3);
      rst_n <= cycle > reset_until;
      if (cycle <= reset_until) begin
        foreach (due[t])
        if (t > cycle) begin
          if (due[t].word == WORDS - 1) frames_cut++;
          due.delete(t);
        end
        next_start = reset_until + 1 + (rng.chance(50) ? 0 : rng.below(4));
        f = random_frame(-1);
        drive(f, rng.chance(30));
        if (s_valid) ignored_in_reset++;
        continue;
      end

      if (number < frames && cycle >= next_start) begin
        f = (number % 200 == 0) ? check_frame(number) : random_frame(number);
        drive(f, 1'b1);
        for (int w = 0; w < WORDS; w++) due[cycle+1+w] = '{frame: f, word: w};
        if (cycle - last_start == WORDS) back_to_back++;
        last_start = cycle;
        number++;
        if (reset_percent > 0 && rng.chance(reset_percent)) reset_at = cycle + 1 + rng.below(12);
        next_start = cycle + WORDS + (rng.chance(50) ? 0 : rng.below(max_gap + 1));
        if (number == frames) end_cycle = cycle + WORDS + 4;
      end else begin
        f = random_frame(-1);
        drive(f, 1'b0);
      end
    end

    $display("frames %0d: checked %0d (%0d check frames), cut by reset %0d, back to back %0d",
             frames, frames_checked, check_frames, frames_cut, back_to_back);
    $display("jet frames with eight jets %0d, negative Ex or Ey %0d, energy saturation %0d",
             full_jet_frames, negative_energy_frames, energy_sat_frames);
    $display("zeroed strip links %0d, strip links alone %0d, every link %0d",
             strip_zeroed_frames, strip_only_frames, all_zeroed_frames);
    $display("words checked %0d, commit_done %0d of %0d token frames, inputs during reset %0d",
             words_checked, tokens_done, tokens_expected, ignored_in_reset);
    require(frames_checked + frames_cut == frames, "every frame checked or cut by reset");
    require(check_frames > 0, "check frame");
    require(tokens_expected > 0 && tokens_done == tokens_expected, "commit_done on token frames");
    require(back_to_back > 0, "back-to-back frames");
    require(full_jet_frames > 0, "jet frame with eight jets");
    require(negative_energy_frames > 0, "negative Ex or Ey");
    require(energy_sat_frames > 0, "energy saturation flag");
    require(strip_zeroed_frames > 0, "zeroed strip links");
    require(strip_only_frames > 0, "zeroed strip links with no tower link zeroed");
    require(all_zeroed_frames > 0, "every link zeroed");
    if (reset_percent > 0) require(frames_cut > 0, "reset in mid-frame");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $fatal(1, "watchdog: cycle limit reached in cycle %0d", cycle);
  end

endmodule
