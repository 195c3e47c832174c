`timescale 1ns / 1ps
`include "bcp_defines.vh"

module tb;
  import rx_model_pkg::*;

  localparam int LINK = 5;
  localparam int WATCHDOG = 400000;

  typedef struct {
    bit        valid;
    bit        sof;
    bit [63:0] data;
  } beat_t;

  typedef struct {
    bit [11:0] tag;
    bit [11:0] header;
    bit        crc_ok;
    bit        bcn_ok;
  } seen_frame_t;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic [               63:0] s_link_data = '0;
  logic                       s_link_valid = 1'b0;
  logic                       s_link_sof = 1'b0;
  logic                       resync = 1'b0;
  logic                       m_valid;
  logic [               63:0] m_data;
  logic                       m_first;
  logic                       m_last;
  logic [               11:0] m_tag;
  logic                       m_crc_ok;
  logic                       m_bcn_ok;
  logic                       m_abort;
  logic                       locked;
  logic                       lock_lost;
  logic                       error;
  logic [`BCP_REG_ADDR_W-1:0] s_reg_addr = '0;
  logic [`BCP_REG_DATA_W-1:0] s_reg_wdata = '0;
  logic                       s_reg_write = 1'b0;
  logic                       s_reg_read = 1'b0;
  logic                       s_reg_sel = 1'b0;
  logic [`BCP_REG_DATA_W-1:0] m_reg_rdata;
  logic                       m_reg_ack;
  logic                       m_reg_err;

  always #1.25 clk = ~clk;

  bcp_link_rx #(
      .LINK(LINK)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_link_data (s_link_data),
      .s_link_valid(s_link_valid),
      .s_link_sof  (s_link_sof),
      .resync      (resync),
      .m_valid     (m_valid),
      .m_data      (m_data),
      .m_first     (m_first),
      .m_last      (m_last),
      .m_tag       (m_tag),
      .m_crc_ok    (m_crc_ok),
      .m_bcn_ok    (m_bcn_ok),
      .m_abort     (m_abort),
      .locked      (locked),
      .lock_lost   (lock_lost),
      .error       (error),
      .s_reg_addr  (s_reg_addr),
      .s_reg_wdata (s_reg_wdata),
      .s_reg_write (s_reg_write),
      .s_reg_read  (s_reg_read),
      .s_reg_sel   (s_reg_sel),
      .m_reg_rdata (m_reg_rdata),
      .m_reg_ack   (m_reg_ack),
      .m_reg_err   (m_reg_err)
  );

  // crc step on its own, for the check frame
  logic [31:0] crc_chain  [10];
  logic [63:0] check_words[10];
  genvar step;
  generate
    for (step = 0; step < 9; step++) begin : g_check_crc
      bcp_crc32_d64 u_step (
          .crc_in (crc_chain[step]),
          .data   (check_words[step]),
          .crc_out(crc_chain[step+1])
      );
    end
  endgenerate
  assign crc_chain[0] = 32'hffffffff;

  rng                 gen;
  rx_model            model;
  beat_t              beats               [$];
  bit                 resync_at           [int];
  seen_frame_t        seen                [$];
  int                 errors = 0;
  int                 cycle = 0;
  int                 source_bunch = 0;
  int                 frame_index = 0;

  // run options
  int                 frames = 200;
  int                 gap_percent = 0;
  int                 crc_percent = 0;
  int                 header_percent = 0;
  int                 jump_percent = 0;
  int                 framing_percent = 0;
  int                 resync_permille = 0;
  int                 reg_percent = 0;
  int                 reset_at = -1;
  int                 reset_cycles = 3;
  bit                 directed = 0;
  string              require = "";

  // model and checker pipeline
  rx_out_t            expected_now;
  beat_t              stage_word;
  bit                 reg_pending = 0;
  bit                 reg_expect_ack = 0;
  bit                 reg_expect_err = 0;
  bit          [31:0] reg_expect_data = 0;
  bit          [11:0] frame_tag;
  bit          [11:0] frame_header;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void build_frame(int bunch, ref bit [63:0] words[WORDS]);
    words[0] = 64'(bunch) | (64'(gen.below(16)) << 12);
    for (int w = 1; w < 9; w++) words[w] = gen.next() & 64'h0fff_ffff_ffff_ffff;
    words[9] = 64'(frame_crc(words));
  endfunction

  function automatic void push_word(bit sof, bit [63:0] data);
    beat_t beat;
    while (gen.chance(
        gap_percent
    )) begin
      beat.valid = 0;
      beat.sof   = gen.chance(20);
      beat.data  = gen.next();
      beats.push_back(beat);
    end
    beat.valid = 1;
    beat.sof   = sof;
    beat.data  = data;
    beats.push_back(beat);
  endfunction

  function automatic void push_frame(bit [63:0] words[WORDS]);
    for (int w = 0; w < WORDS; w++) push_word(w == 0, words[w]);
  endfunction

  function automatic void push_idle(int count);
    beat_t beat;
    repeat (count) begin
      beat.valid = 0;
      beat.sof   = 0;
      beat.data  = 0;
      beats.push_back(beat);
    end
  endfunction

  function automatic void push_bunch(int header);
    bit [63:0] words[WORDS];
    build_frame(header, words);
    push_frame(words);
  endfunction

  // one frame of random traffic, possibly damaged
  function automatic void push_random_frame();
    bit [63:0] words[WORDS];
    int        kind;
    if (gen.chance(jump_percent)) source_bunch = gen.below(BUNCHES);
    build_frame(source_bunch, words);
    source_bunch = next_bunch(source_bunch);
    if (gen.chance(crc_percent)) begin
      int w;
      int b;
      w = gen.below(10);
      b = (w == 9) ? gen.below(32) : (w == 0 && gen.chance(50)) ? gen.below(12) : gen.below(64);
      words[w][b] = ~words[w][b];
    end else if (gen.chance(header_percent)) begin
      words[0][11:0] = 12'(gen.below(BUNCHES));
      words[9]       = 64'(frame_crc(words));
    end
    if (gen.chance(framing_percent)) begin
      kind = gen.below(4);
      case (kind)
        0: begin
          push_word(0, words[0]);
          for (int w = 1; w < WORDS; w++) push_word(0, words[w]);
        end
        1: begin
          int extra;
          extra = 1 + gen.below(9);
          for (int w = 0; w < WORDS; w++) push_word(w == 0 || w == extra, words[w]);
        end
        2: begin
          int length;
          length = 1 + gen.below(9);
          for (int w = 0; w < length; w++) push_word(w == 0, words[w]);
        end
        default: begin
          push_frame(words);
          push_word(0, gen.next());
        end
      endcase
    end else begin
      push_frame(words);
    end
    frame_index++;
  endfunction

  // directed sequences, each after a resync so the receiver starts from hunting
  function automatic void push_resync();
    push_idle(3);
    resync_at[cycle+beats.size()+1] = 1;
    push_idle(3);
  endfunction

  task automatic run_beats();
    while (beats.size() > 0) @(negedge clk);
  endtask

  task automatic expect_recent(string name, int tags[], int headers[], bit crc[], bit bcn[]);
    int base;
    base = seen.size() - tags.size();
    if (base < 0) begin
      fail($sformatf("%s: %0d frames seen, %0d expected", name, seen.size(), tags.size()));
      return;
    end
    for (int i = 0; i < tags.size(); i++) begin
      seen_frame_t f;
      f = seen[base+i];
      if (f.tag != tags[i] || f.header != headers[i] || f.crc_ok != crc[i] || f.bcn_ok != bcn[i])
        fail($sformatf(
             "%s frame %0d: expected tag %0d header %0d crc %0d bcn %0d, seen tag %0d header %0d crc %0d bcn %0d",
             name,
             i,
             tags[i],
             headers[i],
             crc[i],
             bcn[i],
             f.tag,
             f.header,
             f.crc_ok,
             f.bcn_ok
             ));
    end
  endtask

  // check frame of the interface specification
  function automatic void build_check_frame(ref bit [63:0] words[WORDS]);
    words[0] = 64'h0000000000000123;
    for (int k = 0; k < 48; k++) words[1+k/6][10*(k%6)+:10] = 10'((7 * k) % 1024);
    for (int w = 1; w < 9; w++) words[w][63:60] = 0;
    words[9] = 64'h00000000af4881b8;
  endfunction

  task automatic check_crc_step();
    bit [63:0] words[WORDS];
    build_check_frame(words);
    for (int w = 0; w < 10; w++) check_words[w] = words[w];
    if (words[1] != 64'h008c1c0540e01c00 || words[8] != 64'h0525424ed344b526)
      fail("check frame towers differ from the specification");
    if (frame_crc(words) != 32'haf4881b8)
      fail($sformatf("model crc of check frame %h", frame_crc(words)));
    @(negedge clk);
    if ((crc_chain[9] ^ 32'hffffffff) != 32'haf4881b8)
      fail($sformatf(
           "crc step gives %h for the check frame, expected af4881b8", crc_chain[9] ^ 32'hffffffff
           ));
  endtask

  task automatic run_directed();
    bit [63:0] words[WORDS];

    build_check_frame(words);
    push_resync();
    push_frame(words);
    push_frame(words);
    push_idle(4);
    run_beats();
    expect_recent("check frame", '{12'h123}, '{12'h123}, '{1}, '{1});

    // crc error with a corrupted header, then a clean frame
    push_resync();
    push_bunch(97);
    push_bunch(98);
    push_bunch(99);
    build_frame(100, words);
    words[0][3:2] = ~words[0][3:2];
    push_frame(words);
    push_bunch(101);
    push_bunch(102);
    push_idle(4);
    run_beats();
    expect_recent("crc error with bad header", '{98, 99, 100, 101, 102}, '{98, 99, 104, 101, 102},
                  '{1, 1, 0, 1, 1}, '{1, 1, 0, 1, 1});

    // repeated header: reload after the second mismatch
    push_resync();
    push_bunch(99);
    push_bunch(100);
    push_bunch(100);
    push_bunch(101);
    push_bunch(102);
    push_bunch(103);
    push_bunch(104);
    push_idle(4);
    run_beats();
    expect_recent("repeated header", '{100, 101, 102, 102, 103, 104},
                  '{100, 100, 101, 102, 103, 104}, '{1, 1, 1, 1, 1, 1}, '{1, 0, 0, 1, 1, 1});

    // a crc-bad frame never loads the count
    push_resync();
    push_bunch(9);
    build_frame(10, words);
    words[9][0] = ~words[9][0];
    push_frame(words);
    push_bunch(3563);
    push_bunch(0);
    push_idle(4);
    run_beats();
    expect_recent("crc-bad first frame", '{10, 3563, 0}, '{10, 3563, 0}, '{0, 1, 1}, '{1, 1, 1});

    // lock needs ten valid words between start-of-frames
    push_resync();
    push_word(1, 0);
    push_word(0, 0);
    push_word(1, 0);
    for (int w = 1; w < 9; w++) push_word(0, 0);
    push_bunch(7);
    push_bunch(8);
    push_idle(4);
    run_beats();
    expect_recent("lock distance", '{8}, '{8}, '{1}, '{1});
  endtask

  // register requests, one at a time
  function automatic bit drive_register();
    int link;
    int offset;
    bit write;
    link   = gen.chance(80) ? LINK : ((LINK + 1 + gen.below(63)) % 64);
    offset = gen.chance(85) ? gen.below(5) : gen.below(16);
    write  = gen.chance(25);
    s_reg_addr  <= 16'((`BCP_REGION_RX << 10) | (link << 4) | offset);
    s_reg_wdata <= gen.next();
    s_reg_sel   <= 1;
    s_reg_read  <= !write;
    s_reg_write <= write;
    reg_expect_ack  = (link == LINK);
    reg_expect_err  = (link == LINK) && (offset > 4 || (write && offset < 4));
    reg_expect_data = (link == LINK && !write && offset < 4) ? model.read(offset) : 0;
    reg_pending     = 1;
    return write && link == LINK && offset == 4;
  endfunction

  function automatic void check_outputs();
    if (m_valid !== expected_now.valid || m_abort !== expected_now.abort || locked !== expected_now.locked ||
        lock_lost !== expected_now.lock_lost || error !== expected_now.error)
      fail($sformatf(
           "control: expected valid %0d abort %0d locked %0d lock_lost %0d error %0d, seen %0d %0d %0d %0d %0d",
           expected_now.valid,
           expected_now.abort,
           expected_now.locked,
           expected_now.lock_lost,
           expected_now.error,
           m_valid,
           m_abort,
           locked,
           lock_lost,
           error
           ));
    if (expected_now.valid) begin
      if (m_data !== expected_now.data || m_first !== expected_now.first || m_last !== expected_now.last)
        fail($sformatf(
             "word: expected %h first %0d last %0d, seen %h %0d %0d",
             expected_now.data,
             expected_now.first,
             expected_now.last,
             m_data,
             m_first,
             m_last
             ));
      if (expected_now.first && m_tag !== expected_now.tag)
        fail($sformatf(
             "tag: header %0d expected tag %0d, seen %0d",
             expected_now.data[11:0],
             expected_now.tag,
             m_tag
             ));
      if (expected_now.last && (m_crc_ok !== expected_now.crc_ok || m_bcn_ok !== expected_now.bcn_ok))
        fail($sformatf(
             "status: expected crc_ok %0d bcn_ok %0d, seen %0d %0d",
             expected_now.crc_ok,
             expected_now.bcn_ok,
             m_crc_ok,
             m_bcn_ok
             ));
    end
    if (m_valid && m_first) begin
      frame_tag    = m_tag;
      frame_header = m_data[11:0];
    end
    if (m_valid && m_last) seen.push_back('{frame_tag, frame_header, m_crc_ok, m_bcn_ok});
  endfunction

  function automatic void check_register();
    if (!m_reg_ack && m_reg_rdata !== 0)
      fail($sformatf("rdata %h while not acknowledging", m_reg_rdata));
    if (m_reg_err && !m_reg_ack) fail("err without ack");
    if (!reg_pending) begin
      if (m_reg_ack) fail("ack without a request");
      return;
    end
    if (m_reg_ack !== reg_expect_ack || (reg_expect_ack && (m_reg_err !== reg_expect_err ||
                                                             m_reg_rdata !== reg_expect_data)))
      fail($sformatf(
           "register %h: expected ack %0d err %0d data %h, seen %0d %0d %h",
           s_reg_addr,
           reg_expect_ack,
           reg_expect_err,
           reg_expect_data,
           m_reg_ack,
           m_reg_err,
           m_reg_rdata
           ));
    reg_pending = 0;
  endfunction

  initial begin
    int    seed;
    int    frames_done;
    bit    clear_now;
    bit    resync_now;
    beat_t beat;
    bit    in_reset;
    bit    reset_now;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("crc=%d", crc_percent));
    void'($value$plusargs("header=%d", header_percent));
    void'($value$plusargs("jump=%d", jump_percent));
    void'($value$plusargs("framing=%d", framing_percent));
    void'($value$plusargs("resync=%d", resync_permille));
    void'($value$plusargs("regs=%d", reg_percent));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("require=%s", require));
    directed     = $test$plusargs("directed");
    gen          = new(seed);
    model        = new();
    source_bunch = gen.below(BUNCHES);
    expected_now = '{default: 0};
    stage_word   = '{default: 0};

    fork
      begin
        check_crc_step();
        if (directed) run_directed();
        for (frames_done = 0; frames_done < frames; frames_done++) begin
          push_random_frame();
          while (beats.size() > 40) @(negedge clk);
        end
        push_idle(8);
        run_beats();
        repeat (4) @(negedge clk);
        if (!directed && seen.size() < frames / 4)
          fail($sformatf("only %0d frames passed", seen.size()));
        foreach (require[i]) begin
          case (require[i])
            "a": if (model.seen_aborts == 0) fail("no abort was exercised");
            "c": if (model.seen_crc_errors == 0) fail("no crc error was exercised");
            "b": if (model.seen_bcn_errors == 0) fail("no bunch-number error was exercised");
            "r": if (model.seen_reloads == 0) fail("no reload was exercised");
            "l": if (model.seen_locks < 2) fail("no relock was exercised");
            default: ;
          endcase
        end
        $display("frames %0d locks %0d aborts %0d crc errors %0d bcn errors %0d reloads %0d",
                 model.seen_frames, model.seen_locks, model.seen_aborts, model.seen_crc_errors,
                 model.seen_bcn_errors, model.seen_reloads);
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
      end

      // one iteration per cycle: check, choose the next inputs, step the model
      forever begin
        @(negedge clk);
        cycle++;
        if (cycle > WATCHDOG) $fatal(1, "watchdog: cycle %0d", cycle);
        in_reset = !rst_n;
        if (!in_reset) begin
          check_outputs();
          check_register();
        end else begin
          reg_pending = 0;
        end

        s_reg_read  <= 0;
        s_reg_write <= 0;
        s_reg_sel   <= 0;
        clear_now = 0;

        // reset, at the start and once in mid-traffic if asked
        reset_now = cycle < 4 || (reset_at >= 0 && cycle >= reset_at && cycle < reset_at + reset_cycles);
        if (reset_now) begin
          rst_n <= 0;
          model.reset();
          stage_word = '{default: 0};
          expected_now = '{default: 0};
          expected_now.locked = 0;
        end else begin
          rst_n <= 1;
          if (!reg_pending && gen.chance(reg_percent)) clear_now = drive_register();
          resync_now = resync_at.exists(cycle) || (gen.below(1000) < resync_permille);
          resync <= resync_now;
          expected_now =
              model.step(stage_word.valid, stage_word.sof, stage_word.data, resync_now, clear_now);
        end

        if (beats.size() > 0) beat = beats.pop_front();
        else beat = '{default: 0};
        s_link_valid <= beat.valid;
        s_link_sof   <= beat.sof;
        s_link_data  <= beat.data;
        stage_word = reset_now ? '{default: 0} : beat;
      end
    join
  end

endmodule
