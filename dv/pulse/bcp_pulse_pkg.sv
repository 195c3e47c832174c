`timescale 1ns / 1ps

package bcp_pulse_pkg;

  localparam int CHANNELS = 48;
  localparam int BUNCHES = 3564;
  localparam int PLAY_WORDS = 200;
  localparam int SPY_SAMPLE_WORDS = 200;
  localparam int SPY_FRAME_WORDS = 250;
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  // register map
  localparam bit [15:0] ID = 16'h0000;
  localparam bit [15:0] VERSION = 16'h0004;
  localparam bit [15:0] CONTROL = 16'h0008;
  localparam bit [15:0] STATUS = 16'h000C;
  localparam bit [15:0] BUNCH = 16'h0010;
  localparam bit [15:0] TIMING_ERRORS = 16'h0014;
  localparam bit [15:0] COMMIT_TARGET = 16'h0018;
  localparam bit [15:0] COMMIT_CTRL = 16'h001C;
  localparam bit [15:0] COMMIT_STATUS = 16'h0020;
  localparam bit [15:0] ERROR_STATUS = 16'h0024;
  localparam bit [15:0] BAD_CROSSINGS = 16'h0028;
  localparam bit [15:0] MARKED_FRAMES = 16'h002C;
  localparam bit [15:0] DROPPED_FRAMES = 16'h0030;
  localparam bit [15:0] SAMPLE_PHASE = 16'h0034;
  localparam bit [15:0] SCRATCH = 16'h003C;
  localparam bit [15:0] PLAY_CTRL = 16'h0100;
  localparam bit [15:0] PLAY_STATUS = 16'h0104;
  localparam bit [15:0] PLAY_LENGTH = 16'h0108;
  localparam bit [15:0] SPY_CTRL = 16'h0110;
  localparam bit [15:0] SPY_START = 16'h0114;
  localparam bit [15:0] SPY_CROSSINGS = 16'h0118;
  localparam bit [15:0] SPY_STATUS = 16'h011C;
  localparam bit [15:0] CHANNEL_BASE = 16'h1000;
  localparam bit [15:0] PLAY_BUF = 16'h2000;
  localparam bit [15:0] SPY_SAMPLE = 16'h3000;
  localparam bit [15:0] SPY_FRAME = 16'h4000;

  localparam bit [15:0] COEF = 16'h00;
  localparam bit [15:0] PEDESTAL = 16'h04;
  localparam bit [15:0] CALIB = 16'h08;
  localparam bit [15:0] SAT = 16'h0C;
  localparam bit [15:0] CHANNEL_ENABLE = 16'h10;

  localparam bit [31:0] COEF_RESET = 32'h0A55F4C2;
  localparam bit [31:0] SAT_RESET = 32'h0190003C;

  function automatic bit [15:0] channel_reg(int channel, bit [15:0] offset);
    return CHANNEL_BASE + 16'(32 * channel) + offset;
  endfunction

  // xorshift generator, so every simulator draws the same sequence from a seed
  class pulse_rng;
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

  // reflected crc-32 of words 0 to 8, each least significant bit first
  function automatic bit [31:0] frame_crc(bit [63:0] words[10]);
    bit [31:0] crc = 32'hFFFFFFFF;
    for (int w = 0; w < 9; w++) begin
      for (int b = 0; b < 64; b++) begin
        bit feedback = crc[0] ^ words[w][b];
        crc = crc >> 1;
        if (feedback) crc = crc ^ 32'hEDB88320;
      end
    end
    return ~crc;
  endfunction

  // the fixed pulse shape, h(k) for k = -2 to 3
  function automatic int shape(int k);
    case (k)
      -2: return 4;
      -1: return 40;
      0: return 64;
      1: return 44;
      2: return 20;
      3: return 6;
      default: return 0;
    endcase
  endfunction

  // one set of channel tables with SAMPLE_PHASE, as shadow or active copy
  class pulse_tables;
    bit [29:0] coef[CHANNELS];
    bit [18:0] pedestal[CHANNELS];
    bit [11:0] gain[CHANNELS];
    bit [9:0] noise_cut[CHANNELS];
    bit [9:0] sat_low[CHANNELS];
    bit [9:0] sat_high[CHANNELS];
    bit enable[CHANNELS];
    bit [3:0] sample_phase;

    function new();
      for (int c = 0; c < CHANNELS; c++) begin
        coef[c] = COEF_RESET[29:0];
        pedestal[c] = 19'd2656;
        gain[c] = 12'd68;
        noise_cut[c] = 0;
        sat_low[c] = 10'd60;
        sat_high[c] = 10'd400;
        enable[c] = 1;
      end
      sample_phase = 0;
    endfunction

    function pulse_tables copy();
      pulse_tables other = new();
      other.coef = coef;
      other.pedestal = pedestal;
      other.gain = gain;
      other.noise_cut = noise_cut;
      other.sat_low = sat_low;
      other.sat_high = sat_high;
      other.enable = enable;
      other.sample_phase = sample_phase;
      return other;
    endfunction

    function int tap(int channel, int index);
      bit [5:0] field = coef[channel][6*index+:6];
      return int'($signed(field));
    endfunction

    function bit same_coefs(pulse_tables other);
      for (int c = 0; c < CHANNELS; c++) if (coef[c] != other.coef[c]) return 0;
      return 1;
    endfunction
  endclass

  // one local crossing as the sample input and the timing saw it
  class pulse_crossing;
    int index = -1;
    longint p0;
    int bunch;
    bit run_start;
    int sp;
    bit slot_started;
    longint slot_start;
    bit played;
    bit [63:0] word[8];
    bit valid[8];
    bit sof[8];
    bit bad;
    bit bad_missing;
    bit bad_sof;
    bit bad_extra;
    bit bad_shortened;
    bit bad_cut;
    bit bad_phase;
    bit coef_mark;
    pulse_tables tables;
    bit frame_known;
    bit [63:0] frame[10];
    bit frame_marked;
    bit frame_dropped;

    function int sample (int channel);
      if (bad) return 0;
      return int'(word[channel/6][10*(channel%6)+:10]);
    endfunction
  endclass

  typedef struct {
    longint cycle;
    int kind;
    int index;
  } model_event_t;

  localparam int EV_BAD_COUNT = 0;
  localparam int EV_COMMIT_DONE = 1;
  localparam int EV_SPY_RUN = 2;
  localparam int EV_SPY_STORE = 3;

  typedef enum int {
    SPY_IDLE,
    SPY_ARMED,
    SPY_FOUND,
    SPY_RUNNING
  } spy_state_t;

  `include "bcp_pulse_model.svh"

endpackage
