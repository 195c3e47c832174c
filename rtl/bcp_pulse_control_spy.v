`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

module bcp_pulse_control_spy (
    input wire clk,
    input wire rst_n,

    input  wire                    rec_valid,
    input  wire [`BCP_BUNCH_W-1:0] rec_bunch,
    input  wire                    take_cycle,
    output wire                    take,
    input  wire                    frame_begin,
    input  wire                    frame_dropped,
    input  wire                    frame_marked,
    input  wire                    frame_end,

    input wire        s_word_valid,
    input wire [63:0] s_spy_word,
    input wire [63:0] s_link_data,

    input  wire        reg_valid,
    input  wire        reg_write,
    input  wire [ 1:0] reg_index,
    input  wire [31:0] reg_wdata,
    output reg         reg_err,
    output reg  [31:0] reg_rdata,

    input  wire                             buf_read,
    input  wire                             buf_frame,
    input  wire [`BCP_PULSE_BUF_ADDR_W-1:0] buf_word,
    input  wire                             buf_high,
    output wire                             buf_err,
    output wire                             buf_reply,
    output wire [                     31:0] buf_rdata
);

  localparam ADDR_W = `BCP_PULSE_BUF_ADDR_W;
  localparam CROSS_W = `BCP_PULSE_CROSSINGS_W;
  localparam SAMPLE_WORDS = `BCP_PULSE_SPY_SAMPLE_WORDS;
  localparam FRAME_WORDS = `BCP_PULSE_SPY_FRAME_WORDS;
  localparam FRAMES = `BCP_PULSE_SPY_FRAME_WORDS / 10;

  localparam [1:0] REG_CTRL = 2'd0;
  localparam [1:0] REG_START = 2'd1;
  localparam [1:0] REG_CROSSINGS = 2'd2;

  reg                     armed_reg;
  reg                     armed_next;
  reg                     matched_reg;
  reg                     matched_next;
  reg                     running_reg;
  reg                     running_next;
  reg                     done_reg;
  reg                     done_next;
  reg                     closed_reg;
  reg                     closed_next;
  reg  [     CROSS_W-1:0] taken_reg;
  reg  [     CROSS_W-1:0] taken_next;
  reg  [     CROSS_W-1:0] count_reg;
  reg  [     CROSS_W-1:0] count_next;
  reg  [     CROSS_W-1:0] frames_reg;
  reg  [     CROSS_W-1:0] frames_next;
  reg  [`BCP_BUNCH_W-1:0] bunch_reg;
  reg  [`BCP_BUNCH_W-1:0] bunch_next;
  reg  [`BCP_BUNCH_W-1:0] start_reg;
  reg  [`BCP_BUNCH_W-1:0] start_next;
  reg  [     CROSS_W-1:0] crossings_reg;
  reg  [     CROSS_W-1:0] crossings_next;

  // sample word writer
  reg                     sample_busy_reg;
  reg                     sample_busy_next;
  reg  [      ADDR_W-1:0] sample_addr_reg;
  reg  [      ADDR_W-1:0] sample_addr_next;
  reg  [             2:0] sample_left_reg;
  reg  [             2:0] sample_left_next;

  // frame word writer
  reg                     frame_busy_reg;
  reg                     frame_busy_next;
  reg  [      ADDR_W-1:0] frame_addr_reg;
  reg  [      ADDR_W-1:0] frame_addr_next;
  reg  [             3:0] frame_word_reg;
  reg  [             3:0] frame_word_next;
  reg                     frame_marked_reg;
  reg                     frame_marked_next;

  // register commands
  wire                    ctrl_write;
  wire                    arm_cmd;
  wire                    stop_cmd;
  wire                    stop_now;
  wire                    arm_ok;

  assign ctrl_write = reg_valid && reg_write && (reg_index == REG_CTRL);
  assign arm_cmd    = ctrl_write && (reg_wdata[1:0] == 2'b01);
  assign stop_cmd   = ctrl_write && (reg_wdata[1:0] == 2'b10);
  assign arm_ok     = arm_cmd && !armed_reg && !running_reg;
  assign stop_now   = stop_cmd;

  always @(*) begin
    reg_err   = 1'b0;
    reg_rdata = 32'd0;
    case (reg_index)
      REG_CTRL: reg_err = reg_write && ((reg_wdata[1:0] == 2'b11) || (arm_cmd && !arm_ok));
      REG_START: begin
        reg_rdata = {20'd0, start_reg};
        reg_err = reg_write && (armed_reg || running_reg || (reg_wdata > {20'd0, `BCP_BUNCH_LAST}));
      end
      REG_CROSSINGS: begin
        reg_rdata = {27'd0, crossings_reg};
        reg_err = reg_write && (armed_reg || running_reg || (reg_wdata == 32'd0)
            || (reg_wdata > {27'd0, `BCP_PULSE_MAX_CROSSINGS}));
      end
      default: begin
        reg_rdata = {4'd0, bunch_reg, 3'd0, count_reg, 5'd0, done_reg, running_reg, armed_reg};
        reg_err   = reg_write;
      end
    endcase
  end

  // capture state
  reg take_now;

  always @(*) begin
    armed_next     = armed_reg;
    matched_next   = matched_reg;
    running_next   = running_reg;
    done_next      = done_reg;
    closed_next    = closed_reg;
    taken_next     = taken_reg;
    count_next     = count_reg;
    frames_next    = frames_reg;
    bunch_next     = bunch_reg;
    start_next     = start_reg;
    crossings_next = crossings_reg;
    take_now       = 1'b0;

    if (reg_valid && reg_write && !reg_err) begin
      case (reg_index)
        REG_START:     start_next = reg_wdata[`BCP_BUNCH_W-1:0];
        REG_CROSSINGS: crossings_next = reg_wdata[CROSS_W-1:0];
        default:       ;
      endcase
    end

    if (arm_ok) begin
      armed_next = 1'b1;
      matched_next = 1'b0;
      done_next = 1'b0;
      closed_next = 1'b0;
      taken_next = {CROSS_W{1'b0}};
      count_next = {CROSS_W{1'b0}};
      frames_next = {CROSS_W{1'b0}};
      bunch_next = {`BCP_BUNCH_W{1'b0}};
    end

    // start crossing, from its record on
    if (rec_valid && armed_reg && !matched_reg && (rec_bunch == start_reg)) begin
      matched_next = 1'b1;
    end

    // a stop ends an armed capture, or closes a running one to new crossings
    if (stop_now && armed_reg) begin
      armed_next   = 1'b0;
      matched_next = 1'b0;
    end
    if (stop_now && running_reg) begin
      closed_next = 1'b1;
    end

    if (take_cycle && !stop_now) begin
      if (matched_reg) begin
        take_now     = 1'b1;
        armed_next   = 1'b0;
        matched_next = 1'b0;
        running_next = 1'b1;
        bunch_next   = start_reg;
        taken_next   = {{(CROSS_W - 1) {1'b0}}, 1'b1};
        closed_next  = (crossings_reg == {{(CROSS_W - 1) {1'b0}}, 1'b1});
      end else if (running_reg && !closed_reg) begin
        take_now    = 1'b1;
        taken_next  = taken_reg + 1'b1;
        closed_next = (taken_reg + 1'b1 == crossings_reg);
      end
    end

    if (frame_begin) begin
      frames_next = frames_reg + 1'b1;
    end

    if (frame_end) begin
      count_next = count_reg + 1'b1;
    end

    // done once every crossing taken has its frame
    if (running_reg && closed_next && (count_next == taken_next)) begin
      running_next = 1'b0;
      done_next    = 1'b1;
    end
  end

  // sample words 11 to 18 cycles after phase 0. A newer crossing cuts the last word of the older
  // after a restart in phase 7, and its flag is cleared. The clear of a second word is never
  // reached, because records are at least seven cycles apart.
  reg              sample_write;
  reg [       1:0] sample_clear;
  reg [ADDR_W-1:0] sample_clear_addr;

  always @(*) begin
    sample_busy_next  = sample_busy_reg;
    sample_addr_next  = sample_addr_reg;
    sample_left_next  = sample_left_reg;
    sample_write      = 1'b0;
    sample_clear      = 2'b00;
    sample_clear_addr = sample_addr_reg + 1'b1;

    if (sample_busy_reg) begin
      sample_write     = s_word_valid;
      sample_addr_next = sample_addr_reg + 1'b1;
      sample_left_next = sample_left_reg - 1'b1;
      sample_busy_next = (sample_left_reg != 3'd0);
    end
    if (take_now) begin
      sample_clear     = {sample_busy_next && (sample_left_reg >= 3'd2), sample_busy_next};
      sample_busy_next = 1'b1;
      sample_addr_next = {taken_reg & {CROSS_W{running_reg}}, 3'd0};
      sample_left_next = 3'd7;
    end
  end

  // frame words 22 to 31 cycles after phase 0 of the slot
  reg frame_write;
  reg drop_now;

  always @(*) begin
    frame_busy_next   = frame_busy_reg;
    frame_addr_next   = frame_addr_reg;
    frame_word_next   = frame_word_reg;
    frame_marked_next = frame_marked_reg;
    frame_write       = 1'b0;
    drop_now          = frame_begin && frame_dropped;

    if (frame_busy_reg) begin
      frame_write     = 1'b1;
      frame_addr_next = frame_addr_reg + 1'b1;
      frame_word_next = frame_word_reg + 1'b1;
      frame_busy_next = (frame_word_reg != 4'd9);
    end
    if (frame_begin && !frame_dropped) begin
      frame_busy_next   = 1'b1;
      frame_addr_next   = {frames_reg, 3'd0} + {2'd0, frames_reg, 1'b0};
      frame_word_next   = 4'd0;
      frame_marked_next = frame_marked;
    end
  end

  // written flags; a word with a clear flag reads as zero
  reg     [SAMPLE_WORDS-1:0] sample_written_reg;
  reg     [SAMPLE_WORDS-1:0] sample_written_next;
  reg     [ FRAME_WORDS-1:0] frame_written_reg;
  reg     [ FRAME_WORDS-1:0] frame_written_next;
  reg     [      FRAMES-1:0] dropped_reg;
  reg     [      FRAMES-1:0] dropped_next;
  integer                    word;
  integer                    frame;

  always @(*) begin
    sample_written_next = sample_written_reg;
    frame_written_next  = frame_written_reg;
    dropped_next        = dropped_reg;

    for (word = 0; word < SAMPLE_WORDS; word = word + 1) begin
      if (sample_busy_reg && ({24'd0, sample_addr_reg} == word)) begin
        sample_written_next[word] = s_word_valid;
      end
      if (sample_clear[0] && ({24'd0, sample_clear_addr} == word)) sample_written_next[word] = 1'b0;
      if (sample_clear[1] && ({24'd0, sample_clear_addr} + 1 == word)) begin
        sample_written_next[word] = 1'b0;
      end
    end

    for (word = 0; word < FRAME_WORDS; word = word + 1) begin
      if (frame_write && ({24'd0, frame_addr_reg} == word)) frame_written_next[word] = 1'b1;
      if (drop_now && ({27'd0, frames_reg} == word / 10)) frame_written_next[word] = 1'b0;
    end

    for (frame = 0; frame < FRAMES; frame = frame + 1) begin
      if (frame_begin && ({27'd0, frames_reg} == frame)) dropped_next[frame] = frame_dropped;
    end
  end

  // buffer reads happen only while no capture runs, so the port is free
  reg              read_reg;
  reg              read_next;
  reg              read_err_reg;
  reg              read_err_next;
  reg              read_frame_reg;
  reg [ADDR_W-1:0] read_word_reg;
  reg              read_high_reg;
  reg              reply_reg;
  reg              reply_high_reg;
  reg              reply_frame_reg;
  reg              reply_written_reg;
  reg              reply_dropped_reg;
  reg              read_written;
  reg              read_dropped;

  // a word address past the end of a buffer reads as never written
  localparam WORDS_SPAN = 1 << ADDR_W;

  wire [WORDS_SPAN-1:0] frame_written_words;
  wire [WORDS_SPAN-1:0] sample_written_words;

  assign frame_written_words  = {{(WORDS_SPAN - FRAME_WORDS) {1'b0}}, frame_written_reg};
  assign sample_written_words = {{(WORDS_SPAN - SAMPLE_WORDS) {1'b0}}, sample_written_reg};

  always @(*) begin
    read_next = buf_read && !running_next;
    read_err_next = buf_read && running_next;
    read_written  = read_frame_reg ? frame_written_words[read_word_reg] :
        sample_written_words[read_word_reg];
    read_dropped = 1'b0;
    for (frame = 0; frame < FRAMES; frame = frame + 1) begin
      if (dropped_reg[frame] && ({24'd0, read_word_reg} == frame * 10 + 9)) begin
        read_dropped = read_frame_reg;
      end
    end
  end

  // memories
  wire [63:0] sample_rdata;
  wire [63:0] frame_rdata;
  wire [63:0] frame_wdata;

  assign frame_wdata = {
    s_link_data[63:33],
    s_link_data[32] || (frame_marked_reg && (frame_word_reg == 4'd9)),
    s_link_data[31:0]
  };

  bcp_ram_1p #(
      .WIDTH (64),
      .DEPTH (`BCP_PULSE_BUF_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_sample_ram (
      .clk  (clk),
      .en   (sample_write || (read_reg && !read_frame_reg)),
      .we   (sample_write),
      .addr (sample_write ? sample_addr_reg : read_word_reg),
      .wdata(s_spy_word),
      .rdata(sample_rdata)
  );

  bcp_ram_1p #(
      .WIDTH (64),
      .DEPTH (`BCP_PULSE_BUF_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_frame_ram (
      .clk  (clk),
      .en   (frame_write || (read_reg && read_frame_reg)),
      .we   (frame_write),
      .addr (frame_write ? frame_addr_reg : read_word_reg),
      .wdata(frame_wdata),
      .rdata(frame_rdata)
  );

  wire [63:0] reply_word;

  assign reply_word = reply_dropped_reg ? 64'h0000_0003_0000_0000 :
      !reply_written_reg ? 64'd0 : reply_frame_reg ? frame_rdata : sample_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg          <= 1'b0;
      matched_reg        <= 1'b0;
      running_reg        <= 1'b0;
      done_reg           <= 1'b0;
      closed_reg         <= 1'b0;
      taken_reg          <= {CROSS_W{1'b0}};
      count_reg          <= {CROSS_W{1'b0}};
      frames_reg         <= {CROSS_W{1'b0}};
      bunch_reg          <= {`BCP_BUNCH_W{1'b0}};
      start_reg          <= {`BCP_BUNCH_W{1'b0}};
      crossings_reg      <= {{(CROSS_W - 1) {1'b0}}, 1'b1};
      sample_busy_reg    <= 1'b0;
      sample_addr_reg    <= {ADDR_W{1'b0}};
      sample_left_reg    <= 3'd0;
      frame_busy_reg     <= 1'b0;
      frame_addr_reg     <= {ADDR_W{1'b0}};
      frame_word_reg     <= 4'd0;
      frame_marked_reg   <= 1'b0;
      sample_written_reg <= {SAMPLE_WORDS{1'b0}};
      frame_written_reg  <= {FRAME_WORDS{1'b0}};
      dropped_reg        <= {FRAMES{1'b0}};
      read_reg           <= 1'b0;
      read_err_reg       <= 1'b0;
      reply_reg          <= 1'b0;
    end else begin
      armed_reg          <= armed_next;
      matched_reg        <= matched_next;
      running_reg        <= running_next;
      done_reg           <= done_next;
      closed_reg         <= closed_next;
      taken_reg          <= taken_next;
      count_reg          <= count_next;
      frames_reg         <= frames_next;
      bunch_reg          <= bunch_next;
      start_reg          <= start_next;
      crossings_reg      <= crossings_next;
      sample_busy_reg    <= sample_busy_next;
      sample_addr_reg    <= sample_addr_next;
      sample_left_reg    <= sample_left_next;
      frame_busy_reg     <= frame_busy_next;
      frame_addr_reg     <= frame_addr_next;
      frame_word_reg     <= frame_word_next;
      frame_marked_reg   <= frame_marked_next;
      sample_written_reg <= sample_written_next;
      frame_written_reg  <= frame_written_next;
      dropped_reg        <= dropped_next;
      read_reg           <= read_next;
      read_err_reg       <= read_err_next;
      reply_reg          <= read_reg;
    end
  end

  // read address and flags need no reset
  always @(posedge clk) begin
    read_frame_reg    <= buf_frame;
    read_word_reg     <= buf_word;
    read_high_reg     <= buf_high;
    reply_high_reg    <= read_high_reg;
    reply_frame_reg   <= read_frame_reg;
    reply_written_reg <= read_written;
    reply_dropped_reg <= read_dropped;
  end

  assign take      = take_now;
  assign buf_err   = read_err_reg;
  assign buf_reply = reply_reg;
  assign buf_rdata = reply_high_reg ? reply_word[63:32] : reply_word[31:0];

endmodule
