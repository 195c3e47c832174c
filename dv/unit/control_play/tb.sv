`include "bcp_defines.vh"

// xorshift generator, so every simulator draws the same sequence from a seed
class tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E3779B97F4A7C15;
    if (state == 0) state = 1;
    repeat (8) void'(next());
  endfunction

  function bit [63:0] next();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + int'(next() % 64'(high - low + 1));
  endfunction

  function bit chance(int unsigned per_mille);
    return (next() % 1000) < per_mille;
  endfunction
endclass

// playback and spy through the whole control unit; the expected values come from a cycle
// model of the interface specification, sections Test-pattern playback and spy capture,
// Register map and Collisions
module tb;
  localparam int LINKS = 22;
  localparam int ALL = 24;
  localparam int SIDES = 2;
  localparam int FIRST_SIDE = 22;
  localparam int TOWERS = 12;
  localparam int STRIPS = 10;
  localparam int WORDS = 10;
  localparam longint NEVER = -1000;
  localparam bit [17:0] BASE = 18'h10000;
  localparam bit [17:0] STRIP_BASE = 18'h20000;
  localparam bit [17:0] SIDE_BASE = 18'h30000;
  localparam int SIDE_OFFSET = 39;

  bit clk = 0;
  always #5 clk = ~clk;

  logic                                               rst_n;
  logic [                       `BCP_AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                                               s_axil_awvalid;
  logic                                               s_axil_awready;
  logic [                        `BCP_REG_DATA_W-1:0] s_axil_wdata;
  logic [                                        3:0] s_axil_wstrb;
  logic                                               s_axil_wvalid;
  logic                                               s_axil_wready;
  logic [                                        1:0] s_axil_bresp;
  logic                                               s_axil_bvalid;
  logic                                               s_axil_bready;
  logic [                       `BCP_AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                                               s_axil_arvalid;
  logic                                               s_axil_arready;
  logic [                        `BCP_REG_DATA_W-1:0] s_axil_rdata;
  logic [                                        1:0] s_axil_rresp;
  logic                                               s_axil_rvalid;
  logic                                               s_axil_rready;
  logic                                               s_timing_valid;
  logic [                        `BCP_REG_ADDR_W-1:0] m_reg_addr;
  logic [                        `BCP_REG_DATA_W-1:0] m_reg_wdata;
  logic                                               m_reg_write;
  logic                                               m_reg_read;
  logic [                `BCP_RB_UNITS_WITH_SIDE-1:0] m_reg_sel;
  logic                                               m_xing_valid;
  logic [                           `BCP_BUNCH_W-1:0] m_xing_bunch;
  logic [                             `BCP_SEQ_W-1:0] m_xing_seq;
  logic                                               m_xing_accept;
  logic [                           `BCP_EVENT_W-1:0] m_xing_event;
  logic                                               m_xing_commit;
  logic                                               m_timing_resync;
  logic [                      `BCP_NUM_RX_LINKS-1:0] m_link_resync;
  logic                                               m_commit_armed;
  logic                                               m_commit_pending;
  logic                                               irq;
  logic [                      `BCP_NUM_RX_LINKS-1:0] m_play_select;
  logic [                      `BCP_NUM_RX_LINKS-1:0] m_play_valid;
  logic [                      `BCP_NUM_RX_LINKS-1:0] m_play_sof;
  logic [          `BCP_NUM_RX_LINKS*`BCP_WORD_W-1:0] m_play_data;
  logic                                               s_release;
  logic [                             `BCP_SEQ_W-1:0] s_release_seq;
  logic                                               s_aligned_valid;
  logic [                      `BCP_WORD_INDEX_W-1:0] s_aligned_index;
  logic [                      `BCP_LINKS_DATA_W-1:0] s_aligned_data;
  logic [                           `BCP_BUNCH_W-1:0] s_aligned_bunch;
  logic [                        `BCP_ALL_LSTS_W-1:0] s_aligned_status;
  logic [                `BCP_STRIP_LINKS_DATA_W-1:0] s_aligned_strip_data;
  logic                                               s_row_valid;
  logic [                         `BCP_NUM_LINKS-1:0] s_row_zeroed;
  logic [                     `BCP_MAP_VERSION_W-1:0] s_row_map_version;
  logic                                               s_strip_row_valid;
  logic [                   `BCP_NUM_STRIP_LINKS-1:0] s_strip_row_zeroed;
  logic [                     `BCP_MAP_VERSION_W-1:0] s_strip_row_map_version;
  logic [`BCP_RB_UNITS_WITH_SIDE*`BCP_REG_DATA_W-1:0] s_reg_rdata;
  logic [                `BCP_RB_UNITS_WITH_SIDE-1:0] s_reg_ack;
  logic [                `BCP_RB_UNITS_WITH_SIDE-1:0] s_reg_err;
  logic [                      `BCP_SIDE_DELAY_W-1:0] s_side_delay;
  logic                                               s_side_aligned_valid;
  logic [                      `BCP_WORD_INDEX_W-1:0] s_side_aligned_index;
  logic [                 `BCP_SIDE_LINKS_DATA_W-1:0] s_side_aligned_data;
  logic [                       `BCP_SIDE_LSTS_W-1:0] s_side_aligned_status;
  logic [                           `BCP_BUNCH_W-1:0] s_side_aligned_bunch;
  logic [                             `BCP_SEQ_W-1:0] s_side_aligned_seq;
  logic                                               m_bcr_recover;
  logic                                               s_commit_done;
  logic                                               m_commit_side_change;

  bcp_control dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_timing_valid         (s_timing_valid),
      .s_timing_bcr           (1'b0),
      .s_timing_ecr           (1'b0),
      .s_timing_accept        (1'b0),
      .m_reg_addr             (m_reg_addr),
      .m_reg_wdata            (m_reg_wdata),
      .m_reg_write            (m_reg_write),
      .m_reg_read             (m_reg_read),
      .m_reg_sel              (m_reg_sel),
      .s_reg_rdata            (s_reg_rdata),
      .s_reg_ack              (s_reg_ack),
      .s_reg_err              (s_reg_err),
      .m_xing_valid           (m_xing_valid),
      .m_xing_bunch           (m_xing_bunch),
      .m_xing_seq             (m_xing_seq),
      .m_xing_accept          (m_xing_accept),
      .m_xing_event           (m_xing_event),
      .m_xing_commit          (m_xing_commit),
      .m_timing_resync        (m_timing_resync),
      .m_link_resync          (m_link_resync),
      .m_commit_armed         (m_commit_armed),
      .m_commit_pending       (m_commit_pending),
      .s_commit_done          (s_commit_done),
      .s_rx_locked            ('0),
      .s_rx_error             ('0),
      .s_align_error          ('0),
      .s_strip_enable         ('0),
      .s_align_latency        (8'd40),
      .s_readout_margin_short (1'b0),
      .s_readout_error        ('0),
      .s_readout_busy         (1'b0),
      .irq                    (irq),
      .m_play_select          (m_play_select),
      .m_play_valid           (m_play_valid),
      .m_play_sof             (m_play_sof),
      .m_play_data            (m_play_data),
      .s_release              (s_release),
      .s_release_seq          (s_release_seq),
      .s_aligned_valid        (s_aligned_valid),
      .s_aligned_index        (s_aligned_index),
      .s_aligned_data         (s_aligned_data),
      .s_aligned_bunch        (s_aligned_bunch),
      .s_aligned_status       (s_aligned_status),
      .s_aligned_strip_data   (s_aligned_strip_data),
      .s_row_valid            (s_row_valid),
      .s_row_zeroed           (s_row_zeroed),
      .s_row_map_version      (s_row_map_version),
      .s_strip_row_valid      (s_strip_row_valid),
      .s_strip_row_zeroed     (s_strip_row_zeroed),
      .s_strip_row_map_version(s_strip_row_map_version),
      .m_bcr_recover          (m_bcr_recover),
      .m_commit_side_change   (m_commit_side_change),
      .s_side_release         (1'b0),
      .s_side_delay           (s_side_delay),
      .s_side_keep            ('0),
      .s_side_delay_change    (1'b0),
      .s_side_commit_done     (s_commit_done),
      .s_side_aligned_valid   (s_side_aligned_valid),
      .s_side_aligned_index   (s_side_aligned_index),
      .s_side_aligned_data    (s_side_aligned_data),
      .s_side_aligned_status  (s_side_aligned_status),
      .s_side_aligned_bunch   (s_side_aligned_bunch),
      .s_side_aligned_seq     (s_side_aligned_seq),
      .s_side_error           ('0),
      .s_readout_side_too_many(1'b0)
  );

  // the side aligner's registers: every request answered OKAY in the next cycle
  always @(posedge clk) begin
    s_reg_rdata <= '0;
    s_reg_err   <= '0;
    s_reg_ack   <= '0;
    if (rst_n && (m_reg_write || m_reg_read) && m_reg_sel[`BCP_RB_SIDE_ALIGN]) begin
      s_reg_ack[`BCP_RB_SIDE_ALIGN] <= 1'b1;
    end
  end

  // bench state
  tb_rng  bus_rng;
  tb_rng  test_rng;
  tb_rng  data_rng;
  tb_rng  strip_rng;
  tb_rng  side_rng;
  int     seed;
  string  test_name;
  longint cycle;
  int     mismatches;
  int     cover_count    [string];

  // strobes and the stand-in for the aligner
  int     strobe_offset;
  bit     strobe_on;
  int     latency;
  int     skip_per_mille;
  bit     skip_start;
  longint last_release;

  typedef struct {
    int seq;
    int bunch;
    int side_delay;
    bit side_changed;
  } record_t;
  record_t release_plan[longint];

  typedef struct {
    int seq;
    int bunch;
    bit [`BCP_ALL_LINKS_DATA_W-1:0] words[WORDS];
    bit [`BCP_ALL_LSTS_W-1:0] status;
    bit [LINKS-1:0] zeroed;
    bit [STRIPS-1:0] disabled;
    bit [7:0] version;
    int side_delay;
  } release_t;
  release_t              releases       [longint];
  bit       [       7:0] map_version;
  // strip links the aligner leaves out: zeros, status 0, never zeroed
  bit       [STRIPS-1:0] strip_disabled;

  // playback model
  bit       [   ALL-1:0] play_enable;
  bit       [   ALL-1:0] play_raw;
  int                    play_length    [ALL];
  int                    play_delay     [ALL];
  bit       [      31:0] hold;
  bit       [      63:0] buffer         [ALL]     [256];
  bit                    written        [ALL]     [256];

  typedef struct {
    longint sample;
    longint slot;
    bit enable;
    bit raw;
    int bunch;
    bit resync;
  } slot_t;
  slot_t            slots           [ALL]     [$];
  bit               source          [ALL];
  bit               active          [ALL];
  bit               sampled         [ALL];
  longint           last_record;
  longint           last_delay_write[ALL];
  longint           last_kept       [ALL];
  bit               resync_due      [ALL];
  int               frame           [ALL];
  bit     [   64:0] expect_word     [ALL]     [longint];
  bit     [ALL-1:0] expect_resync   [longint];

  // side delay of the shadow and of the latest record, and the commit completion stand-in
  int               side_shadow;
  int               side_record;
  longint           commit_done_at;

  // side releases of the side aligner stand-in, by side release cycle
  typedef struct {
    int seq;
    int bunch;
    bit [127:0] words[WORDS];
    bit [15:0] status;
  } side_release_t;
  side_release_t        side_plan       [longint];
  int                   side_active_at  [longint];

  // spy model
  int                   spy_start;
  int                   spy_crossings;
  bit                   spy_armed;
  bit                   spy_found;
  int                   spy_start_seq;
  bit                   spy_running;
  bit                   spy_stopping;
  bit                   spy_done;
  longint               spy_claimed     [    $];
  int                   spy_stored;
  int                   spy_first_bunch;
  int                   spy_high_water;
  bit            [63:0] spy_buffer      [LINKS]   [256];

  // side spy: each stored crossing waits for its side release
  typedef struct {
    int seq;
    int slot;
    bit [7:0] version;
  } spy_side_t;
  spy_side_t        spy_side         [    $];
  longint           spy_side_until;
  longint           spy_side_earlier;
  bit        [63:0] spy_side_buffer  [SIDES] [256];
  bit               spy_side_written [  256];

  // transfer acting in this cycle (handshake in the previous one)
  bit               act_valid;
  bit               hold_strip;
  bit               act_write;
  bit        [17:0] act_addr;
  bit        [31:0] act_data;
  bit        [ 1:0] expect_resp;
  bit        [31:0] expect_rdata;
  bit               expect_known;

  function automatic bit play_region(bit [17:0] addr);
    return addr[17:16] == 2'b01 || addr[17:16] == 2'b10 || addr[17:16] == 2'b11;
  endfunction

  function automatic void hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  // reflected crc-32 over the 72 bytes of words 0 to 8, little-endian
  function automatic bit [31:0] frame_crc(bit [63:0] words[WORDS]);
    bit [31:0] crc = 32'hFFFFFFFF;
    for (int w = 0; w < 9; w++) begin
      for (int b = 0; b < 8; b++) begin
        crc = crc ^ 32'(words[w][8*b+:8]);
        for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // ----------------------------------------------------------------------------------------
  // model reset

  function automatic void model_reset();
    play_enable = 0;
    play_raw = 0;
    hold = 0;
    hold_strip = 0;
    for (int i = 0; i < ALL; i++) begin
      play_length[i] = 1;
      play_delay[i]  = 0;
      slots[i].delete();
      source[i] = 0;
      active[i] = 0;
      sampled[i] = 0;
      last_delay_write[i] = NEVER;
      last_kept[i] = NEVER;
      resync_due[i] = 0;
      frame[i] = 0;
      for (int a = 0; a < 256; a++) written[i][a] = 0;
    end
    last_record = NEVER;
    spy_start = 0;
    spy_crossings = 1;
    spy_armed = 0;
    spy_found = 0;
    spy_running = 0;
    spy_stopping = 0;
    spy_done = 0;
    spy_claimed.delete();
    spy_stored = 0;
    spy_first_bunch = 0;
    spy_high_water = 0;
    spy_side.delete();
    spy_side_until   = NEVER;
    spy_side_earlier = NEVER;
    for (int a = 0; a < 256; a++) spy_side_written[a] = 0;
    side_shadow = 0;
    side_record = 0;
    commit_done_at = NEVER;
  endfunction

  // ----------------------------------------------------------------------------------------
  // playback

  // the ten words of frame f of link i as played for crossing bunch
  function automatic void play_frame(int i, int f, bit raw, int bunch, longint slot);
    bit [63:0] words[WORDS];
    for (int w = 0; w < WORDS; w++) begin
      words[w] = written[i][10*f+w] ? buffer[i][10*f+w] : 64'd0;
    end
    if (!raw) begin
      words[0][11:0] = 12'(bunch);
      words[9][31:0] = frame_crc(words);
    end
    for (int w = 0; w < WORDS; w++) expect_word[i][slot+w] = {w == 0, words[w]};
    if (i >= TOWERS && i < FIRST_SIDE) hit(raw ? "strip_raw_frame" : "strip_frame");
    if (i >= FIRST_SIDE) hit(raw ? "side_raw_frame" : "side_frame");
  endfunction

  // a slot is pending from its sample until its slot cycle, or, when the ten-cycle rule drops
  // it, until two cycles before its slot cycle
  function automatic bit enable_pending(int i, longint now);
    longint kept = last_kept[i];
    for (int k = 0; k < slots[i].size(); k++) begin
      bit keep = slots[i][k].slot - kept >= 10;
      if (keep) kept = slots[i][k].slot;
      if (slots[i][k].enable && now < (keep ? slots[i][k].slot : slots[i][k].slot - 2)) return 1;
    end
    return 0;
  endfunction

  function automatic void play_slot(int i, slot_t s);
    if (s.slot - last_kept[i] < 10) begin
      hit("slot_dropped");
      if (s.enable && !source[i]) hit("slot_dropped_enable_on_port");
      if (s.enable && !source[i] && s.slot == s.sample + 2) hit("slot_dropped_enable_delay_0");
      if (source[i]) begin
        resync_due[i] = 1;
        hit("slot_dropped_playing");
      end
      return;
    end
    last_kept[i] = s.slot;
    if (s.enable != source[i]) begin
      source[i] = s.enable;
      expect_resync[s.slot+1][i] = 1;
      resync_due[i] = 0;
      hit(s.enable ? "switch_to_play" : "switch_to_port");
      if (s.enable) begin
        play_frame(i, 0, s.raw, s.bunch, s.slot);
        frame[i] = (play_length[i] == 1) ? 0 : 1;
      end
    end else if (s.enable) begin
      if (resync_due[i] || s.resync) begin
        expect_resync[s.slot+1][i] = 1;
        resync_due[i] = 0;
        hit(s.resync ? "side_resync_after_delay_drop" : "resync_after_drop");
      end
      play_frame(i, frame[i], s.raw, s.bunch, s.slot);
      if (frame[i] == play_length[i] - 1) hit("pattern_wrap");
      frame[i] = (frame[i] == play_length[i] - 1) ? 0 : frame[i] + 1;
      if (s.raw) hit("raw_frame");
      else hit("normal_frame");
    end
  endfunction

  // ----------------------------------------------------------------------------------------
  // spy

  function automatic bit spy_busy();
    return spy_armed || spy_running;
  endfunction

  // bit 3 runs to S(last) + 14 of every capture, S(last) being the side release of its last
  // crossing or the cycle it had before a drop
  function automatic bit spy_side_running(longint now);
    return spy_running || now <= spy_side_until || now <= spy_side_earlier;
  endfunction

  function automatic void spy_side_claim(longint now);
    release_t  r = releases[now];
    spy_side_t e;
    e.seq = r.seq;
    e.slot = spy_claimed.size() - 1;
    e.version = r.version;
    spy_side.push_back(e);
    spy_side_until = now + SIDE_OFFSET + r.side_delay + 14;
  endfunction

  // words of a side release stored for the crossing of the capture that waits for it
  function automatic void spy_side_store(side_release_t x);
    foreach (spy_side[k]) begin
      if (spy_side[k].seq == x.seq) begin
        for (int i = 0; i < SIDES; i++) begin
          for (int w = 0; w < 9; w++)
          spy_side_buffer[i][10*spy_side[k].slot+w] = x.words[w][64*i+:64];
          spy_side_buffer[i][10*spy_side[k].slot+9] = {
            4'd0, spy_side[k].version, 12'(x.bunch), x.status[8*i+:8], x.words[9][64*i+:32]
          };
        end
        for (int w = 0; w < 10; w++) spy_side_written[10*spy_side[k].slot+w] = 1;
        hit("spy_side_stored");
        spy_side.delete(k);
        return;
      end
    end
  endfunction

  function automatic int spy_count(longint now);
    int count = 0;
    foreach (spy_claimed[k]) if (spy_claimed[k] + 15 <= now) count++;
    return count;
  endfunction

  function automatic void spy_release(longint now);
    release_t r = releases[now];
    if (spy_armed && spy_found && (((r.seq - spy_start_seq) & 1023) < 512)) begin
      spy_armed   = 0;
      spy_running = 1;
      spy_claimed.push_back(now);
      spy_side_claim(now);
      if (r.seq != spy_start_seq) hit("spy_start_skipped");
      hit("spy_start");
    end else if (spy_running && !spy_stopping && spy_claimed.size() < spy_crossings) begin
      spy_claimed.push_back(now);
      spy_side_claim(now);
    end
  endfunction

  function automatic void spy_complete(longint now);
    foreach (spy_claimed[k]) begin
      if (spy_claimed[k] + 14 == now) begin
        release_t r = releases[spy_claimed[k]];
        for (int i = 0; i < LINKS; i++) begin
          for (int w = 0; w < 9; w++) spy_buffer[i][10*k+w] = r.words[w][64*i+:64];
          spy_buffer[i][10*k+9] = {
            4'd0, r.version, 12'(r.bunch), r.zeroed[i], r.status[8*i+:7], r.words[9][64*i+:32]
          };
        end
        if (r.disabled != 0) hit("spy_disabled_strip");
        if (10 * k + 10 > spy_high_water) spy_high_water = 10 * k + 10;
        if (k == 0) spy_first_bunch = r.bunch;
        spy_stored = k + 1;
        if (k + 1 == spy_claimed.size() && (spy_stopping || spy_claimed.size() == spy_crossings)) begin
          spy_running = 0;
          spy_done = 1;
          hit(spy_stopping ? "spy_stopped_done" : "spy_full_done");
        end
      end
    end
  endfunction

  // ----------------------------------------------------------------------------------------
  // register access acting in this cycle

  function automatic void access (longint now);
    bit strip = act_addr[17:16] == 2'b10;
    bit side = act_addr[17:16] == 2'b11;
    bit [15:0] offset = {act_addr[15:2], 2'b00};
    int region_links = side ? SIDES : strip ? STRIPS : TOWERS;
    int first = side ? FIRST_SIDE : strip ? TOWERS : 0;
    bit [31:0] data = 0;
    bit err = 0;
    int link;
    int word;

    if (strip) hit("strip_access");
    if (side) hit("side_access");
    if (offset < 16'h0100) begin
      link = first + ((offset >> 2) & 15);
      case ((strip || side) ? 16'hFFFF : offset)
        16'h000: begin
          data = {8'd0, play_enable};
          if (act_write) play_enable = act_data[23:0];
          if (act_write && act_data[23:22] != 0) hit("side_enable");
        end
        16'h004: begin
          data = {8'd0, play_raw};
          if (act_write) play_raw = act_data[23:0];
        end
        16'h008: begin
          for (int i = 0; i < ALL; i++) data[i] = active[i];
          err = act_write;
        end
        default: begin
          if (offset >= 16'h040 && offset < 16'h040 + 4 * region_links) begin
            if (play_enable[link] || active[link]) begin
              err = 1;
              hit("busy_refused");
            end else if (act_write && (act_data == 0 || act_data > 25)) begin
              err = 1;
              hit("range_refused");
            end else if (act_write) begin
              play_length[link] = act_data;
            end
            data = play_length[link];
          end else if (offset >= 16'h080 && offset < 16'h080 + 4 * region_links) begin
            if (play_enable[link] || active[link]) begin
              err = 1;
              hit("busy_refused");
            end else if (act_write && act_data > 255) begin
              err = 1;
              hit("range_refused");
            end else if (act_write) begin
              if (now - last_delay_write[link] <= 6) begin
                hit("delay_writes_close");
                if (last_record > last_delay_write[link]) hit("delay_record_between");
              end
              if (last_kept[link] > now - 10) hit("delay_discard_recent_kept");
              last_delay_write[link] = now;
              play_delay[link] = act_data;
              // slots of records up to this cycle are discarded and no longer count
              slots[link].delete();
              last_kept[link] = NEVER;
              hit("delay_discard");
            end
            data = play_delay[link];
          end else begin
            err = 1;
            hit("unlisted");
          end
        end
      endcase
    end else if (offset < 16'h0200) begin
      case ((strip || side) ? 16'hFFFF : offset)
        16'h100: begin
          data = spy_start;
          if (act_write) begin
            if (spy_busy() || act_data > 3563) err = 1;
            else spy_start = act_data;
          end
        end
        16'h104: begin
          data = spy_crossings;
          if (act_write) begin
            if (spy_busy() || act_data == 0 || act_data > 25) err = 1;
            else spy_crossings = act_data;
          end
        end
        16'h108: begin
          if (act_write) begin
            case (act_data[1:0])
              2'b01: begin
                if (spy_busy()) begin
                  err = 1;
                  hit("spy_arm_refused");
                end else begin
                  if (spy_side_until > spy_side_earlier) spy_side_earlier = spy_side_until;
                  spy_armed = 1;
                  spy_found = 0;
                  spy_stopping = 0;
                  spy_done = 0;
                  spy_claimed.delete();
                  spy_stored = 0;
                  spy_first_bunch = 0;
                  hit("spy_arm");
                end
              end
              2'b10: begin
                if (spy_armed) begin
                  spy_armed = 0;
                  hit("spy_stop_armed");
                end else if (spy_running) begin
                  spy_stopping = 1;
                  hit("spy_stop_running");
                  if (spy_claimed.size() == spy_stored) begin
                    spy_running = 0;
                    spy_done = 1;
                    hit("spy_stop_idle_gap");
                  end
                end else begin
                  hit("spy_stop_nothing");
                end
              end
              2'b11:   err = 1;
              default: ;
            endcase
          end
        end
        16'h10C: begin
          int count = spy_count(now);
          data = {
            4'd0,
            12'(count > 0 ? spy_first_bunch : 0),
            3'd0,
            5'(count),
            4'd0,
            spy_side_running(now),
            spy_done,
            spy_running,
            spy_armed
          };
          err = act_write;
          if (spy_running) hit("spy_status_running");
          if (!spy_running && spy_side_running(now)) hit("spy_status_side_running");
        end
        default: begin
          err = 1;
          hit("unlisted");
        end
      endcase
    end else if (offset >= 16'h4000 && offset < 16'h4000 + 16'h800 * region_links) begin
      link = first + ((offset - 16'h4000) >> 11);
      word = offset[10:3];
      if (play_enable[link] || active[link]) begin
        err = 1;
        hit("buffer_busy_refused");
      end else if (act_write && !offset[2]) begin
        hold = act_data;
        hold_strip = strip;
      end else if (act_write) begin
        buffer[link][word]  = {act_data, hold};
        written[link][word] = 1;
        hit("buffer_write");
        if (hold_strip != strip) hit(strip ? "hold_tower_to_strip" : "hold_strip_to_tower");
      end else begin
        bit [63:0] value = written[link][word] ? buffer[link][word] : 64'd0;
        data = offset[2] ? value[63:32] : value[31:0];
        if (!written[link][word]) hit("buffer_unwritten");
      end
    end else if (offset >= 16'hA000 && offset < 16'hA000 + 16'h800 * region_links) begin
      link = first + ((offset - 16'hA000) >> 11);
      word = offset[10:3];
      if (act_write) begin
        err = 1;
      end else if (spy_running) begin
        err = 1;
        hit(side ? "spy_read_refused_side" : strip ? "spy_read_refused_strip" : "spy_read_refused");
      end else if (side && spy_side_running(now)) begin
        err = 1;
        hit("spy_read_refused_side_running");
      end else if (side) begin
        bit [63:0] value = spy_side_written[word] ? spy_side_buffer[link-FIRST_SIDE][word] : 64'd0;
        data = offset[2] ? value[63:32] : value[31:0];
        if (spy_side_written[word]) hit("spy_read_side");
      end else begin
        bit [63:0] value = (word < spy_high_water) ? spy_buffer[link][word] : 64'd0;
        data = offset[2] ? value[63:32] : value[31:0];
        if (word < spy_high_water) hit(strip ? "spy_read_strip" : "spy_read");
        if (word < spy_high_water && word % 10 == 9 && strip && value[39:32] == 0) begin
          hit("spy_read_disabled_strip");
        end
      end
    end else begin
      err = 1;
      hit("unlisted");
    end
    expect_resp  = err ? 2'b10 : 2'b00;
    expect_rdata = (err || act_write) ? 32'd0 : data;
    expect_known = 1;
  endfunction

  // ----------------------------------------------------------------------------------------
  // one cycle of the model, in the order the specification gives

  bit reset_seen;
  bit [`BCP_NUM_RX_LINKS-1:0] link_resync_write;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // outputs are at their reset values from the cycle after the first reset edge
      if (reset_seen && (m_play_select !== 0 || m_play_valid !== 0 || m_link_resync !== 0)) begin
        $error("cycle %0d: playback outputs not reset", cycle);
        mismatches++;
      end
      model_reset();
      reset_seen = 1;
      expect_resync.delete();
      for (int i = 0; i < ALL; i++) expect_word[i].delete();
    end else begin
      // playback and spy answer inside control, so only the side aligner's writes reach the
      // register bus
      if ((m_reg_write || m_reg_read || m_reg_sel != 0)
          && m_reg_sel != (`BCP_RB_UNITS_WITH_SIDE'(1) << `BCP_RB_SIDE_ALIGN)) begin
        $error("cycle %0d: request on the register bus, sel %b addr %04h", cycle, m_reg_sel,
               m_reg_addr);
        mismatches++;
      end

      // records sample the enables of this cycle
      for (int i = 0; i < ALL; i++) sampled[i] = m_xing_valid && play_enable[i];
      if (m_xing_valid) last_record = cycle;
      if (m_xing_valid) begin
        automatic bit side_changed = m_xing_commit && side_shadow != side_record;
        if (m_xing_commit) side_record = side_shadow;
        for (int i = 0; i < ALL; i++) begin
          slot_t s;
          s.sample = cycle;
          s.slot = cycle + 2 + play_delay[i] + ((i >= FIRST_SIDE) ? SIDE_OFFSET + side_record : 0);
          s.enable = play_enable[i];
          s.raw = play_raw[i];
          s.bunch = m_xing_bunch;
          s.resync = 0;
          // a new side delay drops the pending side slots less than ten cycles before this one
          if (i >= FIRST_SIDE && side_changed) begin
            automatic int kept = 0;
            while (kept < slots[i].size() && slots[i][kept].slot + 10 <= s.slot) kept++;
            if (kept < slots[i].size()) begin
              s.resync = 1;
              hit("side_slot_delay_drop");
              if (slots[i][kept].enable) hit("side_slot_delay_drop_enabled");
            end
            while (slots[i].size() > kept) void'(slots[i].pop_back());
          end
          slots[i].push_back(s);
        end
        if (m_xing_commit) begin
          commit_done_at = cycle + 60;
          if (side_changed) hit(side_record > 0 ? "side_delay_commit" : "side_delay_commit_zero");
        end
        if (spy_armed && !spy_found && m_xing_bunch == spy_start) begin
          spy_found = 1;
          spy_start_seq = m_xing_seq;
        end
        if (latency > 0) begin
          record_t r;
          r.seq = m_xing_seq;
          r.bunch = m_xing_bunch;
          r.side_delay = side_record;
          r.side_changed = side_changed;
          release_plan[cycle-6+latency] = r;
        end
      end

      // frame slots
      for (int i = 0; i < ALL; i++) begin
        while (slots[i].size() > 0 && slots[i][0].slot == cycle) begin
          play_slot(i, slots[i].pop_front());
        end
        if (slots[i].size() > 0 && slots[i][0].slot < cycle) begin
          $error("cycle %0d: model slot of link %0d in the past", cycle, i);
          mismatches++;
          void'(slots[i].pop_front());
        end
      end

      // spy sees a release in its first cycle
      if (s_release) spy_release(cycle);

      if (act_valid) access (cycle);

      spy_complete(cycle);

      // compare what the unit presents in this cycle; PLAY_ACTIVE is the value a read in this
      // cycle returns
      begin
        for (int i = 0; i < ALL; i++) begin
          if (dut.u_playspy.u_play.active[i] !== active[i]) begin
            $error("cycle %0d: link %0d PLAY_ACTIVE %0b, expected %0b", cycle, i,
                   dut.u_playspy.u_play.active[i], active[i]);
            mismatches++;
          end
          if (m_play_select[i] !== source[i]) begin
            $error("cycle %0d: link %0d select %0b, expected %0b", cycle, i, m_play_select[i],
                   source[i]);
            mismatches++;
          end
          if (source[i]) begin
            if (expect_word[i].exists(cycle)) begin
              automatic bit [64:0] e = expect_word[i][cycle];
              if (m_play_valid[i] !== 1'b1 || m_play_sof[i] !== e[64]
                  || m_play_data[64*i+:64] !== e[63:0]) begin
                $error("cycle %0d: link %0d played %0b %0b %016h, expected 1 %0b %016h", cycle, i,
                       m_play_valid[i], m_play_sof[i], m_play_data[64*i+:64], e[64], e[63:0]);
                mismatches++;
              end
            end else if (m_play_valid[i] !== 1'b0) begin
              $error("cycle %0d: link %0d played a word outside its frames", cycle, i);
              mismatches++;
            end
          end
          expect_word[i].delete(cycle);
        end
        if (|m_play_valid[TOWERS-1:0] && |m_play_valid[LINKS-1:TOWERS])
          hit("tower_and_strip_words");
        if (|m_play_valid[ALL-1:LINKS] && |m_play_valid[LINKS-1:0]) hit("side_and_main_words");
        begin
          automatic bit [`BCP_NUM_RX_LINKS-1:0] e = link_resync_write;
          if (expect_resync.exists(cycle)) e = e | expect_resync[cycle];
          if (m_link_resync !== e) begin
            $error("cycle %0d: m_link_resync %06h, expected %06h", cycle, m_link_resync, e);
            mismatches++;
          end
          if (expect_resync.exists(cycle) && (link_resync_write & expect_resync[cycle]) != 0) begin
            hit("link_resync_with_switch");
          end
          expect_resync.delete(cycle);
        end
      end
      reset_seen = 0;
      if (!spy_side_running(cycle)) spy_side.delete();

      // PLAY_ACTIVE of the next cycle: set after a sample that sees the bit, cleared after a
      // cycle on the port with no pending slot whose sample saw it
      for (int i = 0; i < ALL; i++) begin
        if (sampled[i]) active[i] = 1;
        else if (!source[i] && !enable_pending(i, cycle)) active[i] = 0;
      end
    end

    // handshakes of this cycle act in the next
    act_valid <= 0;
    link_resync_write <= 0;
    if (rst_n && s_axil_awvalid && s_axil_awready && play_region(s_axil_awaddr)) begin
      act_valid <= 1;
      act_write <= 1;
      act_addr  <= s_axil_awaddr;
      act_data  <= s_axil_wdata;
    end else if (rst_n && s_axil_arvalid && s_axil_arready && play_region(s_axil_araddr)) begin
      act_valid <= 1;
      act_write <= 0;
      act_addr  <= s_axil_araddr;
    end
    if (rst_n && s_axil_awvalid && s_axil_awready && s_axil_awaddr[17:2] == 16'h0007) begin
      link_resync_write <= s_axil_wdata[`BCP_NUM_RX_LINKS-1:0];
    end
  end

  // ----------------------------------------------------------------------------------------
  // timing strobes and the aligner stand-in

  always @(posedge clk) begin
    s_timing_valid <= strobe_on && (((cycle + 1) % 10) == strobe_offset);
    s_release <= 0;
    s_aligned_valid <= 0;
    s_side_aligned_valid <= 0;
    // the commit completes some cycles after its target record, on either done input
    s_commit_done <= rst_n && (cycle + 1 == commit_done_at);
    s_row_valid <= 0;
    s_strip_row_valid <= 0;
    if (!rst_n) begin
      release_plan.delete();
      side_plan.delete();
      side_active_at.delete();
      s_side_delay <= 0;
      last_release <= NEVER;
    end else begin
      // a release in the next cycle, at least ten cycles after the previous one
      if (release_plan.exists(cycle + 1)) begin
        automatic record_t r = release_plan[cycle+1];
        automatic
        bit
        skip = test_rng.chance(
            skip_per_mille
        ) || (skip_start && spy_armed && spy_found && r.seq == spy_start_seq);
        if (cycle + 1 - last_release >= 10 && !skip) begin
          release_t x;
          x.seq   = r.seq;
          x.bunch = r.bunch;
          for (int w = 0; w < WORDS; w++) begin
            for (int i = 0; i < TOWERS; i++) x.words[w][64*i+:64] = data_rng.next();
          end
          for (int i = 0; i < TOWERS; i++) x.status[8*i+:8] = {1'b0, 7'(data_rng.next())};
          x.zeroed[TOWERS-1:0] = 12'(data_rng.next());
          if (data_rng.chance(100)) map_version = map_version + 1;
          x.version = map_version;
          // strip links from their own generator, so the tower words stay as they were
          if (strip_rng.chance(100)) strip_disabled = STRIPS'(strip_rng.next());
          for (int w = 0; w < WORDS; w++) begin
            for (int i = TOWERS; i < LINKS; i++) x.words[w][64*i+:64] = strip_rng.next();
          end
          for (int i = TOWERS; i < LINKS; i++) x.status[8*i+:8] = {1'b0, 7'(strip_rng.next())};
          x.zeroed[LINKS-1:TOWERS] = STRIPS'(strip_rng.next());
          x.disabled = strip_disabled;
          for (int j = 0; j < STRIPS; j++) begin
            if (strip_disabled[j]) begin
              for (int w = 0; w < WORDS; w++) x.words[w][64*(TOWERS+j)+:64] = 64'd0;
              x.status[8*(TOWERS+j)+:8] = 8'd0;
              x.zeroed[TOWERS+j] = 1'b0;
            end
          end
          x.side_delay = r.side_delay;
          releases[cycle+1] = x;
          // its side release, which a lowered side delay can drop for older crossings
          begin
            automatic longint side_at = cycle + 1 + SIDE_OFFSET + r.side_delay;
            automatic side_release_t y;
            if (r.side_changed) begin
              foreach (side_plan[t]) begin
                if (t + 10 > side_at) begin
                  side_plan.delete(t);
                  hit("side_release_dropped");
                end
              end
            end
            y.seq   = r.seq;
            y.bunch = r.bunch;
            for (int w = 0; w < WORDS; w++) y.words[w] = {side_rng.next(), side_rng.next()};
            y.status = 16'(side_rng.next());
            side_plan[side_at] = y;
            side_active_at[cycle+1+3] = r.side_delay;
          end
          s_release <= 1;
          s_release_seq <= 10'(r.seq);
          last_release <= cycle + 1;
        end else begin
          hit("release_skipped");
          s_release_seq <= 10'(data_rng.next());
        end
        release_plan.delete(cycle + 1);
      end
      // aligned words from R + 2, the mapper's row in R + 12
      for (int w = 0; w < WORDS; w++) begin
        if (releases.exists(cycle + 1 - 2 - w)) begin
          automatic release_t x = releases[cycle+1-2-w];
          s_aligned_valid <= 1;
          s_aligned_index <= 4'(w);
          s_aligned_data <= x.words[w][`BCP_LINKS_DATA_W-1:0];
          s_aligned_strip_data <= x.words[w][`BCP_ALL_LINKS_DATA_W-1:`BCP_LINKS_DATA_W];
          s_aligned_bunch <= 12'(x.bunch);
          s_aligned_status <= (w == 9) ? x.status : `BCP_ALL_LSTS_W'(data_rng.next());
        end
      end
      if (releases.exists(cycle + 1 - 12)) begin
        automatic release_t x = releases[cycle+1-12];
        s_row_valid <= 1;
        s_row_zeroed <= x.zeroed[TOWERS-1:0];
        s_row_map_version <= x.version;
        s_strip_row_valid <= 1;
        s_strip_row_zeroed <= x.zeroed[LINKS-1:TOWERS];
        s_strip_row_map_version <= x.version;
      end
      if (releases.exists(cycle - 40)) releases.delete(cycle - 40);

      // the active side delay from R + 3, and the side words from S + 2
      if (side_active_at.exists(cycle + 1)) begin
        s_side_delay <= 9'(side_active_at[cycle+1]);
        side_active_at.delete(cycle + 1);
      end
      for (int w = 0; w < WORDS; w++) begin
        if (side_plan.exists(cycle + 1 - 2 - w)) begin
          automatic side_release_t y = side_plan[cycle+1-2-w];
          s_side_aligned_valid <= 1;
          s_side_aligned_index <= 4'(w);
          s_side_aligned_data <= y.words[w];
          s_side_aligned_bunch <= 12'(y.bunch);
          s_side_aligned_seq <= 10'(y.seq);
          s_side_aligned_status <= (w == 9) ? y.status : 16'(side_rng.next());
          if (w == 9) begin
            spy_side_store(y);
            side_plan.delete(cycle + 1 - 2 - w);
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------------------
  // AXI4-Lite master

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic check_response(string what, bit [17:0] addr, bit [1:0] resp, bit [31:0] data);
    if (!expect_known) begin
      $error("%s %05h: the model saw no transfer", what, addr);
      mismatches++;
    end else if (resp !== expect_resp || data !== expect_rdata) begin
      $error("cycle %0d: %s %05h answered %0d %08h, expected %0d %08h", cycle, what, addr, resp,
             data, expect_resp, expect_rdata);
      mismatches++;
    end
    expect_known = 0;
  endtask

  `include "bcp_axil_master.svh"

  task automatic wr(bit [17:0] addr, bit [31:0] data);
    bit [1:0] resp;
    axi_write(addr, data, resp);
    if (play_region(addr)) check_response("write", addr, resp, 32'd0);
  endtask

  task automatic rd(bit [17:0] addr);
    bit [31:0] data;
    bit [ 1:0] resp;
    axi_read(addr, data, resp);
    if (play_region(addr)) check_response("read", addr, resp, data);
  endtask

  // low half into the holding register and a high half read in the same cycle
  task automatic write_read_same_cycle(bit [17:0] waddr, bit [31:0] wdata, bit [17:0] raddr);
    bit got_b = 0;
    bit got_r = 0;
    bit [31:0] rdata;
    bit [1:0] rresp;
    longint start = cycle;

    #1;
    s_axil_awaddr  <= waddr;
    s_axil_wdata   <= wdata;
    s_axil_araddr  <= raddr;
    s_axil_awvalid <= 1;
    s_axil_wvalid  <= 1;
    s_axil_arvalid <= 1;
    s_axil_bready  <= 1;
    s_axil_rready  <= 0;
    while (!(got_b && got_r)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        s_axil_awvalid <= 0;
        s_axil_wvalid  <= 0;
      end
      if (s_axil_arvalid && s_axil_arready) s_axil_arvalid <= 0;
      if (s_axil_bvalid && s_axil_bready) begin
        got_b = 1;
        check_response("write", waddr, s_axil_bresp, 32'd0);
        s_axil_bready <= 0;
        s_axil_rready <= 1;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        got_r = 1;
        check_response("read", raddr, s_axil_rresp, s_axil_rdata);
        s_axil_rready <= 0;
      end
      if (cycle - start > 300) $fatal(1, "write and read not finished");
    end
    hit("same_cycle");
  endtask

  // ----------------------------------------------------------------------------------------
  // helpers

  // link 12 + j is strip link j at base 0x20000
  function automatic bit [17:0] link_base(int link);
    return (link < TOWERS) ? BASE : (link < FIRST_SIDE) ? STRIP_BASE : SIDE_BASE;
  endfunction

  function automatic int region_link(int link);
    return (link < TOWERS) ? link : (link < FIRST_SIDE) ? link - TOWERS : link - FIRST_SIDE;
  endfunction

  function automatic bit [17:0] length_addr(int link);
    return link_base(link) + 18'h040 + 18'(4 * region_link(link));
  endfunction

  function automatic bit [17:0] delay_addr(int link);
    return link_base(link) + 18'h080 + 18'(4 * region_link(link));
  endfunction

  function automatic bit [17:0] buffer_addr(int link, int word, bit high);
    return link_base(link) + 18'h4000 + 18'(region_link(link)) * 18'h800 + 18'(word) * 8 +
        (high ? 18'd4 : 18'd0);
  endfunction

  function automatic bit [17:0] spy_addr(int link, int word, bit high);
    return link_base(link) + 18'hA000 + 18'(region_link(link)) * 18'h800 + 18'(word) * 8 +
        (high ? 18'd4 : 18'd0);
  endfunction

  task automatic write_word(int link, int word, bit [63:0] value);
    wr(buffer_addr(link, word, 0), value[31:0]);
    wr(buffer_addr(link, word, 1), value[63:32]);
  endtask

  // a pattern with headers that carry bunch numbers and random towers
  task automatic load_pattern(int link, int frames);
    for (int f = 0; f < frames; f++) begin
      for (int w = 0; w < WORDS; w++) begin
        bit [63:0] value = data_rng.next();
        if (w == 0) value = {48'(data_rng.next()) & 48'hFFFF_0000_F000, 4'd0, 12'(f)};
        write_word(link, 10 * f + w, value);
      end
    end
    wr(length_addr(link), frames);
  endtask

  task automatic wait_idle(int link);
    int guard = 0;
    while (play_enable[link] || active[link]) begin
      wait_cycles(1);
      if (++guard > 2000) $fatal(1, "link %0d never idle", link);
    end
  endtask

  task automatic spy_wait_done();
    int guard = 0;
    while (spy_busy()) begin
      wait_cycles(1);
      if (++guard > 5000) $fatal(1, "capture never done");
    end
  endtask

  task automatic spy_read_all(int words, int links = TOWERS);
    for (int k = 0; k < 6; k++) begin
      int link = test_rng.range(0, links - 1);
      int word = test_rng.range(0, words);
      rd(spy_addr(link, word, test_rng.chance(500)));
    end
  endtask

  task automatic require(string names[]);
    foreach (names[i]) begin
      if (!cover_count.exists(names[i])) begin
        $error("test %s never reached case %s", test_name, names[i]);
        mismatches++;
      end
    end
  endtask

  task automatic apply_reset(int length);
    #1;
    s_axil_awvalid <= 0;
    s_axil_wvalid <= 0;
    s_axil_arvalid <= 0;
    s_axil_bready <= 0;
    s_axil_rready <= 0;
    rst_n <= 0;
    wait_cycles(length);
    rst_n <= 1;
    expect_known = 0;
  endtask

  // ----------------------------------------------------------------------------------------
  // tests

  task automatic test_registers();
    bit [17:0] listed[] = '{
        18'h000,
        18'h004,
        18'h008,
        18'h040,
        18'h06C,
        18'h080,
        18'h0AC,
        18'h100,
        18'h104,
        18'h108,
        18'h10C
    };
    bit [17:0] unlisted[] = '{
        18'h00C,
        18'h03C,
        18'h070,
        18'h07C,
        18'h0B0,
        18'h0C0,
        18'h0FC,
        18'h110,
        18'h1FC,
        18'h200,
        18'h3FFC,
        18'h3FF8
    };
    bit [31:0] values[] = '{
        0,
        1,
        2,
        12,
        24,
        25,
        26,
        31,
        32,
        255,
        256,
        3563,
        3564,
        4095,
        32'hFFFFFFFF
    };

    foreach (listed[i]) rd(BASE + listed[i]);
    for (int link = 0; link < TOWERS; link++) begin
      rd(BASE + 18'h040 + 18'(4 * link));
      rd(BASE + 18'h080 + 18'(4 * link));
    end
    foreach (unlisted[i]) begin
      rd(BASE + unlisted[i]);
      wr(BASE + unlisted[i], 32'(test_rng.next()));
    end
    foreach (listed[i]) begin
      foreach (values[v]) begin
        if (listed[i] != 18'h108 && listed[i] != 18'h000) begin
          wr(BASE + listed[i], values[v]);
          rd(BASE + listed[i]);
        end
      end
    end
    foreach (values[v]) begin
      wr(BASE + 18'h108, values[v] & 32'hFFFF_FFFC);
      rd(BASE + 18'h108);
    end
    wr(BASE + 18'h108, 3);
    wr(BASE + 18'h108, 2);
    wr(BASE + 18'h000, 32'hFFFFF000);
    rd(BASE + 18'h000);

    // buffer words, the holding register and unwritten words
    for (int k = 0; k < 60; k++) begin
      int link = test_rng.range(0, TOWERS - 1);
      int word = test_rng.range(0, 255);
      case (test_rng.range(
          0, 4
      ))
        0: wr(buffer_addr(link, word, 0), 32'(test_rng.next()));
        1: wr(buffer_addr(link, word, 1), 32'(test_rng.next()));
        2: write_word(link, word, test_rng.next());
        default: rd(buffer_addr(link, word, test_rng.chance(500)));
      endcase
    end
    for (int k = 0; k < 10; k++) begin
      int link = test_rng.range(0, TOWERS - 1);
      int word = test_rng.range(0, 255);
      write_read_same_cycle(buffer_addr(link, word, 0), 32'(test_rng.next()), buffer_addr(
                            link, word, 0));
      write_read_same_cycle(buffer_addr(link, word, 1), 32'(test_rng.next()), buffer_addr(
                            link, word, 0));
    end
    // spy windows: writes refused, unwritten words zero
    for (int k = 0; k < 10; k++) begin
      wr(spy_addr(test_rng.range(0, TOWERS - 1), test_rng.range(0, 255), test_rng.chance(500)),
         32'(test_rng.next()));
      rd(spy_addr(test_rng.range(0, TOWERS - 1), test_rng.range(0, 255), test_rng.chance(500)));
    end
    require('{"unlisted", "range_refused", "buffer_write", "buffer_unwritten", "same_cycle",
            "spy_stop_nothing"});
  endtask

  // links switched on and off at their own delays, raw frames, lengths up to 25
  task automatic test_play();
    for (int i = 0; i < TOWERS; i++) begin
      int frames = (i == 0) ? 25 : test_rng.range(1, 6);
      load_pattern(i, frames);
      wr(BASE + 18'h080 + 18'(4 * i), (i == 1) ? 255 : test_rng.range(0, 40));
    end
    wait_cycles(30);
    for (int round = 0; round < 6; round++) begin
      bit [11:0] enable = 12'(test_rng.next());
      if (round == 0) enable = 12'hFFF;
      wr(BASE + 18'h004, 12'(test_rng.next()) & 12'h0F0);
      wr(BASE + 18'h000, enable);
      // accesses to playing links are refused
      for (int k = 0; k < 4; k++) begin
        int link = test_rng.range(0, TOWERS - 1);
        rd(buffer_addr(link, test_rng.range(0, 255), 0));
        wr(BASE + 18'h040 + 18'(4 * link), 2);
        wr(BASE + 18'h080 + 18'(4 * link), 3);
        rd(BASE + 18'h008);
      end
      wait_cycles(test_rng.range(100, 600));
      // a per-link resync of a playing link leaves the pattern going
      wr(BASE - 18'h10000 + 18'h01C, 12'(test_rng.next()));
      wait_cycles(test_rng.range(20, 80));
      if (round == 2) begin
        // set and cleared again before a sample sees it
        wait_cycles(1);
        while (!m_xing_valid) wait_cycles(1);
        wr(BASE + 18'h000, 12'hFFF);
        wr(BASE + 18'h000, enable);
      end
    end
    wr(BASE + 18'h000, 0);
    for (int i = 0; i < TOWERS; i++) wait_idle(i);
    rd(BASE + 18'h008);
    for (int i = 0; i < TOWERS; i++) begin
      wr(BASE + 18'h080 + 18'(4 * i), test_rng.range(0, 255));
      rd(buffer_addr(i, 3, 1));
    end
    // a delay lowered just before the enable: only slots of the new delay count
    for (int round = 0; round < 8; round++) begin
      int link = test_rng.range(0, 3);
      wr(BASE + 18'h080 + 18'(4 * link), test_rng.range(150, 255));
      wait_cycles(test_rng.range(260, 320));
      wr(BASE + 18'h080 + 18'(4 * link), test_rng.range(0, 9));
      wr(BASE + 18'h000, 12'(1 << link));
      wait_cycles(100);
      wr(BASE + 18'h000, 0);
      wait_idle(link);
    end
    require('{"switch_to_play", "switch_to_port", "pattern_wrap", "raw_frame", "normal_frame",
            "busy_refused", "delay_discard", "buffer_busy_refused"});
  endtask

  // timing resyncs with strobes that arrive in other phases, so that slots crowd together
  task automatic test_play_resync();
    for (int i = 0; i < TOWERS; i++) begin
      load_pattern(i, test_rng.range(1, 4));
      wr(BASE + 18'h080 + 18'(4 * i), test_rng.range(0, 30));
    end
    wr(BASE + 18'h000, 12'hFFF);
    wait_cycles(200);
    for (int round = 0; round < 20; round++) begin
      wr(18'h008, 1);
      strobe_offset = test_rng.range(0, 9);
      wait_cycles(test_rng.range(15, 60));
      if (round % 5 == 4) wr(BASE + 18'h000, 12'(test_rng.next()));
    end
    wait_cycles(100);
    wr(BASE + 18'h000, 0);
    for (int i = 0; i < TOWERS; i++) wait_idle(i);
    require('{"slot_dropped", "slot_dropped_playing", "resync_after_drop"});
  endtask

  // With the strobes held off, the phase runs on and a record comes every ten cycles. A timing
  // resync whose strobe arrives 1 to 3 cycles after record r puts the next record 7 to 9 cycles
  // after r, so every link's slot of that record falls within ten cycles of its slot of r.
  task automatic crowd_round(int after, bit [11:0] enable_r, bit [11:0] enable_next,
                             bit [11:0] enable_last);
    longint r;
    strobe_on = 0;
    wr(18'h008, 1);
    while (!m_xing_valid) wait_cycles(1);
    r = cycle + 10;
    wr(BASE + 18'h000, enable_r);
    while (cycle < r - 3) wait_cycles(1);
    #1;
    strobe_offset = int'((r + after) % 10);
    strobe_on = 1;
    while (cycle < r) wait_cycles(1);
    wr(BASE + 18'h000, enable_next);
    if (test_rng.chance(500)) rd(BASE + 18'h008);
    wait_cycles(test_rng.range(4, 8));
    wr(BASE + 18'h000, enable_last);
    repeat (test_rng.range(2, 8)) rd(BASE + 18'h008);
  endtask

  // PLAY_ACTIVE around slots that a timing resync crowds together, on links of different delays
  task automatic test_play_crowd();
    int delays[4] = '{0, 1, 6, 23};
    latency = 0;
    for (int i = 0; i < 4; i++) begin
      load_pattern(i, test_rng.range(1, 3));
      wr(BASE + 18'h080 + 18'(4 * i), delays[i]);
    end
    for (int round = 0; round < 120; round++) begin
      bit [11:0] enable_r = 12'(test_rng.next()) & 12'h00F;
      bit [11:0] enable_next = 12'(test_rng.next()) & 12'h00F;
      bit [11:0] enable_last = test_rng.chance(300) ? 12'h000 : 12'(test_rng.next()) & 12'h00F;
      crowd_round(test_rng.range(1, 3), enable_r, enable_next, enable_last);
      wait_cycles(test_rng.range(0, 40));
    end
    wr(BASE + 18'h000, 0);
    for (int i = 0; i < 4; i++) wait_idle(i);
    rd(BASE + 18'h008);
    require('{"slot_dropped", "slot_dropped_playing", "slot_dropped_enable_on_port",
            "slot_dropped_enable_delay_0", "resync_after_drop", "switch_to_play", "switch_to_port"
            });
  endtask

  // two PLAY_DELAY writes of an idle link a few cycles apart, around a record, then the link
  // plays and the slots that follow are checked
  task automatic test_play_delay_pair();
    latency = 0;
    for (int i = 0; i < 2; i++) load_pattern(i, 2);
    for (int round = 0; round < 80; round++) begin
      int link = round % 2;
      int first = test_rng.chance(200) ? test_rng.range(0, 255) : test_rng.range(0, 8);
      int second = test_rng.chance(200) ? test_rng.range(0, 255) : test_rng.range(0, 8);
      while (!m_xing_valid) wait_cycles(1);
      wait_cycles(test_rng.range(0, 9));
      wr(BASE + 18'h080 + 18'(4 * link), first);
      wr(BASE + 18'h080 + 18'(4 * link), second);
      wr(BASE + 18'h000, 12'(1 << link));
      wait_cycles(test_rng.range(30, 80));
      wr(BASE + 18'h000, 0);
      wait_idle(link);
    end
    require('{"delay_writes_close", "delay_record_between", "delay_discard_recent_kept",
            "switch_to_play", "switch_to_port", "normal_frame"});
  endtask

  // captures of 1 to 25 crossings, stops in every state, skipped crossings
  task automatic test_spy();
    for (int round = 0; round < 14; round++) begin
      int count = (round == 0 || round % 4 == 2) ? 25 : test_rng.range(1, 12);
      int ahead = test_rng.range(3, 6);
      latency = test_rng.range(8, 60);
      skip_per_mille = (round % 3 == 2) ? 300 : 0;
      skip_start = (round % 5 == 3);
      while (!m_xing_valid) wait_cycles(1);
      wr(BASE + 18'h104, count);
      wr(BASE + 18'h100, (m_xing_bunch + ahead) % 3564);
      wr(BASE + 18'h108, 1);
      wr(BASE + 18'h108, 1);
      wr(BASE + 18'h100, 5);
      rd(BASE + 18'h10C);
      case (round % 4)
        1: begin
          wait_cycles(test_rng.range(0, 40));
          wr(BASE + 18'h108, 2);
        end
        2: begin
          // watch the status and the refused reads around the start
          repeat (12) begin
            rd(BASE + 18'h10C);
            rd(spy_addr(test_rng.range(0, TOWERS - 1), test_rng.range(0, 20), 0));
          end
          wr(BASE + 18'h108, 2);
        end
        default: begin
          repeat (count * 3) rd(BASE + 18'h10C);
        end
      endcase
      spy_wait_done();
      rd(BASE + 18'h10C);
      spy_read_all(10 * count + 12);
      repeat (4) rd(BASE + 18'h10C);
    end
    require('{"spy_arm", "spy_start", "spy_arm_refused", "spy_stop_armed", "spy_stop_running",
            "spy_full_done", "spy_stopped_done", "spy_read_refused", "spy_read",
            "spy_status_running", "spy_start_skipped"});
  endtask

  // reset while links play and a capture runs, then a transfer in the first cycle after it
  task automatic test_reset_mid(bit strips);
    int first = strips ? TOWERS : 0;
    latency = 20;
    for (int round = 0; round < 4; round++) begin
      for (int i = first; i < first + 4; i++) load_pattern(i, 2);
      wr(BASE + 18'h000, 22'h00F << first);
      wr(BASE + 18'h104, 25);
      wr(BASE + 18'h108, 1);
      wait_cycles(test_rng.range(50, 200));
      rd(BASE + 18'h10C);
      apply_reset(test_rng.range(1, 3));
      hit("reset_mid");
      // the first cycle after reset
      #1;
      if (round % 2 == 0) begin
        s_axil_araddr  <= buffer_addr(first, 1, 0);
        s_axil_arvalid <= 1;
        s_axil_rready  <= 1;
        do @(posedge clk); while (!s_axil_arready);
        s_axil_arvalid <= 0;
        do @(posedge clk); while (!s_axil_rvalid);
        check_response("read", buffer_addr(first, 1, 0), s_axil_rresp, s_axil_rdata);
        s_axil_rready <= 0;
      end else begin
        s_axil_awaddr  <= strips ? length_addr(first) : BASE + 18'h10C;
        s_axil_wdata   <= strips ? 32'd7 : 32'd0;
        s_axil_awvalid <= 1;
        s_axil_wvalid  <= 1;
        s_axil_bready  <= 1;
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 0;
        s_axil_wvalid  <= 0;
        do @(posedge clk); while (!s_axil_bvalid);
        check_response("write", strips ? length_addr(first) : BASE + 18'h10C, s_axil_bresp, 32'd0);
        s_axil_bready <= 0;
      end
      hit("first_cycle_access");
      rd(BASE + 18'h000);
      rd(BASE + 18'h10C);
      rd(spy_addr(first, 0, 0));
      if (strips) begin
        rd(length_addr(first));
        rd(buffer_addr(first + 1, 0, 1));
        rd(spy_addr(LINKS - 1, 9, 1));
      end
      wait_cycles(40);
    end
    require('{"reset_mid", "first_cycle_access"});
  endtask

  // strip link registers at base 0x20000: listed and unlisted offsets, ranges, buffers, spy windows
  task automatic test_strip_registers();
    bit [17:0] unlisted[] = '{
        18'h000,
        18'h004,
        18'h008,
        18'h00C,
        18'h03C,
        18'h068,
        18'h07C,
        18'h0A8,
        18'h0BC,
        18'h0FC,
        18'h100,
        18'h104,
        18'h108,
        18'h10C,
        18'h1FC,
        18'h200,
        18'h3FFC,
        18'h9000,
        18'h9FFC,
        18'hF000,
        18'hFFFC
    };
    bit [31:0] values[] = '{0, 1, 2, 24, 25, 26, 31, 32, 255, 256, 3564, 32'hFFFFFFFF};

    for (int link = TOWERS; link < LINKS; link++) begin
      rd(length_addr(link));
      rd(delay_addr(link));
    end
    // PLAY_ENABLE, PLAY_RAW and the spy registers exist only at base 0x10000
    foreach (unlisted[i]) begin
      rd(STRIP_BASE + unlisted[i]);
      wr(STRIP_BASE + unlisted[i], 32'(test_rng.next()) | 32'h1);
    end
    rd(BASE + 18'h000);
    rd(BASE + 18'h004);
    rd(BASE + 18'h104);
    foreach (values[v]) begin
      int link = test_rng.range(TOWERS, LINKS - 1);
      wr(length_addr(link), values[v]);
      rd(length_addr(link));
      wr(delay_addr(link), values[v]);
      rd(delay_addr(link));
    end
    for (int link = TOWERS; link < LINKS; link++) begin
      wr(length_addr(link), link - 9);
      wr(delay_addr(link), 7 * link);
    end
    for (int link = 0; link < LINKS; link++) begin
      rd(length_addr(link));
      rd(delay_addr(link));
    end

    // buffer words, the holding register and unwritten words
    for (int k = 0; k < 60; k++) begin
      int link = test_rng.range(TOWERS, LINKS - 1);
      int word = test_rng.range(0, 255);
      case (test_rng.range(
          0, 4
      ))
        0: wr(buffer_addr(link, word, 0), 32'(test_rng.next()));
        1: wr(buffer_addr(link, word, 1), 32'(test_rng.next()));
        2: write_word(link, word, test_rng.next());
        default: rd(buffer_addr(link, word, test_rng.chance(500)));
      endcase
    end
    for (int k = 0; k < 10; k++) begin
      int link = test_rng.range(TOWERS, LINKS - 1);
      int word = test_rng.range(0, 255);
      write_read_same_cycle(buffer_addr(link, word, 0), 32'(test_rng.next()), buffer_addr(
                            link, word, 0));
      write_read_same_cycle(buffer_addr(link, word, 1), 32'(test_rng.next()), buffer_addr(
                            link, word, 0));
    end
    for (int k = 0; k < 10; k++) begin
      wr(spy_addr(test_rng.range(TOWERS, LINKS - 1), test_rng.range(0, 255), test_rng.chance(500)),
         32'(test_rng.next()));
      rd(spy_addr(test_rng.range(TOWERS, LINKS - 1), test_rng.range(0, 255), test_rng.chance(500)));
    end

    // every bit of PLAY_ENABLE and PLAY_RAW, and the refusals of playing strip links
    wr(BASE + 18'h004, 32'hFFFFFFFF);
    rd(BASE + 18'h004);
    wr(BASE + 18'h000, 32'hFFFFFFFF);
    rd(BASE + 18'h000);
    for (int k = 0; k < 12; k++) begin
      int link = test_rng.range(TOWERS, LINKS - 1);
      rd(length_addr(link));
      wr(delay_addr(link), 1);
      rd(buffer_addr(link, test_rng.range(0, 255), 1));
      wr(buffer_addr(link, test_rng.range(0, 255), 0), 32'(test_rng.next()));
      rd(BASE + 18'h008);
    end
    wr(BASE + 18'h000, 0);
    wr(BASE + 18'h004, 0);
    for (int i = 0; i < LINKS; i++) wait_idle(i);
    rd(BASE + 18'h008);
    require('{"unlisted", "range_refused", "buffer_write", "buffer_unwritten", "same_cycle",
            "strip_access", "busy_refused", "buffer_busy_refused", "strip_raw_frame"});
  endtask

  // strip links switched on and off at their own delays through the region at 0x20000
  task automatic test_strip_play();
    for (int i = TOWERS; i < LINKS; i++) begin
      int frames = (i == TOWERS) ? 25 : test_rng.range(1, 6);
      load_pattern(i, frames);
      wr(delay_addr(i), (i == TOWERS + 1) ? 255 : test_rng.range(0, 40));
    end
    wait_cycles(30);
    for (int round = 0; round < 6; round++) begin
      bit [21:0] enable = {10'(test_rng.next()), 12'd0};
      if (round == 0) enable = 22'h3FF000;
      wr(BASE + 18'h004, {10'(test_rng.next()) & 10'h0F0, 12'd0});
      wr(BASE + 18'h000, enable);
      for (int k = 0; k < 4; k++) begin
        int link = test_rng.range(TOWERS, LINKS - 1);
        rd(buffer_addr(link, test_rng.range(0, 255), 0));
        wr(buffer_addr(link, test_rng.range(0, 255), 1), 32'(test_rng.next()));
        wr(length_addr(link), 2);
        wr(delay_addr(link), 3);
        rd(BASE + 18'h008);
      end
      wait_cycles(test_rng.range(100, 600));
      // a per-link resync of a playing strip link leaves the pattern going
      wr(18'h01C, {10'(test_rng.next()), 12'd0});
      wait_cycles(test_rng.range(20, 80));
      if (round == 2) begin
        // set and cleared again before a sample sees it
        wait_cycles(1);
        while (!m_xing_valid) wait_cycles(1);
        wr(BASE + 18'h000, 22'h3FF000);
        wr(BASE + 18'h000, enable);
      end
    end
    wr(BASE + 18'h000, 0);
    for (int i = TOWERS; i < LINKS; i++) wait_idle(i);
    rd(BASE + 18'h008);

    // a delay lowered just before the enable: only slots of the new delay count
    for (int round = 0; round < 6; round++) begin
      int link = test_rng.range(TOWERS, TOWERS + 3);
      wr(delay_addr(link), test_rng.range(150, 255));
      wait_cycles(test_rng.range(260, 320));
      wr(delay_addr(link), test_rng.range(0, 9));
      wr(BASE + 18'h000, 22'(1) << link);
      wait_cycles(100);
      wr(BASE + 18'h000, 0);
      wait_idle(link);
    end

    // timing resyncs while the strip links play
    wr(BASE + 18'h000, 22'h3FF000);
    for (int round = 0; round < 12; round++) begin
      wr(18'h008, 1);
      strobe_offset = test_rng.range(0, 9);
      wait_cycles(test_rng.range(15, 60));
    end
    wait_cycles(100);
    wr(BASE + 18'h000, 0);
    for (int i = TOWERS; i < LINKS; i++) wait_idle(i);
    require('{"switch_to_play", "switch_to_port", "pattern_wrap", "strip_frame", "strip_raw_frame",
            "busy_refused", "delay_discard", "buffer_busy_refused", "slot_dropped_playing",
            "resync_after_drop"});
  endtask

  // tower and strip links together, each at its own delay
  task automatic test_mixed_play();
    for (int i = 0; i < LINKS; i++) begin
      load_pattern(i, test_rng.range(1, 4));
      wr(delay_addr(i), (37 * i + test_rng.range(0, 5)) % 120);
    end
    for (int round = 0; round < 8; round++) begin
      bit [21:0] enable = 22'(test_rng.next());
      if (round == 0) enable = 22'h3FFFFF;
      wr(BASE + 18'h004, 22'(test_rng.next()) & 22'h0F00F0);
      wr(BASE + 18'h000, enable);
      wait_cycles(test_rng.range(100, 400));
      wr(18'h01C, 22'(test_rng.next()));
      rd(BASE + 18'h008);
      if (round % 3 == 2) begin
        wr(18'h008, 1);
        strobe_offset = test_rng.range(0, 9);
      end
      wait_cycles(test_rng.range(20, 80));
    end
    wr(BASE + 18'h000, 0);
    for (int i = 0; i < LINKS; i++) wait_idle(i);
    rd(BASE + 18'h008);
    require('{"switch_to_play", "switch_to_port", "normal_frame", "raw_frame", "strip_frame",
            "strip_raw_frame", "tower_and_strip_words"});
  endtask

  // low half at one base, high half at the other
  task automatic test_hold_cross();
    for (int k = 0; k < 40; k++) begin
      int tower = test_rng.range(0, TOWERS - 1);
      int strip = test_rng.range(TOWERS, LINKS - 1);
      int word = test_rng.range(0, 255);
      int low_link = (k % 2 == 0) ? tower : strip;
      int high_link = (k % 2 == 0) ? strip : tower;
      wr(buffer_addr(low_link, test_rng.range(0, 255), 0), 32'(test_rng.next()));
      if (test_rng.chance(300)) rd(buffer_addr(low_link, word, 1));
      wr(buffer_addr(high_link, word, 1), 32'(test_rng.next()));
      rd(buffer_addr(high_link, word, 0));
      rd(buffer_addr(high_link, word, 1));
      if (test_rng.chance(300)) begin
        write_read_same_cycle(buffer_addr(low_link, word, 0), 32'(test_rng.next()), buffer_addr(
                              high_link, word, 0));
      end
    end

    // a strip frame whose low halves came through the tower region, and the reverse
    for (int w = 0; w < WORDS; w++) begin
      wr(buffer_addr(w % TOWERS, test_rng.range(0, 255), 0), 32'(test_rng.next()));
      wr(buffer_addr(TOWERS + 3, w, 1), 32'(test_rng.next()));
      wr(buffer_addr(TOWERS + w, test_rng.range(0, 255), 0), 32'(test_rng.next()));
      wr(buffer_addr(5, w, 1), 32'(test_rng.next()));
    end
    wr(length_addr(TOWERS + 3), 1);
    wr(length_addr(5), 1);
    wr(BASE + 18'h004, (22'(1) << (TOWERS + 3)) | 22'h20);
    wr(BASE + 18'h000, (22'(1) << (TOWERS + 3)) | 22'h20);
    wait_cycles(120);
    wr(BASE + 18'h000, 0);
    wait_idle(5);
    wait_idle(TOWERS + 3);
    require('{"hold_tower_to_strip", "hold_strip_to_tower", "same_cycle", "strip_raw_frame",
            "raw_frame"});
  endtask

  // captures of all 22 links, with disabled strip links and strip windows read around the start
  task automatic test_strip_spy();
    for (int round = 0; round < 12; round++) begin
      int count = (round == 0 || round % 4 == 2) ? 25 : test_rng.range(1, 12);
      int ahead = test_rng.range(3, 6);
      latency = test_rng.range(8, 60);
      skip_per_mille = (round % 3 == 2) ? 300 : 0;
      skip_start = (round % 5 == 3);
      strip_disabled = (round % 4 == 0) ? 10'h3FF : 10'(test_rng.next());
      while (!m_xing_valid) wait_cycles(1);
      wr(BASE + 18'h104, count);
      wr(BASE + 18'h100, (m_xing_bunch + ahead) % 3564);
      wr(BASE + 18'h108, 1);
      if (round % 3 == 1) begin
        repeat (12) begin
          rd(BASE + 18'h10C);
          rd(spy_addr(test_rng.range(TOWERS, LINKS - 1), test_rng.range(0, 20), test_rng.chance(500)
             ));
        end
        wr(BASE + 18'h108, 2);
      end else begin
        repeat (count * 2) begin
          rd(BASE + 18'h10C);
          if (test_rng.chance(400)) rd(spy_addr(test_rng.range(0, LINKS - 1), 9, 1));
        end
      end
      spy_wait_done();
      rd(BASE + 18'h10C);
      for (int k = 0; k < 16; k++) begin
        int link = test_rng.range(TOWERS, LINKS - 1);
        int word = test_rng.chance(
            500
        ) ? 10 * test_rng.range(
            0, count
        ) + 9 : test_rng.range(
            0, 10 * count + 12
        );
        rd(spy_addr(link, word, test_rng.chance(500)));
      end
      spy_read_all(10 * count + 12, LINKS);
    end
    require('{"spy_arm", "spy_start", "spy_full_done", "spy_stopped_done", "spy_read_strip",
            "spy_read_refused_strip", "spy_disabled_strip", "spy_read_disabled_strip",
            "spy_start_skipped"});
  endtask

  // side inputs: a SIDE_DELAY write to the side aligner and a commit that makes it active
  task automatic set_side_delay(int value);
    bit [1:0] resp;
    int guard = 0;
    while (m_commit_pending) begin
      wait_cycles(1);
      if (++guard > 3000) $fatal(1, "commit never completes");
    end
    axi_write(18'h03004, 32'(value), resp);
    if (resp != 2'b00) begin
      $error("SIDE_DELAY write answered %0d", resp);
      mismatches++;
    end
    side_shadow = value;
  endtask

  task automatic commit_side(int ahead = 3);
    bit [1:0] resp;
    while (!m_xing_valid) wait_cycles(1);
    axi_write(18'h020, 32'((m_xing_bunch + ahead) % 3564), resp);
    axi_write(18'h024, 1, resp);
    if (resp != 2'b00) begin
      $error("ARM answered %0d", resp);
      mismatches++;
    end
  endtask

  task automatic side_delay_change(int value, int ahead = 3);
    set_side_delay(value);
    commit_side(ahead);
  endtask

  task automatic test_side_registers();
    bit [17:0] side_listed[] = '{
        18'h30040,
        18'h30044,
        18'h30080,
        18'h30084,
        18'h34000,
        18'h34004,
        18'h347FC,
        18'h34800,
        18'h34FFC,
        18'h3A000,
        18'h3A7FC,
        18'h3A800,
        18'h3AFFC
    };
    bit [17:0] side_refused[] = '{
        18'h30000,
        18'h30004,
        18'h30008,
        18'h30048,
        18'h3004C,
        18'h30088,
        18'h300BC,
        18'h30100,
        18'h3010C,
        18'h35000,
        18'h39FFC,
        18'h3B000,
        18'h3FFFC
    };
    for (int round = 0; round < 3; round++) begin
      foreach (side_listed[i]) begin
        rd(side_listed[i]);
        wr(side_listed[i], 32'(test_rng.next()) % ((round == 0) ? 32'd300 : 32'd26));
        rd(side_listed[i]);
      end
      foreach (side_refused[i]) begin
        rd(side_refused[i]);
        wr(side_refused[i], 32'(test_rng.next()));
      end
    end
    // bits 23:22 of the common registers, and the busy rule of the side lanes
    wr(BASE + 18'h000, 32'hFFFFFFFF);
    rd(BASE + 18'h000);
    wr(BASE + 18'h004, 32'hFFC00000);
    rd(BASE + 18'h004);
    wait_cycles(30);
    rd(BASE + 18'h008);
    for (int k = 0; k < 8; k++) begin
      int link = FIRST_SIDE + test_rng.range(0, 1);
      rd(length_addr(link));
      wr(delay_addr(link), 4);
      wr(buffer_addr(link, test_rng.range(0, 255), 1), 32'(test_rng.next()));
    end
    wr(BASE + 18'h000, 0);
    wait_idle(FIRST_SIDE);
    wait_idle(FIRST_SIDE + 1);
    rd(BASE + 18'h008);
    // the holding register is shared with the tower and strip buffers
    write_read_same_cycle(buffer_addr(3, 7, 0), 32'h1234_5678, buffer_addr(FIRST_SIDE + 1, 7, 1));
    wr(buffer_addr(FIRST_SIDE + 1, 7, 1), 32'h9ABC_DEF0);
    rd(buffer_addr(FIRST_SIDE + 1, 7, 0));
    wr(buffer_addr(FIRST_SIDE, 9, 0), 32'h0BAD_F00D);
    wr(buffer_addr(TOWERS + 2, 9, 1), 32'h0000_0001);
    rd(buffer_addr(TOWERS + 2, 9, 0));
    require('{"side_access", "side_enable", "busy_refused", "buffer_busy_refused", "range_refused",
            "unlisted", "buffer_write"});
  endtask

  // side slots at P0 + 8 + D + 39 + SIDE_DELAY, and the slots a new SIDE_DELAY drops
  task automatic test_side_play();
    int delays[] = '{0, 511, 37, 0, 255, 256, 3, 480, 20, 19, 500, 1};
    for (int i = FIRST_SIDE; i < ALL; i++) begin
      load_pattern(i, (i == FIRST_SIDE) ? 25 : test_rng.range(1, 6));
      wr(delay_addr(i), (i == FIRST_SIDE) ? 255 : test_rng.range(0, 40));
    end
    load_pattern(2, 3);
    wr(delay_addr(2), 7);
    wait_cycles(30);
    foreach (delays[round]) begin
      bit [23:0] enable = {2'(test_rng.next()) | 2'((round % 3) == 0 ? 3 : 0), 22'd0};
      if (test_rng.chance(500)) enable[2] = 1;
      latency = test_rng.range(12, 80);
      wr(BASE + 18'h004, {2'(test_rng.next()) & 2'(round % 2), 22'd0});
      wr(BASE + 18'h000, enable);
      wait_cycles(test_rng.range(200, 900));
      side_delay_change(delays[round], test_rng.range(3, 5));
      wait_cycles(test_rng.range(100, 900));
      rd(BASE + 18'h008);
      if (round % 4 == 3) begin
        // new playback delays need idle side lanes
        wr(BASE + 18'h000, 0);
        wait_idle(FIRST_SIDE);
        wait_idle(FIRST_SIDE + 1);
        wait_idle(2);
        for (int i = FIRST_SIDE; i < ALL; i++) wr(delay_addr(i), test_rng.range(0, 255));
      end
    end
    // a timing resync while the side inputs play
    wr(BASE + 18'h000, 24'hC00000);
    for (int round = 0; round < 4; round++) begin
      wr(18'h008, 1);
      strobe_offset = test_rng.range(0, 9);
      wait_cycles(test_rng.range(15, 60));
    end
    wait_cycles(300);
    wr(BASE + 18'h000, 0);
    for (int i = FIRST_SIDE; i < ALL; i++) wait_idle(i);
    rd(BASE + 18'h008);
    require('{"side_frame", "side_raw_frame", "switch_to_play", "switch_to_port",
            "side_delay_commit", "side_delay_commit_zero", "side_slot_delay_drop",
            "side_slot_delay_drop_enabled", "side_resync_after_delay_drop", "side_and_main_words"});
  endtask

  // side spy words as the side releases arrive, and SPY_STATUS bit 3
  task automatic test_side_spy();
    int delays[] = '{0, 200, 511, 0, 45, 300, 120, 7};
    foreach (delays[round]) begin
      int count = (round == 2) ? 25 : test_rng.range(1, 12);
      int ahead = test_rng.range(3, 6);
      int guard = 0;
      bit rearmed = 0;
      latency = test_rng.range(8, 80);
      skip_per_mille = (round % 3 == 2) ? 300 : 0;
      side_delay_change(delays[round], 3);
      wait_cycles(test_rng.range(20, 200));
      while (!m_xing_valid) wait_cycles(1);
      wr(BASE + 18'h104, count);
      wr(BASE + 18'h100, (m_xing_bunch + ahead) % 3564);
      wr(BASE + 18'h108, 1);
      // a lowered side delay in the middle of some captures drops side releases in them
      if (round % 2 == 1) begin
        wait_cycles(10 * test_rng.range(0, count));
        set_side_delay(test_rng.range(0, delays[round]));
        commit_side(3);
      end
      while (spy_busy()) begin
        rd(BASE + 18'h10C);
        if (test_rng.chance(300)) rd(spy_addr(FIRST_SIDE + test_rng.range(0, 1), 9, 1));
        if (++guard > 3000)
          $fatal(
              1,
              "capture never done: armed %0b found %0b running %0b claimed %0d stored %0d",
              spy_armed,
              spy_found,
              spy_running,
              spy_claimed.size(),
              spy_stored
          );
      end
      // side buffers are refused until the last side release is stored
      guard = 0;
      while (spy_side_running(
          cycle
      )) begin
        rd(BASE + 18'h10C);
        if (test_rng.chance(500)) rd(spy_addr(FIRST_SIDE + test_rng.range(0, 1), 0, 0));
        if (round == 5 && !rearmed && test_rng.chance(200)) begin
          rearmed = 1;
          // a new capture needs no wait for bit 3
          wr(BASE + 18'h104, 1);
          wr(BASE + 18'h100, (m_xing_bunch + 4) % 3564);
          wr(BASE + 18'h108, 1);
          hit("spy_arm_side_running");
        end
        if (++guard > 3000) $fatal(1, "side spy never settles");
      end
      spy_wait_done();
      while (spy_side_running(cycle)) wait_cycles(1);
      rd(BASE + 18'h10C);
      for (int k = 0; k < 24; k++) begin
        int word = test_rng.chance(
            500
        ) ? 10 * test_rng.range(
            0, count
        ) + 9 : test_rng.range(
            0, 10 * count + 12
        );
        rd(spy_addr(FIRST_SIDE + test_rng.range(0, 1), word, test_rng.chance(500)));
      end
      spy_read_all(10 * count + 12, LINKS);
    end
    require('{"spy_side_stored", "spy_read_side", "spy_read_refused_side",
            "spy_read_refused_side_running", "spy_status_side_running", "side_release_dropped",
            "side_delay_commit", "spy_full_done"});
  endtask

  // captures from T - 3, T the token crossing of a SIDE_DELAY 300 to 0 commit, so that the side
  // releases of T - 3 to T - 1 are dropped. In odd rounds the capture ends with T - 1 and another
  // is armed at once, while bit 3 still waits for the dropped side release.
  task automatic test_side_spy_drop();
    bit [1:0] resp;
    latency = 40;
    skip_per_mille = 0;
    for (int round = 0; round < 4; round++) begin
      int count = round[0] ? 3 : 4 + round;
      int target;
      int guard = 0;
      side_delay_change(300, 3);
      set_side_delay(0);
      wait_cycles(test_rng.range(0, 9));
      while (!m_xing_valid) wait_cycles(1);
      target = (m_xing_bunch + 10) % 3564;
      wr(BASE + 18'h104, count);
      wr(BASE + 18'h100, (target + 3561) % 3564);
      wr(BASE + 18'h108, 1);
      axi_write(18'h020, 32'(target), resp);
      axi_write(18'h024, 1, resp);
      if (resp != 2'b00) begin
        $error("ARM of the SIDE_DELAY commit answered %0d", resp);
        mismatches++;
      end
      while (spy_busy()) begin
        rd(BASE + 18'h10C);
        if (++guard > 3000) $fatal(1, "capture never done");
      end
      if (round[0]) begin
        wr(BASE + 18'h104, 3);
        wr(BASE + 18'h100, (m_xing_bunch + 3) % 3564);
        wr(BASE + 18'h108, 1);
        hit("spy_arm_side_running");
      end
      guard = 0;
      while (spy_busy() || spy_side_running(
          cycle
      )) begin
        rd(BASE + 18'h10C);
        if (test_rng.chance(300)) rd(spy_addr(FIRST_SIDE + test_rng.range(0, 1), 9, 1));
        if (++guard > 3000) $fatal(1, "side spy never settles");
      end
      repeat (4) rd(BASE + 18'h10C);
      for (int k = 0; k < 12; k++)
      rd(spy_addr(
         FIRST_SIDE + test_rng.range(0, 1), test_rng.range(0, 10 * count + 12), test_rng.chance(500)
         ));
    end
    require('{"spy_side_stored", "spy_read_side", "spy_status_side_running", "side_release_dropped",
            "spy_arm_side_running"});
  endtask

  // everything at once
  // with strips the operations cover all 22 links and both regions
  task automatic test_random(int operations, bit strips);
    int links = strips ? LINKS : TOWERS;
    latency = test_rng.range(8, 80);
    skip_per_mille = 50;
    for (int i = 0; i < links; i++) load_pattern(i, test_rng.range(1, 3));
    repeat (operations) begin
      int link = test_rng.range(0, links - 1);
      case (test_rng.range(
          0, 19
      ))
        0, 1: wr(BASE + 18'h000, strips ? 32'(22'(test_rng.next())) : 32'(12'(test_rng.next())));
        2: wr(BASE + 18'h004, strips ? 32'(22'(test_rng.next())) : 32'(12'(test_rng.next())));
        3: wr(length_addr(link), test_rng.range(0, 26));
        4: wr(delay_addr(link), test_rng.range(0, 256));
        5: write_word(link, test_rng.range(0, 60), test_rng.next());
        6: rd(buffer_addr(link, test_rng.range(0, 60), test_rng.chance(500)));
        7: rd(BASE + 18'h008);
        8: wr(BASE + 18'h100, (m_xing_bunch + test_rng.range(0, 5)) % 3564);
        9: wr(BASE + 18'h104, test_rng.range(1, 8));
        10: wr(BASE + 18'h108, test_rng.range(0, 3));
        11, 12: rd(BASE + 18'h10C);
        13: rd(spy_addr(link, test_rng.range(0, 80), test_rng.chance(500)));
        14: wr(18'h01C, strips ? 32'(22'(test_rng.next())) : 32'(12'(test_rng.next())));
        15: begin
          if (test_rng.chance(200)) begin
            wr(18'h008, 1);
            strobe_offset = test_rng.range(0, 9);
          end
        end
        16: if (test_rng.chance(100)) apply_reset(test_rng.range(1, 3));
        17: begin
          // a lone low half, so a later high half of another link or region takes it
          if (strips) begin
            wr(buffer_addr(test_rng.range(0, links - 1), test_rng.range(0, 60), 0),
               32'(test_rng.next()));
          end else begin
            wait_cycles(test_rng.range(1, 30));
          end
        end
        18: begin
          if (strips) begin
            bit [17:0] offset = 18'(test_rng.range(0, 16383) * 4);
            if (test_rng.chance(500)) rd(STRIP_BASE + offset);
            else wr(STRIP_BASE + offset, 32'(test_rng.next()));
          end else begin
            wait_cycles(test_rng.range(1, 30));
          end
        end
        default: wait_cycles(test_rng.range(1, 30));
      endcase
    end
    wait_cycles(100);
  endtask

  initial begin
    int operations;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ops=%d", operations)) operations = 600;
    bus_rng = new(64'(seed) * 3 + 1);
    test_rng = new(64'(seed) * 3 + 2);
    data_rng = new(64'(seed) * 3 + 3);
    strip_rng = new(64'(seed) * 3 + 3 + 64'h5EED_0000_0000);
    side_rng = new(64'(seed) * 3 + 3 + 64'h51DE_0000_0000);
    cycle = 0;
    mismatches = 0;
    strobe_offset = test_rng.range(0, 9);
    strobe_on = 1;
    latency = 40;
    skip_per_mille = 0;
    skip_start = 0;
    map_version = 0;
    reset_seen = 0;
    link_resync_write = 0;
    expect_known = 0;

    // the check frame of the specification, section CRC-32
    begin
      bit [63:0] check[WORDS];
      check[0] = 64'h123;
      for (int k = 0; k < 48; k++) check[1+k/6][10*(k%6)+:10] = 10'((7 * k) % 1024);
      if (check[1] != 64'h008c1c0540e01c00 || frame_crc(check) != 32'hAF4881B8) begin
        $fatal(1, "model crc %08h does not give the check frame", frame_crc(check));
      end
    end

    rst_n = 0;
    s_axil_awaddr = 0;
    s_axil_awvalid = 0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    s_axil_wvalid = 0;
    s_axil_bready = 0;
    s_axil_araddr = 0;
    s_axil_arvalid = 0;
    s_axil_rready = 0;
    s_timing_valid = 0;
    s_release = 0;
    s_release_seq = 0;
    s_aligned_valid = 0;
    s_aligned_index = 0;
    s_aligned_data = 0;
    s_aligned_bunch = 0;
    s_aligned_status = 0;
    s_row_valid = 0;
    s_row_zeroed = 0;
    s_row_map_version = 0;
    s_aligned_strip_data = 0;
    s_strip_row_valid = 0;
    s_strip_row_zeroed = 0;
    s_strip_row_map_version = 0;
    s_side_delay = 0;
    s_commit_done = 0;
    s_side_aligned_valid = 0;
    s_side_aligned_index = 0;
    s_side_aligned_data = 0;
    s_side_aligned_status = 0;
    s_side_aligned_bunch = 0;
    s_side_aligned_seq = 0;
    strip_disabled = 0;
    model_reset();
    wait_cycles(4);
    rst_n <= 1;
    wait_cycles(30);

    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "registers":       test_registers();
      "play":            test_play();
      "play_resync":     test_play_resync();
      "play_crowd":      test_play_crowd();
      "delay_pair":      test_play_delay_pair();
      "spy":             test_spy();
      "reset_mid":       test_reset_mid($test$plusargs("strips"));
      "random":          test_random(operations, $test$plusargs("strips"));
      "strip_registers": test_strip_registers();
      "strip_play":      test_strip_play();
      "strip_spy":       test_strip_spy();
      "mixed_play":      test_mixed_play();
      "hold_cross":      test_hold_cross();
      "side_registers":  test_side_registers();
      "side_play":       test_side_play();
      "side_spy":        test_side_spy();
      "side_spy_drop":   test_side_spy_drop();
      default:           $fatal(1, "unknown test %s", test_name);
    endcase
    wait_cycles(40);

    foreach (cover_count[name]) $display("  case %s %0d", name, cover_count[name]);
    if (mismatches == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", mismatches);
    $finish;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > 400000) $fatal(1, "cycle watchdog");
  end

endmodule
