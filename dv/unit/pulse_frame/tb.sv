`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

module tb;

  localparam int WORDS = `BCP_WORDS_PER_XING;
  localparam int GROUPS = `BCP_PULSE_SAMPLE_WORDS;
  localparam int LANES = `BCP_PULSE_LANES;
  localparam int CHECK_BUNCH = 'h123;
  localparam bit [31:0] CHECK_CRC = 32'hAF4881B8;
  localparam bit [31:0] CHECK_MARKED_CRC = 32'h50B77E47;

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

  // byte-wise reflected crc-32 over the little-endian bytes of words 0 to 8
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
    bit [11:0] bunch;
    bit marked;
    bit check_frame;
    bit [9:0] towers[GROUPS*LANES];
    bit [63:0] words[WORDS];
  endclass

  // expected frame, from the output frame layout of the interface specification
  function automatic void predict(frame_t f, crc_model_t crc);
    f.words = '{default: '0};
    f.words[0][11:0] = f.bunch;
    for (int k = 0; k < GROUPS * LANES; k++) begin
      f.words[1+k/LANES][10*(k%LANES)+:10] = f.marked ? 10'd0 : f.towers[k];
    end
    f.words[WORDS-1][31:0] = f.marked ? ~crc.frame_crc(f.words) : crc.frame_crc(f.words);
  endfunction

  // device under test
  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               s_tower_valid;
  logic [`BCP_PULSE_WORD_INDEX_W-1:0] s_tower_index;
  logic [     `BCP_PULSE_GROUP_W-1:0] s_tower_data;
  logic                               frame_start;
  logic [           `BCP_BUNCH_W-1:0] frame_bunch;
  logic                               frame_marked;
  logic [            `BCP_WORD_W-1:0] m_link_data;
  logic                               m_link_valid;
  logic                               m_link_sof;

  bcp_pulse_frame dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_tower_valid(s_tower_valid),
      .s_tower_index(s_tower_index),
      .s_tower_data (s_tower_data),
      .frame_start  (frame_start),
      .frame_bunch  (frame_bunch),
      .frame_marked (frame_marked),
      .m_link_data  (m_link_data),
      .m_link_valid (m_link_valid),
      .m_link_sof   (m_link_sof)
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
  int marked_percent = 25;
  int gap_percent = 20;
  int errors = 0;
  int words_checked = 0;
  int frames_checked = 0;
  int frames_cut = 0;
  int marked_frames = 0;
  int check_frames = 0;
  int marked_check_frames = 0;
  int back_to_back = 0;
  int marked_after_clean = 0;
  int clean_after_marked = 0;
  int last_bunch = 0;

  rng_t rng;
  crc_model_t crc;
  slot_t due[longint];

  // check frame of the interface specification
  function automatic frame_t check_frame(int number, bit marked);
    frame_t f = new;
    bit [63:0] listed[GROUPS] = '{
        64'h008c1c0540e01c00,
        64'h0134460fc380c42a,
        64'h01dc701a46216c54,
        64'h02849a24c8c2147e,
        64'h032cc42f4b62bca8,
        64'h03d4ee39ce0364d2,
        64'h047d184450a40cfc,
        64'h0525424ed344b526
    };
    f.number = number;
    f.bunch = CHECK_BUNCH;
    f.marked = 1'b0;
    f.check_frame = 1'b1;
    for (int k = 0; k < GROUPS * LANES; k++) f.towers[k] = (7 * k) % 1024;
    predict(f, crc);
    for (int w = 0; w < GROUPS; w++) begin
      if (f.words[1+w] !== listed[w]) begin
        $error("check frame word %0d: towers give %h, the specification lists %h", w + 1,
               f.words[1+w], listed[w]);
        errors++;
      end
    end
    if (f.words[WORDS-1] !== {32'h0, CHECK_CRC}) begin
      $error("crc model gives %h for the check frame, the specification %h", f.words[WORDS-1],
             CHECK_CRC);
      errors++;
    end
    // the specification's marked value is the complement over these words; on the port a
    // marked frame carries zero towers, so the check frame itself is sent with its own crc
    if (~crc.frame_crc(f.words) !== CHECK_MARKED_CRC) begin
      $error("complemented crc of the check frame is %h, the specification %h", ~crc.frame_crc(
             f.words), CHECK_MARKED_CRC);
      errors++;
    end
    f.marked = marked;
    predict(f, crc);
    return f;
  endfunction

  function automatic frame_t random_frame(int number);
    frame_t f = new;
    f.number = number;
    if (rng.chance(5)) f.bunch = 3563;
    else if (rng.chance(5)) f.bunch = 0;
    else f.bunch = (last_bunch + 1) % 3564;
    last_bunch = f.bunch;
    f.marked = rng.chance(marked_percent);
    f.check_frame = 1'b0;
    for (int k = 0; k < GROUPS * LANES; k++) begin
      if (rng.chance(3)) f.towers[k] = 10'd1023;
      else if (rng.chance(50)) f.towers[k] = 0;
      else f.towers[k] = rng.next();
    end
    predict(f, crc);
    return f;
  endfunction

  task automatic check_cycle();
    slot_t slot;
    bit [63:0] expected;
    if (!due.exists(cycle)) begin
      if (m_link_valid !== 1'b0 || m_link_sof !== 1'b0 || m_link_data !== '0) begin
        $error("cycle %0d: expected idle port, seen valid %b sof %b data %h", cycle, m_link_valid,
               m_link_sof, m_link_data);
        errors++;
      end
      return;
    end
    slot = due[cycle];
    due.delete(cycle);
    expected = slot.frame.words[slot.word];
    words_checked++;
    if (m_link_valid !== 1'b1 || m_link_sof !== (slot.word == 0) || m_link_data !== expected) begin
      $error(
          "frame %0d word %0d (bunch %0d, marked %0b): expected valid 1 sof %0b data %h, seen valid %b sof %b data %h",
          slot.frame.number, slot.word, slot.frame.bunch, slot.frame.marked, slot.word == 0,
          expected, m_link_valid, m_link_sof, m_link_data);
      errors++;
    end
    if (slot.word == WORDS - 1) begin
      frames_checked++;
      if (slot.frame.marked) marked_frames++;
      if (slot.frame.check_frame) check_frames++;
      if (slot.frame.check_frame && slot.frame.marked) marked_check_frames++;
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
    longint next_start;
    longint last_start;
    longint end_cycle;
    longint reset_at;
    int number;
    bit last_marked;
    frame_t f;
    frame_t current;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("reset_percent=%d", reset_percent));
    void'($value$plusargs("marked_percent=%d", marked_percent));
    void'($value$plusargs("gap_percent=%d", gap_percent));
    rng = new(seed);
    crc = new;

    frame_start = 1'b0;
    frame_marked = 1'b0;
    frame_bunch = '0;
    s_tower_valid = 1'b0;
    s_tower_index = '0;
    s_tower_data = '0;
    reset_until = 2 + rng.below(4);
    next_start = reset_until + 1 + rng.below(5);
    last_start = -100;
    number = 0;
    end_cycle = -1;
    reset_at = -1;
    last_marked = 1'b0;
    current = null;

    while (end_cycle < 0 || cycle < end_cycle) begin
      @(negedge clk);
      check_cycle();

      // frame_marked takes the new frame's flag in cycle 21, the cycle after frame_start
      if (cycle == last_start + 1 && current != null) frame_marked <= current.marked;

      // towers of the current frame in cycles 21 to 28; garbage outside, or in a marked frame
      s_tower_valid <= rng.chance(20);
      s_tower_index <= rng.next();
      s_tower_data  <= rng.next();
      if (current != null && cycle >= last_start + 1 && cycle <= last_start + GROUPS) begin
        int group;
        bit [59:0] data;
        group = int'(cycle - last_start - 1);
        for (int j = 0; j < LANES; j++) data[10*j+:10] = current.towers[LANES*group+j];
        if (!current.marked || rng.chance(70)) begin
          s_tower_valid <= 1'b1;
          s_tower_index <= group;
          s_tower_data  <= current.marked ? 60'(rng.next()) : data;
        end
      end

      // a reset in mid-frame takes the port idle from the cycle after the first reset cycle
      if (cycle == reset_at) reset_until = cycle + rng.below(3);
      rst_n <= cycle > reset_until;
      frame_start <= 1'b0;
      frame_bunch <= rng.next();
      if (cycle <= reset_until) begin
        foreach (due[t])
        if (t > cycle) begin
          if (due[t].word == WORDS - 1) frames_cut++;
          due.delete(t);
        end
        current = null;
        next_start = reset_until + 1 + rng.below(12);
        frame_start  <= rng.chance(30);
        frame_marked <= rng.next();
        continue;
      end

      if (number < frames && cycle >= next_start) begin
        if (number % 150 == 0) f = check_frame(number, (number / 150) % 2 == 1);
        else f = random_frame(number);
        frame_start <= 1'b1;
        frame_bunch <= f.bunch;
        for (int w = 0; w < WORDS; w++) due[cycle+2+w] = '{frame: f, word: w};
        if (cycle - last_start == WORDS) back_to_back++;
        if (current != null && cycle - last_start == WORDS && f.marked != current.marked) begin
          if (f.marked) marked_after_clean++;
          else clean_after_marked++;
        end
        last_start = cycle;
        current = f;
        number++;
        if (reset_percent > 0 && rng.chance(reset_percent)) reset_at = cycle + 1 + rng.below(14);
        // a dropped slot leaves a gap of one or more crossings
        next_start = cycle + WORDS;
        if (rng.chance(gap_percent)) next_start += 1 + rng.below(25);
        if (number == frames) end_cycle = cycle + WORDS + 6;
      end
    end

    $display("frames %0d: checked %0d (%0d marked), cut by reset %0d, words %0d", frames,
             frames_checked, marked_frames, frames_cut, words_checked);
    $display(
        "check frames %0d (%0d marked), back to back %0d, marked after clean %0d, clean after marked %0d",
        check_frames, marked_check_frames, back_to_back, marked_after_clean, clean_after_marked);
    require(frames_checked + frames_cut == frames, "every frame checked or cut by reset");
    require(check_frames - marked_check_frames > 0, "clean check frame");
    require(marked_check_frames > 0, "marked check frame");
    require(marked_frames > 0, "marked frame");
    require(back_to_back > 0, "frames ten cycles apart");
    require(marked_after_clean > 0 && clean_after_marked > 0,
            "back-to-back frames that change the marked flag");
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
