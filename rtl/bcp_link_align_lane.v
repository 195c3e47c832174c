`include "bcp_defines.vh"

module bcp_link_align_lane #(
    parameter DEPTH      = 128,
    parameter ADDR_W     = 7,
    parameter DESC_DEPTH = 16,
    parameter DESC_W     = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                    s_valid,
    input wire [ `BCP_WORD_W-1:0] s_data,
    input wire                    s_first,
    input wire                    s_last,
    input wire [`BCP_BUNCH_W-1:0] s_tag,
    input wire                    s_crc_ok,
    input wire                    s_bcn_ok,
    input wire                    s_abort,
    input wire                    s_lock_lost,

    input wire                    enable,
    input wire                    input_open,
    input wire [      ADDR_W-1:0] occupancy_limit,
    input wire                    flush,
    input wire                    release_start,
    input wire                    release_last,
    input wire [`BCP_BUNCH_W-1:0] release_bunch,

    output wire [`BCP_WORD_W-1:0] m_data,
    output wire [ `BCP_LST_W-1:0] m_status,

    input  wire        counters_clear,
    output wire [15:0] tag_errors,
    output wire [15:0] underflows,
    output wire [15:0] overflows,
    output wire [15:0] aborts,
    output wire        error
);

  localparam COUNT_W = 16;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [`BCP_BUNCH_W-1:0] BUNCHES = `BCP_BUNCH_LAST + 1'b1;
  localparam signed [`BCP_BUNCH_W:0] HALF_AHEAD = 13'sd1781;
  localparam signed [`BCP_BUNCH_W:0] HALF_BEHIND = -13'sd1783;

  // buffer pointers
  reg         [      ADDR_W-1:0] wr_ptr_reg;
  reg         [      ADDR_W-1:0] wr_ptr_next;
  reg         [      ADDR_W-1:0] rd_ptr_reg;
  reg         [      ADDR_W-1:0] rd_ptr_next;
  reg                            discard_reg;
  reg                            discard_next;
  reg         [      ADDR_W-1:0] occupancy_reg;
  reg         [      ADDR_W-1:0] occupancy_next;

  // frame descriptors
  reg         [`BCP_BUNCH_W-1:0] desc_tag        [0:DESC_DEPTH-1];
  reg                            desc_crc_ok     [0:DESC_DEPTH-1];
  reg                            desc_bcn_ok     [0:DESC_DEPTH-1];
  reg         [      DESC_W-1:0] desc_head_reg;
  reg         [      DESC_W-1:0] desc_head_next;
  reg         [      DESC_W-1:0] desc_tail_reg;
  reg         [      DESC_W-1:0] desc_tail_next;
  reg         [        DESC_W:0] desc_count_reg;
  reg         [        DESC_W:0] desc_count_next;
  reg         [`BCP_BUNCH_W-1:0] head_tag_reg;
  reg         [`BCP_BUNCH_W-1:0] head_tag_next;

  // release state
  reg                            active_reg;
  reg                            active_next;
  reg                            restart_reg;
  reg                            restart_next;
  reg         [  `BCP_LST_W-1:0] status_reg;
  reg         [  `BCP_LST_W-1:0] status_next;
  reg                            word_ok_reg;

  // counters
  reg         [     COUNT_W-1:0] tag_errors_reg;
  reg         [     COUNT_W-1:0] underflows_reg;
  reg         [     COUNT_W-1:0] overflows_reg;
  reg         [     COUNT_W-1:0] aborts_reg;
  reg                            error_reg;

  wire signed [  `BCP_BUNCH_W:0] tag_delta;
  wire        [ `BCP_WORD_W-1:0] ram_rd_data;
  wire        [`BCP_BUNCH_W-1:0] tag_reduced;

  reg                            head_valid;
  reg                            head_equal;
  reg                            head_newer;
  reg                            match;
  reg                            start_missing;
  reg                            start_dropped;
  reg                            tag_error;
  reg                            read_now;
  reg                            word_ok;
  reg                            underflow;
  reg                            continuing;
  reg                            overflow;
  reg                            external_empty;
  reg                            cut;
  reg                            empty_now;
  reg                            write;
  reg                            start;
  reg                            word_valid;
  reg                            word_abort;
  reg                            word_lock_lost;
  reg                            push;
  reg                            pop;

  function [COUNT_W-1:0] count_next;
    input [COUNT_W-1:0] count;
    input event_now;
    input clear;
    begin
      if (clear) count_next = {{(COUNT_W - 1) {1'b0}}, event_now};
      else if (event_now && count != COUNT_MAX) count_next = count + 1'b1;
      else count_next = count;
    end
  endfunction

  assign tag_delta   = $signed({1'b0, head_tag_reg}) - $signed({1'b0, release_bunch});
  assign tag_reduced = (s_tag >= BUNCHES) ? s_tag - BUNCHES : s_tag;

  // a closed input keeps the lane empty and silent
  always @(*) begin
    start          = release_start && enable;
    word_valid     = s_valid && input_open;
    word_abort     = s_abort && input_open;
    word_lock_lost = s_lock_lost && input_open;
  end

  // release decision and reads
  always @(*) begin
    head_valid    = (desc_count_reg != {(DESC_W + 1) {1'b0}}) && !flush;
    head_equal    = (tag_delta == 0);
    head_newer    = (tag_delta > 0 && tag_delta <= HALF_AHEAD) || (tag_delta <= HALF_BEHIND);
    match         = start && head_valid && head_equal;
    start_missing = start && (!head_valid || (!head_equal && head_newer));
    start_dropped = start && head_valid && !head_equal && !head_newer;
    tag_error     = start && head_valid && !head_equal;

    read_now      = match || active_reg;
    word_ok       = read_now && (occupancy_reg != {ADDR_W{1'b0}});
    underflow     = read_now && !word_ok;
    continuing    = match || (active_reg && !release_last);
  end

  // emptying and writes
  // A word 0 arriving in the cycle the buffer is emptied is kept, so a frame that starts at
  // the flush is not lost. Reads in that cycle still see the buffer as it was.
  always @(*) begin
    overflow       = word_valid && (s_first || !discard_reg) && !flush && !start_dropped && !underflow &&
                     (occupancy_reg >= occupancy_limit);
    external_empty = flush || word_lock_lost || word_abort || overflow;
    cut = continuing && word_ok && external_empty;
    empty_now = external_empty || start_dropped || underflow || !input_open;

    write = word_valid && (s_first || !(discard_reg || empty_now));
    push = write && s_first;
    pop = active_reg && release_last && word_ok;
    discard_next = (discard_reg || empty_now) && !write;
    wr_ptr_next = wr_ptr_reg + write;
    rd_ptr_next = empty_now ? wr_ptr_reg : rd_ptr_reg + word_ok;
    occupancy_next = empty_now ? {{(ADDR_W - 1) {1'b0}}, write} : occupancy_reg + write - word_ok;

    if (empty_now) begin
      desc_head_next  = desc_tail_reg;
      desc_tail_next  = desc_tail_reg + push;
      desc_count_next = {{DESC_W{1'b0}}, push};
    end else begin
      desc_head_next  = desc_head_reg + pop;
      desc_tail_next  = desc_tail_reg + push;
      desc_count_next = desc_count_reg + push - pop;
    end

    // tag of the next head, so the release compares two registers
    if (push && desc_head_next == desc_tail_reg) head_tag_next = tag_reduced;
    else head_tag_next = desc_tag[desc_head_next];

    active_next  = continuing && word_ok && !cut;

    // a disabled lane keeps restart, so the release that enables it reports RESTART
    restart_next = restart_reg && !start;
    if (external_empty && !cut && !(start && flush)) restart_next = 1'b1;
    if (!enable) restart_next = 1'b1;
  end

  // status byte of the current release
  always @(*) begin
    status_next = status_reg;
    if (release_start) begin
      status_next                   = {`BCP_LST_W{1'b0}};
      status_next[`BCP_LST_PRESENT] = match;
      status_next[`BCP_LST_MISSING] = start_missing;
      status_next[`BCP_LST_DROPPED] = start_dropped;
      status_next[`BCP_LST_RESTART] = start && (restart_reg || flush || start_dropped);
    end
    if (underflow || cut) begin
      status_next[`BCP_LST_UNDERFLOW] = 1'b1;
      status_next[`BCP_LST_RESTART]   = 1'b1;
    end
    if (pop) begin
      status_next[`BCP_LST_CRC_OK] = desc_crc_ok[desc_head_reg];
      status_next[`BCP_LST_BCN_OK] = desc_bcn_ok[desc_head_reg];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg     <= {ADDR_W{1'b0}};
      occupancy_reg  <= {ADDR_W{1'b0}};
      rd_ptr_reg     <= {ADDR_W{1'b0}};
      discard_reg    <= 1'b1;
      desc_head_reg  <= {DESC_W{1'b0}};
      desc_tail_reg  <= {DESC_W{1'b0}};
      desc_count_reg <= {(DESC_W + 1) {1'b0}};
      active_reg     <= 1'b0;
      restart_reg    <= 1'b0;
      status_reg     <= {`BCP_LST_W{1'b0}};
      word_ok_reg    <= 1'b0;
      tag_errors_reg <= {COUNT_W{1'b0}};
      underflows_reg <= {COUNT_W{1'b0}};
      overflows_reg  <= {COUNT_W{1'b0}};
      aborts_reg     <= {COUNT_W{1'b0}};
      error_reg      <= 1'b0;
    end else begin
      wr_ptr_reg     <= wr_ptr_next;
      occupancy_reg  <= occupancy_next;
      rd_ptr_reg     <= rd_ptr_next;
      discard_reg    <= discard_next;
      desc_head_reg  <= desc_head_next;
      desc_tail_reg  <= desc_tail_next;
      desc_count_reg <= desc_count_next;
      active_reg     <= active_next;
      restart_reg    <= restart_next;
      status_reg     <= status_next;
      word_ok_reg    <= word_ok;
      tag_errors_reg <= count_next(tag_errors_reg, tag_error, counters_clear);
      underflows_reg <= count_next(underflows_reg, underflow || cut, counters_clear);
      overflows_reg  <= count_next(overflows_reg, overflow, counters_clear);
      aborts_reg     <= count_next(aborts_reg, word_abort, counters_clear);
      error_reg      <= tag_error | underflow | cut | overflow | word_abort;
    end
  end

  // descriptor entries, written before they are read
  always @(posedge clk) begin
    head_tag_reg <= head_tag_next;
    if (push) begin
      desc_tag[desc_tail_reg]    <= tag_reduced;
      desc_crc_ok[desc_tail_reg] <= 1'b0;
      desc_bcn_ok[desc_tail_reg] <= 1'b0;
    end
    if (write && s_last) begin
      desc_crc_ok[desc_tail_reg-1'b1] <= s_crc_ok;
      desc_bcn_ok[desc_tail_reg-1'b1] <= s_bcn_ok;
    end
  end

  bcp_ram_1r1w #(
      .WIDTH (`BCP_WORD_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en  (read_now),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  assign m_data     = word_ok_reg ? ram_rd_data : {`BCP_WORD_W{1'b0}};
  assign m_status   = status_reg;
  assign tag_errors = tag_errors_reg;
  assign underflows = underflows_reg;
  assign overflows  = overflows_reg;
  assign aborts     = aborts_reg;
  assign error      = error_reg;

endmodule
