`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

module bcp_pulse_sample (
    input wire clk,
    input wire rst_n,

    input wire [`BCP_WORD_W-1:0] s_sample_data,
    input wire                   s_sample_valid,
    input wire                   s_sample_sof,

    input wire                                 phase_zero,
    input wire                                 run_restart,
    input wire                                 xing_record,
    input wire [`BCP_PULSE_SAMPLE_PHASE_W-1:0] sample_phase,
    input wire                                 phase_change,

    input  wire                              play_enable,
    input  wire [`BCP_PULSE_CROSSINGS_W-1:0] play_length,
    output wire                              play_active,
    input  wire                              play_en,
    input  wire                              play_we,
    input  wire [ `BCP_PULSE_BUF_ADDR_W-1:0] play_addr,
    input  wire [           `BCP_WORD_W-1:0] play_wdata,
    output wire [           `BCP_WORD_W-1:0] play_rdata,

    output wire                               m_word_valid,
    output wire [`BCP_PULSE_WORD_INDEX_W-1:0] m_word_index,
    output wire [     `BCP_PULSE_GROUP_W-1:0] m_word_data,
    output wire                               m_word_run_start,
    output wire                               m_word_prev_bad,
    output wire [            `BCP_WORD_W-1:0] m_spy_word,

    output wire m_bad_valid,
    output wire m_bad,
    output wire m_bad_run_start
);

  localparam WORD_W = `BCP_WORD_W;
  localparam GROUP_W = `BCP_PULSE_GROUP_W;
  localparam PHASE_W = `BCP_PULSE_SAMPLE_PHASE_W;
  localparam INDEX_W = `BCP_PULSE_WORD_INDEX_W;
  localparam ADDR_W = `BCP_PULSE_BUF_ADDR_W;
  localparam DEPTH = `BCP_PULSE_BUF_DEPTH;
  localparam PATTERN_W = `BCP_PULSE_CROSSINGS_W;
  localparam [PHASE_W-1:0] NEXT_PHASE_ZERO = `BCP_WORDS_PER_XING;
  localparam [PHASE_W-1:0] LAST_SLOT_CYCLE = `BCP_WORDS_PER_XING - 1;
  localparam [PHASE_W-1:0] LAST_WORD_CYCLE = `BCP_PULSE_SAMPLE_WORDS - 1;
  localparam [INDEX_W-1:0] LAST_WORD = {INDEX_W{1'b1}};
  localparam [PHASE_W-1:0] PHASE_LIMIT = {PHASE_W{1'b1}};

  // crossings in flight: recorded crossings are at least seven cycles apart and each is needed
  // for twenty cycles after its phase 0, so four entries are enough
  localparam ENTRIES = 4;
  localparam ENTRY_W = 2;
  localparam [ENTRIES-1:0] FIRST_ENTRY = 1;

  // a crossing's words leave from cycle 11 of its phase, and the sequencer loads in cycle 9
  localparam START_LEAD = 9;
  localparam RECORD_LEAD = START_LEAD - `BCP_XING_RECORD_PHASE;
  localparam BAD_LEAD = `BCP_PULSE_BAD_CYCLE - START_LEAD - 1;

  // delay line entry: data, sof, valid, word index, owner entry, in a word cycle of a slot
  localparam TAPS = `BCP_WORDS_PER_XING;
  localparam DELAY = TAPS - 1;
  localparam TAP_SPAN = 1 << PHASE_W;
  localparam DATA_LSB = 0;
  localparam SOF_BIT = GROUP_W;
  localparam VALID_BIT = GROUP_W + 1;
  localparam INDEX_LSB = GROUP_W + 2;
  localparam OWNER_LSB = INDEX_LSB + INDEX_W;
  localparam SLOT_BIT = OWNER_LSB + ENTRY_W;
  localparam LINE_W = SLOT_BIT + 1;

  // local phase
  reg                started_reg;
  reg                started_next;
  reg  [PHASE_W-1:0] phase_reg;
  reg  [PHASE_W-1:0] phase_next;

  wire               restart;
  wire               started_now;
  wire [PHASE_W-1:0] phase_now;

  assign restart     = phase_zero && run_restart;
  assign started_now = started_reg || phase_zero;
  assign phase_now   = phase_zero ? {PHASE_W{1'b0}} : phase_reg;

  // current crossing and its entry
  reg  [        ENTRY_W-1:0] cur_entry_reg;
  reg  [        ENTRY_W-1:0] cur_entry_next;
  reg                        cur_recorded_reg;
  reg                        cur_recorded_next;
  reg                        opened_reg;
  reg                        opened_next;
  reg                        carry_reg;
  reg                        carry_next;

  // per-entry state
  reg  [        ENTRIES-1:0] entry_restart_reg;
  reg  [        ENTRIES-1:0] entry_restart_next;
  reg  [        ENTRIES-1:0] entry_switch_reg;
  reg  [        ENTRIES-1:0] entry_switch_next;
  reg  [        ENTRIES-1:0] entry_played_reg;
  reg  [        ENTRIES-1:0] entry_played_next;
  reg  [        ENTRIES-1:0] entry_opened_reg;
  reg  [        ENTRIES-1:0] entry_opened_next;
  reg  [        ENTRIES-1:0] entry_change_reg;
  reg  [        ENTRIES-1:0] entry_change_next;
  reg  [        ENTRIES-1:0] entry_bad_reg;
  reg  [        ENTRIES-1:0] entry_bad_next;
  reg  [ENTRIES*PHASE_W-1:0] entry_tap_reg;
  reg  [ENTRIES*PHASE_W-1:0] entry_tap_next;

  wire                       recorded_now;
  wire                       change_now;
  wire [        ENTRY_W-1:0] alloc_entry;
  wire                       carry_in;
  wire                       shortened;

  // a record in the cycle of a restarting strobe still belongs to the crossing it ends
  assign recorded_now = cur_recorded_reg || xing_record;
  assign change_now = entry_change_reg[cur_entry_reg] || (xing_record && phase_change);
  assign alloc_entry = recorded_now ? cur_entry_reg + 1'b1 : cur_entry_reg;
  assign carry_in = recorded_now ? change_now : carry_reg;
  assign shortened = restart && started_reg && recorded_now && (phase_reg != NEXT_PHASE_ZERO);

  // sample slot
  reg                  slot_active_reg;
  reg                  slot_active_next;
  reg  [  PHASE_W-1:0] slot_index_reg;
  reg  [  PHASE_W-1:0] slot_index_next;
  reg  [  ENTRY_W-1:0] slot_entry_reg;
  reg  [  ENTRY_W-1:0] slot_entry_next;
  reg                  slot_played_reg;
  reg                  slot_played_next;
  reg  [PATTERN_W-1:0] slot_pattern_reg;
  reg  [PATTERN_W-1:0] slot_pattern_next;
  reg  [PATTERN_W-1:0] pattern_reg;
  reg  [PATTERN_W-1:0] pattern_next;
  reg                  play_active_reg;
  reg                  play_active_next;

  wire                 open_now;
  wire                 in_slot_now;
  wire [  PHASE_W-1:0] index_now;
  wire [  ENTRY_W-1:0] owner_now;
  wire                 played_now;
  wire [PATTERN_W-1:0] pattern_now;
  wire                 cut_bad;
  wire                 play_read;

  assign open_now = started_now && !(opened_reg && !phase_zero) && (phase_now == sample_phase);
  assign in_slot_now = open_now || (slot_active_reg && !restart);
  assign index_now = open_now ? {PHASE_W{1'b0}} : slot_index_reg;
  assign owner_now = !open_now ? slot_entry_reg : phase_zero ? alloc_entry : cur_entry_reg;
  assign played_now = open_now ? play_enable : slot_played_reg;
  assign pattern_now = open_now ? pattern_reg : slot_pattern_reg;
  assign cut_bad = restart && slot_active_reg && (slot_index_reg <= LAST_WORD_CYCLE);
  assign play_read = in_slot_now && played_now && (index_now <= LAST_WORD_CYCLE);

  // playback memory with a written flag per word
  reg  [ DEPTH-1:0] written_reg;
  reg  [ DEPTH-1:0] written_next;
  reg               flag_reg;
  reg               flag_next;

  wire              ram_en;
  wire              ram_we;
  wire [ADDR_W-1:0] ram_addr;
  wire [WORD_W-1:0] ram_rdata;
  wire [WORD_W-1:0] ram_word;

  // the data path has the port, because control refuses buffer access while playing
  assign ram_en = play_read || play_en;
  assign ram_we = !play_read && play_we;
  assign ram_addr = play_read ? {pattern_now, index_now[INDEX_W-1:0]} : play_addr;
  assign ram_word = ram_rdata & {WORD_W{flag_reg}};
  assign play_rdata = ram_word;
  assign play_active = play_active_reg;

  bcp_ram_1p #(
      .WIDTH (WORD_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(play_wdata),
      .rdata(ram_rdata)
  );

  // input register
  reg  [GROUP_W-1:0] in_data_reg;
  reg                in_valid_reg;
  reg                in_sof_reg;
  reg                in_slot_reg;
  reg  [PHASE_W-1:0] in_index_reg;
  reg  [ENTRY_W-1:0] in_entry_reg;
  reg                in_played_reg;

  // slot checks
  wire               in_word_cycle;
  wire               check_bad;
  wire [ LINE_W-1:0] line_in;

  assign in_word_cycle = in_index_reg <= LAST_WORD_CYCLE;
  assign check_bad = in_slot_reg && !in_played_reg &&
      (in_word_cycle ? !in_valid_reg || (in_sof_reg != (in_index_reg == 0)) : in_valid_reg);
  assign line_in = {
    in_slot_reg && in_word_cycle,
    in_entry_reg,
    in_index_reg[INDEX_W-1:0],
    in_played_reg || in_valid_reg,
    in_played_reg ? (in_index_reg == 0) : in_sof_reg && in_valid_reg,
    in_played_reg ? ram_word[GROUP_W-1:0] : in_data_reg
  };

  // bits 63:60 of a port word are ignored
  wire unused_port_bits;

  assign unused_port_bits = &{1'b0, s_sample_data[WORD_W-1:GROUP_W]};

  // alignment delay, tap 0 is the input register itself
  reg [DELAY*LINE_W-1:0] delay_reg;
  wire [TAP_SPAN*LINE_W-1:0] taps;

  // taps past the delay line read as empty, for a sample phase out of range
  assign taps = {{((TAP_SPAN - TAPS) * LINE_W) {1'b0}}, delay_reg, line_in};

  // word sequencer
  reg  [        START_LEAD-1:0] zero_pipe_reg;
  reg  [START_LEAD*ENTRY_W-1:0] zero_entry_pipe_reg;
  reg  [       RECORD_LEAD-1:0] record_pipe_reg;
  reg                           out_active_reg;
  reg                           out_active_next;
  reg  [           INDEX_W-1:0] out_word_reg;
  reg  [           INDEX_W-1:0] out_word_next;
  reg  [           ENTRY_W-1:0] out_entry_reg;
  reg  [           ENTRY_W-1:0] out_entry_next;
  reg  [           PHASE_W-1:0] out_tap_reg;
  reg  [           PHASE_W-1:0] out_tap_next;
  reg  [          BAD_LEAD-1:0] bad_pipe_reg;
  reg  [  BAD_LEAD*ENTRY_W-1:0] bad_entry_pipe_reg;

  wire                          start;
  wire [           ENTRY_W-1:0] start_entry;
  wire [           ENTRY_W-1:0] prev_entry;
  wire [           ENTRY_W-1:0] bad_entry;
  wire [            LINE_W-1:0] tap_line;
  wire                          tap_match;
  wire                          tap_valid;
  reg  [           ENTRIES-1:0] bad_set;

  assign start = zero_pipe_reg[START_LEAD-1] && record_pipe_reg[RECORD_LEAD-1];
  assign start_entry = zero_entry_pipe_reg[(START_LEAD-1)*ENTRY_W+:ENTRY_W];
  assign prev_entry = out_entry_reg - 1'b1;
  assign bad_entry = bad_entry_pipe_reg[(BAD_LEAD-1)*ENTRY_W+:ENTRY_W];
  assign tap_line = taps[out_tap_reg*LINE_W+:LINE_W];
  assign tap_match = tap_line[SLOT_BIT] && (tap_line[OWNER_LSB+:ENTRY_W] == out_entry_reg) &&
      (tap_line[INDEX_LSB+:INDEX_W] == out_word_reg);
  assign tap_valid = tap_match && tap_line[VALID_BIT];

  // outputs
  reg               word_valid_reg;
  reg               word_valid_next;
  reg [INDEX_W-1:0] word_index_reg;
  reg [INDEX_W-1:0] word_index_next;
  reg [GROUP_W-1:0] word_data_reg;
  reg [GROUP_W-1:0] word_data_next;
  reg               word_run_start_reg;
  reg               word_run_start_next;
  reg               word_prev_bad_reg;
  reg               word_prev_bad_next;
  reg [ WORD_W-1:0] spy_word_reg;
  reg [ WORD_W-1:0] spy_word_next;
  reg               bad_valid_reg;
  reg               bad_valid_next;
  reg               bad_reg;
  reg               bad_next;
  reg               bad_run_start_reg;
  reg               bad_run_start_next;

  assign m_word_valid     = word_valid_reg;
  assign m_word_index     = word_index_reg;
  assign m_word_data      = word_data_reg;
  assign m_word_run_start = word_run_start_reg;
  assign m_word_prev_bad  = word_prev_bad_reg;
  assign m_spy_word       = spy_word_reg;
  assign m_bad_valid      = bad_valid_reg;
  assign m_bad            = bad_reg;
  assign m_bad_run_start  = bad_run_start_reg;

  // phase, crossing and slot
  always @(*) begin
    started_next      = started_now;
    phase_next        = (phase_now == PHASE_LIMIT) ? PHASE_LIMIT : phase_now + 1'b1;
    cur_entry_next    = cur_entry_reg;
    cur_recorded_next = cur_recorded_reg || xing_record;
    opened_next       = (opened_reg && !phase_zero) || open_now;
    carry_next        = carry_reg;

    if (phase_zero) begin
      cur_entry_next    = alloc_entry;
      cur_recorded_next = 1'b0;
      carry_next        = carry_in;
    end

    slot_active_next  = in_slot_now && (index_now != LAST_SLOT_CYCLE);
    slot_index_next   = index_now + 1'b1;
    slot_entry_next   = owner_now;
    slot_played_next  = played_now;
    slot_pattern_next = pattern_now;
    pattern_next      = pattern_reg;
    play_active_next  = play_active_reg;

    // the first played slot after a switch plays pattern crossing 0
    if (open_now) begin
      play_active_next = play_enable;
      if (!play_enable) pattern_next = {PATTERN_W{1'b0}};
      else if (pattern_reg + 1'b1 >= play_length) pattern_next = {PATTERN_W{1'b0}};
      else pattern_next = pattern_reg + 1'b1;
    end

    written_next = written_reg;
    if (play_en && play_we && !play_read && (play_addr < `BCP_PULSE_PLAY_WORDS))
      written_next[play_addr] = 1'b1;
    flag_next = flag_reg;
    if (ram_en && !ram_we) flag_next = written_reg[ram_addr];
  end

  // entries
  always @(*) begin
    bad_set = ({ENTRIES{check_bad}} & (FIRST_ENTRY << in_entry_reg)) |
        ({ENTRIES{cut_bad}} & (FIRST_ENTRY << slot_entry_reg)) |
        ({ENTRIES{shortened}} & (FIRST_ENTRY << cur_entry_reg));

    entry_restart_next = entry_restart_reg;
    entry_switch_next = entry_switch_reg;
    entry_played_next = entry_played_reg;
    entry_opened_next = entry_opened_reg;
    entry_change_next = entry_change_reg;
    entry_bad_next = entry_bad_reg | bad_set;
    entry_tap_next = entry_tap_reg;

    if (xing_record && phase_change) entry_change_next[cur_entry_reg] = 1'b1;

    if (phase_zero) begin
      entry_restart_next[alloc_entry] = run_restart;
      entry_switch_next[alloc_entry]  = 1'b0;
      entry_played_next[alloc_entry]  = 1'b0;
      entry_opened_next[alloc_entry]  = 1'b0;
      entry_change_next[alloc_entry]  = 1'b0;
      entry_bad_next[alloc_entry]     = carry_in;
    end

    if (open_now) begin
      entry_switch_next[owner_now] = play_enable != play_active_reg;
      entry_played_next[owner_now] = play_enable;
      entry_opened_next[owner_now] = 1'b1;
      entry_tap_next[owner_now*PHASE_W+:PHASE_W] = LAST_SLOT_CYCLE - sample_phase;
    end
  end

  // word and bad outputs on the fixed schedule
  always @(*) begin
    out_active_next = out_active_reg && (out_word_reg != LAST_WORD);
    out_word_next   = out_word_reg + 1'b1;
    out_entry_next  = out_entry_reg;
    out_tap_next    = out_tap_reg;

    // a later crossing takes over; the words it replaces were cut by its restart
    if (start) begin
      out_active_next = 1'b1;
      out_word_next = {INDEX_W{1'b0}};
      out_entry_next = start_entry;
      out_tap_next    = entry_opened_reg[start_entry] ?
          entry_tap_reg[start_entry*PHASE_W+:PHASE_W] : {PHASE_W{1'b0}};
    end

    word_valid_next = out_active_reg;
    word_index_next = out_active_reg ? out_word_reg : {INDEX_W{1'b0}};
    word_data_next = tap_valid && out_active_reg ? tap_line[DATA_LSB+:GROUP_W] : {GROUP_W{1'b0}};
    word_run_start_next = out_active_reg &&
        (entry_restart_reg[out_entry_reg] || entry_switch_reg[out_entry_reg]);
    word_prev_bad_next  = out_active_reg &&
        (entry_bad_reg[prev_entry] || entry_change_reg[prev_entry]);
    spy_word_next = {WORD_W{1'b0}};
    if (out_active_reg) begin
      spy_word_next[GROUP_W-1:0] = word_data_next;
      spy_word_next[`BCP_PULSE_SPY_VALID_BIT] = tap_valid;
      spy_word_next[`BCP_PULSE_SPY_SOF_BIT] = tap_valid && tap_line[SOF_BIT];
      spy_word_next[`BCP_PULSE_SPY_PLAYED_BIT] = entry_played_reg[out_entry_reg];
    end

    // at sample phase 9 the check of slot cycle 9 lands in this cycle
    bad_valid_next = bad_pipe_reg[BAD_LEAD-1];
    bad_next = bad_valid_next &&
        (entry_bad_reg[bad_entry] || bad_set[bad_entry] || entry_change_reg[bad_entry]);
    bad_run_start_next = bad_valid_next &&
        (entry_restart_reg[bad_entry] || entry_switch_reg[bad_entry]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg        <= 1'b0;
      phase_reg          <= {PHASE_W{1'b0}};
      cur_entry_reg      <= {ENTRY_W{1'b0}};
      cur_recorded_reg   <= 1'b0;
      opened_reg         <= 1'b0;
      carry_reg          <= 1'b0;
      entry_restart_reg  <= {ENTRIES{1'b0}};
      entry_switch_reg   <= {ENTRIES{1'b0}};
      entry_played_reg   <= {ENTRIES{1'b0}};
      entry_opened_reg   <= {ENTRIES{1'b0}};
      entry_change_reg   <= {ENTRIES{1'b0}};
      entry_bad_reg      <= {ENTRIES{1'b0}};
      entry_tap_reg      <= {ENTRIES * PHASE_W{1'b0}};
      slot_active_reg    <= 1'b0;
      slot_index_reg     <= {PHASE_W{1'b0}};
      slot_entry_reg     <= {ENTRY_W{1'b0}};
      slot_played_reg    <= 1'b0;
      slot_pattern_reg   <= {PATTERN_W{1'b0}};
      pattern_reg        <= {PATTERN_W{1'b0}};
      play_active_reg    <= 1'b0;
      written_reg        <= {DEPTH{1'b0}};
      flag_reg           <= 1'b0;
      in_valid_reg       <= 1'b0;
      in_sof_reg         <= 1'b0;
      in_slot_reg        <= 1'b0;
      in_index_reg       <= {PHASE_W{1'b0}};
      in_entry_reg       <= {ENTRY_W{1'b0}};
      in_played_reg      <= 1'b0;
      zero_pipe_reg      <= {START_LEAD{1'b0}};
      record_pipe_reg    <= {RECORD_LEAD{1'b0}};
      out_active_reg     <= 1'b0;
      out_word_reg       <= {INDEX_W{1'b0}};
      out_entry_reg      <= {ENTRY_W{1'b0}};
      out_tap_reg        <= {PHASE_W{1'b0}};
      bad_pipe_reg       <= {BAD_LEAD{1'b0}};
      word_valid_reg     <= 1'b0;
      word_index_reg     <= {INDEX_W{1'b0}};
      word_data_reg      <= {GROUP_W{1'b0}};
      word_run_start_reg <= 1'b0;
      word_prev_bad_reg  <= 1'b0;
      spy_word_reg       <= {WORD_W{1'b0}};
      bad_valid_reg      <= 1'b0;
      bad_reg            <= 1'b0;
      bad_run_start_reg  <= 1'b0;
    end else begin
      started_reg        <= started_next;
      phase_reg          <= phase_next;
      cur_entry_reg      <= cur_entry_next;
      cur_recorded_reg   <= cur_recorded_next;
      opened_reg         <= opened_next;
      carry_reg          <= carry_next;
      entry_restart_reg  <= entry_restart_next;
      entry_switch_reg   <= entry_switch_next;
      entry_played_reg   <= entry_played_next;
      entry_opened_reg   <= entry_opened_next;
      entry_change_reg   <= entry_change_next;
      entry_bad_reg      <= entry_bad_next;
      entry_tap_reg      <= entry_tap_next;
      slot_active_reg    <= slot_active_next;
      slot_index_reg     <= slot_index_next;
      slot_entry_reg     <= slot_entry_next;
      slot_played_reg    <= slot_played_next;
      slot_pattern_reg   <= slot_pattern_next;
      pattern_reg        <= pattern_next;
      play_active_reg    <= play_active_next;
      written_reg        <= written_next;
      flag_reg           <= flag_next;
      in_valid_reg       <= s_sample_valid;
      in_sof_reg         <= s_sample_sof;
      in_slot_reg        <= in_slot_now;
      in_index_reg       <= index_now;
      in_entry_reg       <= owner_now;
      in_played_reg      <= played_now;
      zero_pipe_reg      <= {zero_pipe_reg[START_LEAD-2:0], phase_zero};
      record_pipe_reg    <= {record_pipe_reg[RECORD_LEAD-2:0], xing_record};
      out_active_reg     <= out_active_next;
      out_word_reg       <= out_word_next;
      out_entry_reg      <= out_entry_next;
      out_tap_reg        <= out_tap_next;
      bad_pipe_reg       <= {bad_pipe_reg[BAD_LEAD-2:0], start};
      word_valid_reg     <= word_valid_next;
      word_index_reg     <= word_index_next;
      word_data_reg      <= word_data_next;
      word_run_start_reg <= word_run_start_next;
      word_prev_bad_reg  <= word_prev_bad_next;
      spy_word_reg       <= spy_word_next;
      bad_valid_reg      <= bad_valid_next;
      bad_reg            <= bad_next;
      bad_run_start_reg  <= bad_run_start_next;
    end
  end

  // data and entry tags travel without reset; their qualifiers are reset above
  always @(posedge clk) begin
    in_data_reg         <= s_sample_data[GROUP_W-1:0];
    delay_reg           <= {delay_reg[(DELAY-1)*LINE_W-1:0], line_in};
    zero_entry_pipe_reg <= {zero_entry_pipe_reg[(START_LEAD-1)*ENTRY_W-1:0], alloc_entry};
    bad_entry_pipe_reg  <= {bad_entry_pipe_reg[(BAD_LEAD-1)*ENTRY_W-1:0], start_entry};
  end

endmodule
