`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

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

module tb;
  localparam int BUNCHES = 3564;
  localparam int CHANNELS = 48;
  localparam int ROW_W = 92;

  // reset values of the register header
  localparam bit [31:0] ID_RESET = 32'h42435050;
  localparam bit [31:0] VERSION_RESET = 32'h00010000;
  localparam bit [31:0] COEF_RESET = 32'h0A55F4C2;
  localparam bit [31:0] PEDESTAL_RESET = 32'd2656;
  localparam bit [31:0] CALIB_RESET = 32'd68;
  localparam bit [31:0] SAT_RESET = (32'd400 << 16) | 32'd60;
  localparam bit [31:0] CHANNEL_ENABLE_RESET = 32'd1;
  localparam bit [31:0] PLAY_LENGTH_RESET = 32'd1;
  localparam bit [31:0] SPY_CROSSINGS_RESET = 32'd1;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  bit clk = 0;
  bit rst_n;
  longint cycle;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  logic s_timing_valid, s_timing_bcr, s_timing_ecr, s_timing_accept;
  logic [15:0] s_axil_awaddr, s_axil_araddr;
  logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
  logic [31:0] s_axil_wdata, s_axil_rdata;
  logic [3:0] s_axil_wstrb;
  logic [1:0] s_axil_bresp, s_axil_rresp;
  logic s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready, s_axil_rvalid, s_axil_rready;
  logic phase_zero, run_restart, xing_record, phase_change;
  logic [3:0] sample_phase;
  logic play_enable, play_active, play_en, play_we;
  logic [4:0] play_length;
  logic [7:0] play_addr;
  logic [63:0] play_wdata, play_rdata;
  logic s_word_valid, s_bad_valid, s_bad, s_bad_run_start;
  logic [ 63:0] s_spy_word;
  logic [179:0] filter_coefs;
  logic [233:0] peak_tables;
  logic [ 71:0] calib_gain;
  logic [ 59:0] calib_noise_cut;
  logic [  5:0] calib_enable;
  logic frame_start, frame_marked;
  logic [11:0] frame_bunch;
  logic [63:0] s_link_data;
  logic s_link_valid, s_link_sof;

  bcp_pulse_control dut (.*);

  tb_rng bus_rng;
  tb_rng test_rng;
  tb_rng data_rng;

  `include "bcp_axil_master.svh"

  int mismatches;

  function automatic void fail(string what);
    mismatches++;
    if (mismatches <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // expected behaviour, written from the pulse processor interface specification
  // ---------------------------------------------------------------------------------------------

  typedef bit [ROW_W-1:0] table_t[CHANNELS];

  typedef struct {
    longint p0;
    int bunch;
    bit run_start;
    bit bad;
    bit shortened;
    bit sent;
    bit dropped;
    bit [63:0] words[8];
    bit [7:0] cut;
    bit [63:0] frame[10];
  } xing_t;

  // timing
  bit phase_set;
  int phase;
  bit resync_wanted;
  bit seen;
  bit bcr_bits;
  bit numbered;
  bit restarted;
  int last_bunch;
  longint p0_now;
  bit in_progress_recorded;
  // closed in phase 5, recorded in phase 6 unless a restarting strobe takes that cycle
  bit closed;
  xing_t closed_xing;
  xing_t xings[$];
  longint last_sent_p0;
  bit any_sent;

  // registers
  bit [15:0] timing_errors, bad_count, marked_count, dropped_count;
  bit [3:0] error_status;
  bit [31:0] scratch;
  int target;
  bit armed, pending;
  longint arm_cycle;
  int target_index;
  bit target_known;
  bit [7:0] commits;
  bit [3:0] phase_shadow, phase_active, phase_run;
  bit phase_switch;
  table_t shadow, frozen;
  bit [CHANNELS*ROW_W-1:0] versions[$];
  int version_from[$];
  longint cancel_cycle;

  // playback and spy
  bit play_ctrl;
  bit [4:0] length;
  bit [31:0] hold;
  bit [63:0] play_mem[200];
  bit spy_armed, spy_matched, spy_running, spy_done, spy_closed;
  longint spy_arm_cycle;
  int spy_k, spy_taken, spy_count;
  bit [11:0] spy_bunch, spy_start;
  bit [4:0] spy_crossings;
  int spy_taken_index[$];
  bit [63:0] spy_sample_mem[200];
  bit [63:0] spy_frame_mem[250];

  // accesses in flight
  typedef struct {
    bit write;
    bit [15:0] addr;
    bit [31:0] data;
  } access_t;
  typedef struct {
    bit [1:0] resp;
    bit [31:0] data;
    bit check_data;
    bit [15:0] addr;
  } answer_t;
  bit act_valid;
  access_t act;
  answer_t answers[$];

  int cases[string];
  function automatic void hit(string name);
    if (cases.exists(name)) cases[name]++;
    else cases[name] = 1;
  endfunction

  function automatic bit [ROW_W-1:0] reset_row();
    return {1'b1, 10'd400, 10'd60, 10'd0, 12'd68, 19'd2656, 30'h0a55f4c2};
  endfunction

  function automatic void model_reset();
    phase_set = 0;
    phase = 0;
    resync_wanted = 0;
    seen = 0;
    bcr_bits = 0;
    numbered = 0;
    restarted = 0;
    last_bunch = 0;
    in_progress_recorded = 0;
    closed = 0;
    xings.delete();
    any_sent = 0;
    timing_errors = 0;
    bad_count = 0;
    marked_count = 0;
    dropped_count = 0;
    error_status = 0;
    scratch = 0;
    target = 0;
    armed = 0;
    pending = 0;
    cancel_cycle = -1;
    target_known = 0;
    commits = 0;
    phase_shadow = 0;
    phase_active = 0;
    phase_run = 0;
    phase_switch = 0;
    foreach (shadow[c]) shadow[c] = reset_row();
    versions.delete();
    version_from.delete();
    versions.push_back(packed_table(shadow));
    version_from.push_back(-100);
    play_ctrl = 0;
    length = 1;
    hold = 0;
    foreach (play_mem[i]) play_mem[i] = 0;
    spy_armed = 0;
    spy_matched = 0;
    spy_running = 0;
    spy_done = 0;
    spy_closed = 0;
    spy_taken = 0;
    spy_count = 0;
    spy_bunch = 0;
    spy_start = 0;
    spy_crossings = 1;
    spy_taken_index.delete();
    foreach (spy_sample_mem[i]) spy_sample_mem[i] = 0;
    foreach (spy_frame_mem[i]) spy_frame_mem[i] = 0;
    act_valid = 0;
    answers.delete();
  endfunction

  function automatic bit [CHANNELS*ROW_W-1:0] packed_table(table_t t);
    bit [CHANNELS*ROW_W-1:0] flat;
    foreach (t[c]) flat[c*ROW_W+:ROW_W] = t[c];
    return flat;
  endfunction

  // the tables in force for output crossing n
  function automatic int version_for(int n);
    int best = 0;
    foreach (versions[v]) if (version_from[v] <= n) best = v;
    return best;
  endfunction

  function automatic bit coef_changed(int v);
    for (int c = 0; c < CHANNELS; c++) begin
      if (versions[v][c*ROW_W+:30] != versions[v-1][c*ROW_W+:30]) return 1;
    end
    return 0;
  endfunction

  function automatic bit marked(int n);
    for (int k = n - 4; k <= n + 3; k++) if (k >= 0 && k < xings.size() && xings[k].bad) return 1;
    for (int k = n - 3; k <= n + 3; k++)
    if (k >= 0 && k < xings.size() && xings[k].run_start) return 1;
    // a coefficient change marks T - 1 and T
    foreach (version_from[v]) begin
      if (v > 0 && (n == version_from[v] || n == version_from[v] - 1) && coef_changed(v)) return 1;
    end
    return 0;
  endfunction

  function automatic int count_up(int value);
    return (value == 16'hFFFF) ? value : value + 1;
  endfunction

  function automatic bit shadowed(bit [15:0] a);
    return a == 16'h0034 || (a[15:12] == 4'h1 && a[11:5] < CHANNELS && a[4:2] <= 4);
  endfunction

  function automatic int table_word(bit [15:0] a);
    return a[11:3];
  endfunction

  // answer to a control or channel access in its handshake cycle, and its effect
  function automatic answer_t control_access(access_t x);
    answer_t r;
    bit [15:0] a = x.addr;
    r.resp = OKAY;
    r.data = 0;
    r.check_data = !x.write;
    if (a[15:12] == 4'h1) begin
      int c = a[10:5];
      bit [ROW_W-1:0] row;
      if (a[11] || c >= CHANNELS || a[4:2] > 4) begin
        r.resp = SLVERR;
        return r;
      end
      row = shadow[c];
      case (a[4:2])
        0: r.data = {2'd0, row[29:0]};
        1: r.data = {13'd0, row[48:30]};
        2: r.data = {6'd0, row[70:61], 4'd0, row[60:49]};
        3: r.data = {6'd0, row[90:81], 6'd0, row[80:71]};
        default: r.data = {31'd0, row[91]};
      endcase
      if (x.write) begin
        if (pending) begin
          r.resp = SLVERR;
          hit("shadow_refused");
          return r;
        end
        case (a[4:2])
          0: row[29:0] = x.data[29:0];
          1: row[48:30] = x.data[18:0];
          2: begin
            row[60:49] = x.data[11:0];
            row[70:61] = x.data[25:16];
          end
          3: begin
            row[80:71] = x.data[9:0];
            row[90:81] = x.data[25:16];
          end
          default: row[91] = x.data[0];
        endcase
        shadow[c] = row;
      end
      return r;
    end
    if (a[15:8] != 0) begin
      r.resp = SLVERR;
      hit("unmapped");
      return r;
    end
    case (a[7:0])
      8'h00:   r.data = ID_RESET;
      8'h04:   r.data = VERSION_RESET;
      8'h08:   r.data = 0;
      8'h0C:   r.data = {29'd0, pending, armed, phase_set};
      8'h10:   r.data = last_bunch;
      8'h14:   r.data = timing_errors;
      8'h18:   r.data = target;
      8'h1C:   r.data = 0;
      8'h20:   r.data = {16'd0, commits, 6'd0, pending, armed};
      8'h24:   r.data = error_status;
      8'h28:   r.data = bad_count;
      8'h2C:   r.data = marked_count;
      8'h30:   r.data = dropped_count;
      8'h34:   r.data = phase_shadow;
      8'h3C:   r.data = scratch;
      default: r.resp = SLVERR;
    endcase
    if (!x.write) return r;
    case (a[7:0])
      8'h00, 8'h04, 8'h0C, 8'h10, 8'h20: r.resp = SLVERR;
      8'h08:                             if (x.data[0]) resync_wanted = 1;
      8'h14:                             timing_errors = 0;
      8'h18:                             if (pending) r.resp = SLVERR;
 else target = x.data[11:0];
      8'h1C: begin
        case (x.data[1:0])
          2'b01: begin
            int ahead = (target - last_bunch + BUNCHES) % BUNCHES;
            if (pending || !phase_set || target > 3563 || ahead < 2) begin
              r.resp = SLVERR;
              hit("arm_refused");
            end else begin
              armed = 1;
              pending = 1;
              arm_cycle = cycle;
              frozen = shadow;
              hit("arm");
            end
          end
          2'b10: begin
            if (armed) begin
              armed        = 0;
              pending      = 0;
              cancel_cycle = cycle;
              hit("cancel");
            end else if (pending) begin
              r.resp = SLVERR;
              hit("cancel_refused");
            end
          end
          2'b11:   r.resp = SLVERR;
          default: ;
        endcase
      end
      8'h24:                             error_status &= ~x.data[3:0];
      8'h28:                             bad_count = 0;
      8'h2C:                             marked_count = 0;
      8'h30:                             dropped_count = 0;
      8'h34: begin
        if (pending || x.data > 9) r.resp = SLVERR;
        else phase_shadow = x.data[3:0];
      end
      8'h3C:                             scratch = x.data;
      default:                           ;
    endcase
    return r;
  endfunction

  function automatic bit deferred(bit [15:0] a);
    return (a[15:8] == 8'h01 && (a[7:0] == 8'h00 || a[7:0] == 8'h04 || a[7:0] == 8'h08 ||
        a[7:4] == 4'h1)) || (a[15:12] == 4'h2 && a[11:3] < 200) ||
        (a[15:12] == 4'h3 && a[11:3] < 200) || (a[15:12] == 4'h4 && a[11:3] < 250);
  endfunction

  // playback and spy accesses, in the cycle after the handshake
  function automatic answer_t act_access(access_t x);
    answer_t r;
    bit [15:0] a = x.addr;
    bit busy = play_ctrl || play_active;
    int word = a[11:3];
    r.resp = OKAY;
    r.data = 0;
    r.check_data = !x.write;
    case (a[15:12])
      4'h2: begin
        if (busy) begin
          r.resp = SLVERR;
          hit("play_buffer_refused");
        end else if (!x.write) r.data = a[2] ? play_mem[word][63:32] : play_mem[word][31:0];
        else if (!a[2]) hold = x.data;
        else play_mem[word] = {x.data, hold};
        return r;
      end
      4'h3, 4'h4: begin
        bit [63:0] value = (a[15:12] == 4'h3) ? spy_sample_mem[word] : spy_frame_mem[word];
        if (x.write || spy_running) begin
          r.resp = SLVERR;
          if (!x.write) hit("spy_read_refused");
        end else r.data = a[2] ? value[63:32] : value[31:0];
        return r;
      end
      default: ;
    endcase
    case (a[7:0])
      8'h00: begin
        r.data = play_ctrl;
        if (x.write) play_ctrl = x.data[0];
      end
      8'h04: begin
        r.data = play_active;
        if (x.write) r.resp = SLVERR;
      end
      8'h08: begin
        r.data = length;
        if (busy || (x.write && (x.data == 0 || x.data > 25))) r.resp = SLVERR;
        else if (x.write) length = x.data[4:0];
      end
      8'h10: begin
        if (x.write) begin
          case (x.data[1:0])
            2'b11:   r.resp = SLVERR;
            2'b01: begin
              if (spy_armed || spy_running) r.resp = SLVERR;
              else begin
                spy_armed = 1;
                spy_matched = 0;
                spy_arm_cycle = cycle;
                spy_done = 0;
                spy_count = 0;
                spy_taken = 0;
                spy_bunch = 0;
                spy_closed = 0;
                spy_taken_index.delete();
                hit("spy_arm");
              end
            end
            2'b10: begin
              if (spy_armed) begin
                spy_armed   = 0;
                spy_matched = 0;
                hit("spy_stop_armed");
              end else if (spy_running) begin
                spy_closed = 1;
                hit("spy_stop_running");
              end
            end
            default: ;
          endcase
        end
      end
      8'h14: begin
        r.data = spy_start;
        if (x.write) begin
          if (spy_armed || spy_running || x.data > 3563) r.resp = SLVERR;
          else spy_start = x.data[11:0];
        end
      end
      8'h18: begin
        r.data = spy_crossings;
        if (x.write) begin
          if (spy_armed || spy_running || x.data == 0 || x.data > 25) r.resp = SLVERR;
          else spy_crossings = x.data[4:0];
        end
      end
      8'h1C: begin
        r.data = {4'd0, spy_bunch, 3'd0, 5'(spy_count), 5'd0, spy_done, spy_running, spy_armed};
        if (x.write) r.resp = SLVERR;
      end
      default: r.resp = SLVERR;
    endcase
    return r;
  endfunction

  // bench side of the other units: sample words, bad flags and the frame builder
  bit drive_word_valid;
  bit [63:0] drive_spy_word;
  bit drive_bad_valid, drive_bad, drive_run;
  int bad_per_mille = 30;
  int switch_per_mille = 10;
  longint frame_start_seen[$];
  bit [63:0] link_words[$];

  function automatic int youngest(longint c, int first, int last);
    for (int m = xings.size() - 1; m >= 0; m--) begin
      if (c >= xings[m].p0 + first && c <= xings[m].p0 + last) return m;
      if (xings[m].p0 + last < c - 40) break;
    end
    return -1;
  endfunction

  function automatic bit [ROW_W-1:0] row_of(int n, int channel);
    bit [ROW_W-1:0] row;
    int v = version_for(n);
    row = versions[v][channel*ROW_W+:ROW_W];
    return row;
  endfunction

  // row buses of the cycle
  function automatic void check_buses(longint c);
    int m;
    int w;
    m = youngest(c, 11, 18);
    if (m >= 0) begin
      w = int'(c - xings[m].p0 - 11);
      for (int j = 0; j < 6; j++) begin
        bit [ROW_W-1:0] row = row_of(m - 2, 6 * w + j);
        if (filter_coefs[30*j+:30] !== row[29:0]) begin
          fail($sformatf(
               "filter_coefs lane %0d of crossing %0d group %0d: %h, expected %h",
               j,
               m,
               w,
               filter_coefs[30*j+:30],
               row[29:0]
               ));
        end
      end
    end
    m = youngest(c, 15, 22);
    if (m >= 0) begin
      w = int'(c - xings[m].p0 - 15);
      for (int j = 0; j < 6; j++) begin
        bit [ROW_W-1:0] row = row_of(m - 3, 6 * w + j);
        if (peak_tables[39*j+:39] !== {row[90:81], row[80:71], row[48:30]}) begin
          fail($sformatf("peak_tables lane %0d of crossing %0d group %0d", j, m, w));
        end
      end
    end
    m = youngest(c, 16, 23);
    if (m >= 0) begin
      w = int'(c - xings[m].p0 - 16);
      for (int j = 0; j < 6; j++) begin
        bit [ROW_W-1:0] row = row_of(m - 3, 6 * w + j);
        if (calib_gain[12*j+:12] !== row[60:49]) fail($sformatf("calib_gain crossing %0d", m));
      end
    end
    m = youngest(c, 19, 26);
    if (m >= 0) begin
      w = int'(c - xings[m].p0 - 19);
      for (int j = 0; j < 6; j++) begin
        bit [ROW_W-1:0] row = row_of(m - 3, 6 * w + j);
        if (calib_noise_cut[10*j+:10] !== row[70:61]) begin
          fail($sformatf(
               "noise_cut crossing %0d group %0d lane %0d: %0d, expected %0d",
               m,
               w,
               j,
               calib_noise_cut[10*j+:10],
               row[70:61]
               ));
        end
      end
    end
    m = youngest(c, 20, 27);
    if (m >= 0) begin
      w = int'(c - xings[m].p0 - 20);
      for (int j = 0; j < 6; j++) begin
        bit [ROW_W-1:0] row = row_of(m - 3, 6 * w + j);
        if (calib_enable[j] !== row[91]) fail($sformatf("calib_enable crossing %0d", m));
      end
    end
  endfunction

  // one cycle of the model: check the outputs of cycle c, then move to c + 1
  function automatic void model_step(longint c, bit strobe, bit bcr, bit handshake, access_t x);
    bit restart = strobe && (!phase_set || resync_wanted);
    bit running = phase_set || restart;
    int ph = restart ? 0 : phase;
    bit rec_now;
    bit stop_now;
    bit change_now;
    answer_t r;

    // the record closed in the cycle before, which a restarting strobe drops
    rec_now = 0;
    if (closed) begin
      closed = 0;
      if (restart) begin
        hit("record_dropped");
        if (armed && closed_xing.bunch == target && c >= arm_cycle + 2) hit("target_dropped");
        if (spy_armed && !spy_matched && c >= spy_arm_cycle + 1 && closed_xing.bunch == spy_start)
          hit("spy_start_dropped");
      end else begin
        rec_now = 1;
        xings.push_back(closed_xing);
        in_progress_recorded = 1;
        numbered = 1;
        last_bunch = closed_xing.bunch;
        // the commit target is the first crossing with that bunch number recorded from H + 2
        if (armed && c >= arm_cycle + 2 && closed_xing.bunch == target) begin
          armed = 0;
          target_known = 1;
          target_index = xings.size() - 1;
          versions.push_back(packed_table(frozen));
          version_from.push_back(target_index);
          phase_switch = 1;
          hit("commit_target");
        end
        if (spy_armed && !spy_matched && c >= spy_arm_cycle + 1 && closed_xing.bunch == spy_start)
        begin
          spy_matched = 1;
          spy_k = xings.size() - 1;
        end
      end
    end

    // outputs of the cycle
    if ((phase_zero !== (running && ph == 0)) || (run_restart !== restart)) begin
      fail($sformatf(
           "phase_zero %b run_restart %b, expected %b %b",
           phase_zero,
           run_restart,
           running && ph == 0,
           restart
           ));
    end
    if (xing_record !== rec_now) fail($sformatf("xing_record %b", xing_record));
    // phase_change comes with the target's record
    change_now = rec_now && pending && target_known && xings.size() - 1 == target_index &&
        phase_shadow != phase_run;
    if (phase_change !== change_now) fail($sformatf("phase_change %b", phase_change));
    if (phase_set && sample_phase !== ((running && ph == 0 && phase_switch) ? phase_shadow :
                                       phase_run)) begin
      fail($sformatf("sample_phase %0d", sample_phase));
    end
    check_buses(c);

    // register accesses see the state of their cycle, events of the cycle come after them
    stop_now = act_valid && act.write && act.addr == 16'h0110 && act.data[1:0] == 2'b10;
    if (act_valid) begin
      r = act_access(act);
      r.addr = act.addr;
      answers.push_back(r);
      act_valid = 0;
    end
    if (handshake) begin
      if (deferred(x.addr)) begin
        act_valid = 1;
        act = x;
      end else begin
        r = control_access(x);
        r.addr = x.addr;
        answers.push_back(r);
      end
    end

    for (int m = xings.size() - 1; m >= 0 && xings[m].p0 + 40 >= c; m--) begin
      // slot decisions are made when the slot's crossing is nineteen cycles old
      if (xings[m].p0 + 20 == c) begin
        bit want = m >= 3 && (!any_sent || xings[m].p0 - last_sent_p0 >= 10);
        if (frame_start !== want) fail($sformatf("frame_start %b of crossing %0d", frame_start, m));
        if (want && frame_bunch !== 12'(xings[m-3].bunch)) begin
          fail($sformatf("frame_bunch %0d, expected %0d", frame_bunch, xings[m-3].bunch));
        end
        xings[m].sent = want;
        xings[m].dropped = m >= 3 && !want;
        if (want) begin
          last_sent_p0 = xings[m].p0;
          any_sent = 1;
        end
        if (xings[m].dropped) hit("slot_dropped");
        if (xings[m].bad) begin
          bad_count = count_up(bad_count);
          error_status[1] = 1;
        end
      end
      if (xings[m].p0 + 21 == c && xings[m].sent && frame_marked !== marked(m - 3)) begin
        fail($sformatf("frame_marked %b of crossing %0d", frame_marked, m - 3));
      end
      if (xings[m].p0 + 22 == c && xings[m].sent && marked(m - 3)) begin
        marked_count = count_up(marked_count);
        error_status[2] = 1;
        hit("marked");
      end
      if (xings[m].p0 + 22 == c && xings[m].dropped) begin
        dropped_count   = count_up(dropped_count);
        error_status[3] = 1;
      end
      // commit completion, when word 9 of the target's frame leaves
      if (pending && target_known && m == target_index + 3 && xings[m].p0 + 31 == c) begin
        pending = 0;
        target_known = 0;
        commits++;
        hit("commit_done");
      end
      // spy: take at 10 cycles after phase 0, store the frame three slots later
      if (xings[m].p0 + 10 == c) begin
        if (!stop_now && spy_matched && spy_k == m) begin
          spy_matched = 0;
          spy_armed   = 0;
          spy_running = 1;
          spy_bunch   = spy_start;
          spy_taken   = 1;
          spy_taken_index.push_back(m);
          spy_closed = spy_crossings == 1;
        end else if (!stop_now && spy_running && !spy_closed) begin
          spy_taken_index.push_back(m);
          spy_taken++;
          spy_closed = spy_taken == spy_crossings;
        end
      end
      if (xings[m].p0 + 31 == c && spy_running && m >= 3 && spy_count < spy_taken_index.size() &&
          spy_taken_index[spy_count] == m - 3) begin
        int i = spy_count;
        int x = m - 3;
        for (int w = 0; w < 8; w++) spy_sample_mem[8*i+w] = xings[x].cut[w] ? 0 : xings[x].words[w];
        for (int j = 0; j < 10; j++) spy_frame_mem[10*i+j] = xings[m].sent ? xings[m].frame[j] : 0;
        if (xings[m].sent && marked(x)) spy_frame_mem[10*i+9][32] = 1;
        if (xings[m].dropped) spy_frame_mem[10*i+9][33:32] = 2'b11;
        spy_count++;
        hit(xings[m].dropped ? "spy_dropped_frame" : "spy_frame");
      end
    end
    if (spy_running && spy_closed && spy_count == spy_taken) begin
      spy_running = 0;
      spy_done = 1;
      hit("spy_done");
    end


    // timing of the cycle
    if (restart) begin
      if (phase_set && in_progress_recorded && phase >= 7 && phase <= 9) begin
        xings[$].shortened = 1;
        xings[$].bad = 1;
        hit($sformatf("shortened_%0d", phase));
      end
      if (phase_set && phase > 0) hit($sformatf("restart_phase_%0d", phase));
      seen = 0;
      bcr_bits = 0;
      restarted = 1;
      resync_wanted = 0;
    end
    if (running) begin
      if (ph == 0) begin
        p0_now = c;
        in_progress_recorded = 0;
        if (phase_switch) begin
          phase_run = phase_shadow;
          phase_switch = 0;
        end
      end
      if (strobe) begin
        seen = 1;
        bcr_bits |= bcr;
        if (!restart && ph != 0) begin
          timing_errors   = count_up(timing_errors);
          error_status[0] = 1;
          hit("stray");
        end
      end
      if (ph == 5) begin
        xing_t n;
        bit bcr_error = bcr_bits && numbered && last_bunch != 3563 && !restarted;
        n.p0 = p0_now;
        n.bunch = (bcr_bits || !numbered) ? 0 : (last_bunch + 1) % BUNCHES;
        n.run_start = restarted || xings.size() == 0 || data_rng.chance(switch_per_mille);
        n.bad = data_rng.chance(bad_per_mille);
        n.shortened = 0;
        n.sent = 0;
        n.dropped = 0;
        n.cut = 0;
        foreach (n.words[w]) n.words[w] = data_rng.next();
        if (!seen) begin
          timing_errors   = count_up(timing_errors);
          error_status[0] = 1;
          hit("missing");
        end
        if (bcr_error) begin
          timing_errors   = count_up(timing_errors);
          error_status[0] = 1;
          hit("bcr_error");
        end
        closed = 1;
        closed_xing = n;
        restarted = 0;
        seen = 0;
        bcr_bits = 0;
        if (cancel_cycle == c && n.bunch == target) hit("cancel_at_record");
      end
      phase_set = 1;
      phase = (ph + 1) % 10;
    end
    if (handshake && x.write && x.addr == 16'h0008 && x.data[0]) resync_wanted = 1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // drivers and monitor
  // ---------------------------------------------------------------------------------------------

  int strobe_offset;
  bit strobes_on;
  int missing_per_mille;
  int stray_per_mille;
  int bcr_per_mille;
  bit [63:0] bench_play_mem[256];
  bit [255:0] bench_play_written;
  int active_delay;
  bit play_enable_line[$];

  always @(posedge clk) begin
    access_t x;
    bit handshake;
    bit strobe;
    answer_t a;
    bit [1:0] resp;
    strobe = s_timing_valid;
    if (!rst_n) begin
      model_reset();
    end else begin
      handshake = 0;
      if (s_axil_awvalid && s_axil_awready) begin
        handshake = 1;
        x.write = 1;
        x.addr = {s_axil_awaddr[15:2], 2'b00};
        x.data = s_axil_wdata;
      end else if (s_axil_arvalid && s_axil_arready) begin
        handshake = 1;
        x.write = 0;
        x.addr = {s_axil_araddr[15:2], 2'b00};
        x.data = 0;
      end
      model_step(cycle, strobe, s_timing_bcr, handshake, x);

      // a response is checked against the answer of its access
      if ((s_axil_bvalid && s_axil_bready) || (s_axil_rvalid && s_axil_rready)) begin
        if (answers.size() == 0) fail("response without an access");
        else begin
          a = answers.pop_front();
          resp = s_axil_bvalid ? s_axil_bresp : s_axil_rresp;
          if (resp !== a.resp) fail($sformatf("response %b, expected %b", resp, a.resp));
          else if (a.check_data && a.resp == OKAY && s_axil_rvalid && s_axil_rdata !== a.data) begin
            fail($sformatf("read data %h, expected %h (%h)", s_axil_rdata, a.data, a.addr));
          end
        end
      end
    end
  end

  // drive the inputs of each cycle from the model's crossings
  always @(posedge clk) begin
    longint c;
    int m;
    int w;
    int k;
    int slot;
    #1;
    c = cycle;
    s_timing_valid = strobes_on && (c % 10 == strobe_offset) &&
        !test_rng.chance(missing_per_mille) || (strobes_on && test_rng.chance(stray_per_mille));
    s_timing_bcr = s_timing_valid && test_rng.chance(bcr_per_mille);
    s_timing_ecr = s_timing_valid && test_rng.chance(100);
    s_timing_accept = s_timing_valid && test_rng.chance(100);

    s_word_valid = 0;
    s_spy_word = 0;
    m = youngest(c, 11, 18);
    if (rst_n && m >= 0) begin
      w = int'(c - xings[m].p0 - 11);
      s_word_valid = 1;
      s_spy_word = xings[m].words[w];
      // the older crossing's last words are cut by the newer one
      if (m > 0 && c >= xings[m-1].p0 + 11 && c <= xings[m-1].p0 + 18) begin
        xings[m-1].cut[c-xings[m-1].p0-11] = 1;
        hit("word_cut");
      end
    end
    s_bad_valid = 0;
    s_bad = 0;
    s_bad_run_start = 0;
    m = youngest(c, 20, 20);
    if (rst_n && m >= 0) begin
      s_bad_valid = 1;
      s_bad = xings[m].bad;
      s_bad_run_start = xings[m].run_start;
    end

    // frame builder: ten words from two cycles after frame_start
    s_link_valid = 0;
    s_link_sof   = 0;
    s_link_data  = 0;
    if (!rst_n) frame_start_seen.delete();
    if (frame_start && rst_n) frame_start_seen.push_back(c);
    while (frame_start_seen.size() > 0 && frame_start_seen[0] + 11 < c) begin
      void'(frame_start_seen.pop_front());
    end
    if (rst_n && frame_start_seen.size() > 0 && c >= frame_start_seen[0] + 2) begin
      k = int'(c - frame_start_seen[0] - 2);
      slot = youngest(frame_start_seen[0], 20, 20);
      s_link_valid = 1;
      s_link_sof = k == 0;
      s_link_data = data_rng.next();
      if (k == 9) s_link_data[63:32] = 0;
      if (slot >= 0) xings[slot].frame[k] = s_link_data;
    end

    // playback memory of the sample unit, and its active flag a few cycles behind PLAY_CTRL
    play_enable_line.push_back(play_enable);
    while (play_enable_line.size() > active_delay) play_active = play_enable_line.pop_front();
  end

  always @(posedge clk) begin
    if (!rst_n) bench_play_written <= 0;
    else if (play_en && play_we) begin
      bench_play_mem[play_addr] <= play_wdata;
      bench_play_written[play_addr] <= 1;
    end
    if (play_en && !play_we)
      play_rdata <= bench_play_written[play_addr] ? bench_play_mem[play_addr] : 0;
  end

  // ---------------------------------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic write(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    axi_write(18'(addr), data, resp);
  endtask

  task automatic read(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axi_read(18'(addr), data, resp);
  endtask

  task automatic apply_reset(int cycles = 3);
    @(posedge clk);
    #1 rst_n = 0;
    wait_cycles(cycles);
    #1 rst_n = 1;
  endtask

  function automatic bit [15:0] channel_addr(int c, int field);
    return 16'h1000 + 16'(32 * c + 4 * field);
  endfunction

  function automatic bit [31:0] random_field_value();
    case (test_rng.range(
        0, 3
    ))
      0: return 32'hFFFFFFFF;
      1: return 32'h0;
      2: return 32'hFFFFF000;
      default: return 32'(test_rng.next());
    endcase
  endfunction

  task automatic test_reset_values();
    bit [31:0] data;
    bit [15:0] addr[$] = '{
        16'h0000,
        16'h0004,
        16'h0008,
        16'h000C,
        16'h0010,
        16'h0014,
        16'h0018,
        16'h001C,
        16'h0020,
        16'h0024,
        16'h0028,
        16'h002C,
        16'h0030,
        16'h0034,
        16'h003C,
        16'h0100,
        16'h0104,
        16'h0108,
        16'h0110,
        16'h0114,
        16'h0118,
        16'h011C
    };
    // the header's values, checked here against the model's
    if (reset_row() != {1'b1, SAT_RESET[25:16], SAT_RESET[9:0], CALIB_RESET[25:16],
                        CALIB_RESET[11:0], PEDESTAL_RESET[18:0], COEF_RESET[29:0]}) begin
      fail("bench reset row differs from the header");
    end
    foreach (addr[i]) read(addr[i], data);
    for (int c = 0; c < CHANNELS; c++) for (int f = 0; f < 5; f++) read(channel_addr(c, f), data);
    read(16'h2000, data);
    read(16'h3000, data);
    read(16'h47CC, data);
    strobes_on = 1;
    wait_cycles(200);
    read(16'h000C, data);
    read(16'h0010, data);
  endtask

  // an access presented in the first cycle after reset
  task automatic test_first_cycle();
    bit [31:0] data;
    bit [ 1:0] resp;
    for (int i = 0; i < 6; i++) begin
      @(posedge clk);
      #1 rst_n = 0;
      wait_cycles(2);
      rst_n <= 1;
      @(posedge clk);
      case (i % 3)
        0: axi_read(18'h01000, data, resp);
        1: axi_write(18'h01004, 32'hFFFFF000, resp);
        default: axi_read(18'h00000, data, resp);
      endcase
      if (resp !== OKAY) fail("access in the first cycle after reset refused");
      wait_cycles(test_rng.range(0, 30));
    end
  endtask

  task automatic test_map();
    bit [31:0] data;
    repeat (400) begin
      bit [15:0] a = 16'(test_rng.range(0, 16'h4FFF)) & 16'hFFFC;
      if (test_rng.chance(500)) a = 16'(test_rng.range(0, 16'h0140)) & 16'hFFFC;
      if (test_rng.chance(500)) write(a, random_field_value());
      else read(a, data);
    end
  endtask

  task automatic test_table_rows();
    bit [31:0] data;
    strobes_on = 1;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int f = 0; f < 5; f++) begin
        write(channel_addr(c, f), random_field_value());
        read(channel_addr(c, f), data);
      end
    end
    commit(test_rng.range(3, 8));
    wait_cycles(400);
  endtask

  // arm a commit a few crossings ahead and wait for it
  task automatic commit(int ahead);
    bit [31:0] bunch;
    bit [31:0] data;
    read(16'h0010, bunch);
    write(16'h0018, (bunch + ahead) % BUNCHES);
    write(16'h001C, 1);
    repeat (ahead * 10 + 80) begin
      read(16'h0020, data);
      if (!data[1]) break;
    end
  endtask

  task automatic random_table_write();
    int c = test_rng.range(0, CHANNELS - 1);
    int f = test_rng.range(0, 4);
    if (test_rng.chance(100)) write(16'h0034, test_rng.range(0, 11));
    else write(channel_addr(c, f), random_field_value());
  endtask

  task automatic test_commit();
    bit [31:0] data;
    strobes_on = 1;
    wait_cycles(60);
    repeat (25) begin
      int ahead = test_rng.range(1, 6);
      repeat (test_rng.range(0, 4)) random_table_write();
      read(16'h0010, data);
      write(16'h0018, (data + ahead) % BUNCHES);
      write(16'h001C, test_rng.chance(100) ? 2 : 1);
      // hammer the shadow and the commit registers until done
      repeat (test_rng.range(
          20, 80
      )) begin
        case (test_rng.range(
            0, 5
        ))
          0: random_table_write();
          1: write(16'h001C, test_rng.range(0, 3));
          2: read(16'h0020, data);
          3: read(16'h000C, data);
          default: wait_cycles(test_rng.range(0, 12));
        endcase
      end
    end
  endtask

  // CANCEL written back to back across the target's record, to reach its last cycle
  task automatic test_cancel_edge();
    bit [31:0] data;
    strobes_on = 1;
    wait_cycles(60);
    repeat (60) begin
      write(16'h0034, test_rng.range(0, 9));
      read(16'h0010, data);
      write(16'h0018, (data + test_rng.range(2, 3)) % BUNCHES);
      write(16'h001C, 1);
      // start the CANCEL a few cycles before the target's record fires in phase 5
      begin
        int start = test_rng.range(0, 4);
        repeat (80) begin
          if (!armed || ((last_bunch + 1) % BUNCHES == target && phase == start)) break;
          @(posedge clk);
        end
      end
      write(16'h001C, 2);
      repeat (60) begin
        read(16'h0020, data);
        if (!data[1]) break;
      end
    end
  endtask

  task automatic test_resync();
    bit [31:0] data;
    strobes_on = 1;
    bcr_per_mille = 20;
    wait_cycles(60);
    repeat (40) begin
      write(16'h0008, 1);
      strobe_offset = test_rng.range(0, 9);
      wait_cycles(test_rng.range(5, 60));
      if (test_rng.chance(300)) write(16'h0034, test_rng.range(0, 9));
      if (test_rng.chance(200)) commit(test_rng.range(2, 4));
      read(16'h0030, data);
      read(16'h0014, data);
      read(16'h0028, data);
      read(16'h002C, data);
      read(16'h0024, data);
      if (test_rng.chance(300)) write(16'h0024, test_rng.next());
    end
  endtask

  // a resync whose restarting strobe comes in phase 6, with the strobes held off over the write
  task automatic resync_in_phase6();
    strobes_on = 0;
    write(16'h0008, 1);
    strobe_offset = int'((p0_now + 6) % 10);
    strobes_on = 1;
  endtask

  task automatic require(string names[$]);
    foreach (names[i])
      if (!cases.exists(names[i])) fail($sformatf("case %s not reached", names[i]));
  endtask

  task automatic test_resync_phase6();
    bit [31:0] data;
    bit [31:0] bunch;
    strobes_on = 1;
    bad_per_mille = 100;
    wait_cycles(60);
    repeat (20) begin
      resync_in_phase6();
      wait_cycles(test_rng.range(5, 50));
      read(16'h0010, data);
      read(16'h0028, data);
      read(16'h0030, data);
    end

    // every crossing ended in phase 6 for a while, so nothing is recorded
    repeat (5) begin
      resync_in_phase6();
      wait_cycles(test_rng.range(0, 3));
    end
    wait_cycles(50);

    // the target crossing or the spy's start crossing is dropped and the next one takes its place
    repeat (8) begin
      int ahead = test_rng.range(6, 8);
      if (test_rng.chance(300)) write(16'h0034, test_rng.range(0, 9));
      if (test_rng.chance(500)) random_table_write();
      write(16'h0118, test_rng.range(1, 4));
      read(16'h0010, bunch);
      write(16'h0114, (bunch + ahead) % BUNCHES);
      write(16'h0018, (bunch + ahead) % BUNCHES);
      write(16'h001C, 1);
      write(16'h0110, 1);
      repeat (200) begin
        if (last_bunch == (target + BUNCHES - 1) % BUNCHES) break;
        @(posedge clk);
      end
      resync_in_phase6();
      if (test_rng.chance(250)) write(16'h001C, 2);
      repeat (100) begin
        read(16'h0020, data);
        if (!data[1]) break;
      end
      repeat (100) begin
        read(16'h011C, data);
        if (data[2] || !(data[0] || data[1])) break;
      end
      if (data[0]) write(16'h0110, 2);
      for (int i = 0; i < 32; i++) read(16'h3000 + 16'(4 * i), data);
      for (int i = 0; i < 40; i++) read(16'h4000 + 16'(4 * i), data);
    end
    require('{"restart_phase_6", "record_dropped", "target_dropped", "spy_start_dropped",
            "commit_target", "spy_frame"});
  endtask

  task automatic test_errors();
    bit [31:0] data;
    strobes_on = 1;
    missing_per_mille = 50;
    stray_per_mille = 20;
    bcr_per_mille = 30;
    bad_per_mille = 200;
    repeat (300) begin
      case (test_rng.range(
          0, 6
      ))
        0: write(16'h0014, 0);
        1: write(16'h0028, 0);
        2: write(16'h002C, 0);
        3: write(16'h0024, test_rng.next());
        default: read(16'h0014 + 16'(4 * test_rng.range(0, 7)), data);
      endcase
      wait_cycles(test_rng.range(0, 20));
    end
  endtask

  task automatic spy_capture(bit with_stop, int resync_per_mille = 30, bit short_only = 0);
    bit [31:0] data;
    bit [31:0] bunch;
    read(16'h0010, bunch);
    write(16'h0114, (bunch + test_rng.range(1, 6)) % BUNCHES);
    write(16'h0118, test_rng.range(1, 25));
    write(16'h0110, 1);
    if (with_stop) begin
      wait_cycles(test_rng.range(0, 120));
      write(16'h0110, 2);
    end
    repeat (400) begin
      read(16'h011C, data);
      if (data[2] || !(data[0] || data[1])) break;
      if (test_rng.chance(50)) write(16'h0110, 1);
      if (test_rng.chance(50)) read(16'h3000 + 16'(8 * test_rng.range(0, 199)), data);
      // a restart in phase 6 or 7 shortens the crossing in progress
      if (test_rng.chance(resync_per_mille)) begin
        write(16'h0008, 1);
        strobe_offset = short_only ? (strobe_offset + test_rng.range(6, 7)) % 10 :
            test_rng.range(0, 9);
      end
    end
    for (int i = 0; i < 200; i++) begin
      if (test_rng.chance(300)) continue;
      read(16'h3000 + 16'(8 * i), data);
      read(16'h3004 + 16'(8 * i), data);
    end
    for (int i = 0; i < 250; i++) begin
      if (test_rng.chance(300)) continue;
      read(16'h4000 + 16'(8 * i), data);
      read(16'h4004 + 16'(8 * i), data);
    end
  endtask

  task automatic test_spy();
    strobes_on = 1;
    bad_per_mille = 100;
    wait_cycles(60);
    repeat (6) spy_capture(test_rng.chance(400));
    apply_reset();
    strobe_offset = test_rng.range(0, 9);
    wait_cycles(40);
    spy_capture(0);
  endtask

  // captures that a short crossing cuts, over words of a full capture
  task automatic test_spy_cut();
    strobes_on = 1;
    wait_cycles(60);
    spy_capture(0, 0);
    repeat (8) spy_capture(0, 300, 1);
  endtask

  task automatic test_play();
    bit [31:0] data;
    strobes_on = 1;
    repeat (300) begin
      int word = test_rng.range(0, 199);
      case (test_rng.range(
          0, 9
      ))
        0: write(16'h0100, test_rng.chance(300));
        1: write(16'h0108, test_rng.range(0, 31));
        2: read(16'h0108, data);
        3: read(16'h0104, data);
        4, 5: write(16'h2000 + 16'(8 * word + 4 * test_rng.range(0, 1)), test_rng.next());
        default: read(16'h2000 + 16'(8 * word + 4 * test_rng.range(0, 1)), data);
      endcase
      if (test_rng.chance(20)) active_delay = test_rng.range(1, 15);
    end
  endtask

  task automatic test_random(int operations);
    bit [31:0] data;
    strobes_on = 1;
    bcr_per_mille = 5;
    missing_per_mille = 5;
    stray_per_mille = 3;
    repeat (operations) begin
      case (test_rng.range(
          0, 12
      ))
        0: begin
          write(16'h0008, 1);
          strobe_offset = test_rng.range(0, 9);
        end
        1: commit(test_rng.range(2, 5));
        2: random_table_write();
        3: spy_capture(test_rng.chance(300));
        4: write(16'h0100, test_rng.chance(300));
        5: write(16'h2004 + 16'(8 * test_rng.range(0, 199)), test_rng.next());
        6: read(16'h0014 + 16'(4 * test_rng.range(0, 10)), data);
        7: write(16'h0014 + 16'(4 * test_rng.range(0, 10)), test_rng.next());
        8:
        if (test_rng.chance(50)) begin
          apply_reset();
          strobe_offset = test_rng.range(0, 9);
        end
        default: wait_cycles(test_rng.range(0, 40));
      endcase
    end
  endtask

  // resets of one cycle at random points of traffic with bad crossings, a commit, a capture or
  // playback under way, and an access presented in the first cycle after each
  task automatic test_reset_one_cycle(int operations);
    bit [31:0] data;
    bit [31:0] bunch;
    bit [ 1:0] resp;
    strobes_on = 1;
    bad_per_mille = 150;
    missing_per_mille = 5;
    repeat (operations) begin
      wait_cycles(test_rng.range(20, 60));
      case (test_rng.range(
          0, 4
      ))
        0: begin
          read(16'h0010, bunch);
          write(16'h0018, (bunch + test_rng.range(2, 5)) % BUNCHES);
          write(16'h001C, 1);
        end
        1: random_table_write();
        2: begin
          read(16'h0010, bunch);
          write(16'h0114, (bunch + test_rng.range(1, 3)) % BUNCHES);
          write(16'h0118, test_rng.range(1, 25));
          write(16'h0110, 1);
        end
        3: write(16'h0100, 1);
        default: ;
      endcase
      wait_cycles(test_rng.range(0, 40));
      apply_reset(1);
      strobe_offset = test_rng.range(0, 9);
      case (test_rng.range(
          0, 3
      ))
        0: axi_read(18'h01000, data, resp);
        1: axi_write(18'h01004, 32'(test_rng.next()), resp);
        2: axi_write(18'h0003C, 32'(test_rng.next()), resp);
        default: axi_read(18'h00020, data, resp);
      endcase
      if (resp !== OKAY) fail("access in the first cycle after reset refused");
    end
  endtask

  initial begin
    int seed;
    int operations;
    string test_name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ops=%d", operations)) operations = 300;
    bus_rng = new(64'(seed) * 5 + 1);
    test_rng = new(64'(seed) * 5 + 2);
    data_rng = new(64'(seed) * 5 + 3);
    mismatches = 0;
    strobes_on = 0;
    strobe_offset = test_rng.range(0, 9);
    missing_per_mille = 0;
    stray_per_mille = 0;
    bcr_per_mille = 0;
    active_delay = 3;
    play_active = 0;
    play_rdata = 0;
    cycle = 0;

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
    wait_cycles(4);
    #1 rst_n = 1;

    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "reset_values":    test_reset_values();
      "first_cycle":     test_first_cycle();
      "map":             test_map();
      "table_rows":      test_table_rows();
      "commit":          test_commit();
      "resync":          test_resync();
      "resync_phase6":   test_resync_phase6();
      "cancel_edge":     test_cancel_edge();
      "errors":          test_errors();
      "spy":             test_spy();
      "spy_cut":         test_spy_cut();
      "play":            test_play();
      "random":          test_random(operations);
      "reset_one_cycle": test_reset_one_cycle(operations);
      default:           $fatal(1, "unknown test %s", test_name);
    endcase
    wait_cycles(60);

    foreach (cases[name]) $display("  case %s %0d", name, cases[name]);
    if (answers.size() != 0) fail("accesses without a response");
    if (mismatches == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", mismatches);
    $finish;
  end

  // the cycle watchdog
  initial begin
    #(10 * 3000000);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
