`include "bcp_defines.vh"

module bcp_readout_pipe_copy #(
    parameter LANES  = 1,
    parameter SERIAL = 0
) (
    input wire clk,
    input wire rst_n,

    // row write, wins the ram port
    input wire                  wr_valid,
    input wire [`BCP_SEQ_W-1:0] wr_seq,

    // slices of one kept accept, a slice count per lane
    input wire                              acc_valid,
    input wire [            `BCP_EVQ_W-1:0] acc_slot,
    input wire [            `BCP_SEQ_W-1:0] acc_first,
    input wire [LANES*`BCP_SLICE_CNT_W-1:0] acc_count,
    input wire [      `BCP_SLICE_CNT_W-1:0] acc_void,

    // one row address for the memories of every lane
    output wire [     LANES-1:0] ram_en,
    output wire [`BCP_ROW_W-1:0] ram_addr,

    output wire [           LANES-1:0] m_copy_valid,
    output wire [      `BCP_EVQ_W-1:0] m_copy_slot,
    output wire [`BCP_SLICE_CNT_W-1:0] m_copy_index,
    output wire                        m_copy_empty
);

  localparam ROWS = 1 << `BCP_ROW_W;
  localparam CNT_W = `BCP_SLICE_CNT_W;
  localparam COUNTS_W = LANES * CNT_W;
  localparam REC_W = `BCP_EVQ_W + `BCP_SEQ_W + 3 * CNT_W + COUNTS_W;
  localparam READY_DEPTH = 8;
  localparam DEF_DEPTH = `BCP_EVQ_DEPTH;
  localparam DEF_ADDR_W = `BCP_EVQ_W;

  // row state
  reg     [            ROWS-1:0] written_reg;
  reg     [            ROWS-1:0] written_next;
  reg     [      `BCP_SEQ_W-1:0] last_seq_reg;
  reg     [      `BCP_SEQ_W-1:0] expected_seq_reg;
  reg                            any_written_reg;
  reg                            settle_valid_reg;
  reg     [      `BCP_SEQ_W-1:0] settle_seq_reg;
  reg     [      `BCP_SEQ_W-1:0] gap;
  reg     [      `BCP_ROW_W-1:0] row_distance;

  // accept split into a ready prefix and a deferred rest
  reg     [`BCP_SLICE_CNT_W-1:0] acc_walk;
  reg     [      `BCP_SEQ_W-1:0] acc_lag;
  reg     [`BCP_SLICE_CNT_W-1:0] settled_count;
  reg     [`BCP_SLICE_CNT_W-1:0] void_count;
  reg     [`BCP_SLICE_CNT_W-1:0] ready_count;
  reg                            imm_push;
  reg                            def_push;
  reg     [           REC_W-1:0] def_rec;

  // ready records, oldest at entry 0
  reg     [     READY_DEPTH-1:0] ready_valid_reg;
  reg     [     READY_DEPTH-1:0] ready_valid_next;
  reg     [      `BCP_EVQ_W-1:0] ready_slot_reg     [0:READY_DEPTH-1];
  reg     [      `BCP_EVQ_W-1:0] ready_slot_next    [0:READY_DEPTH-1];
  reg     [      `BCP_SEQ_W-1:0] ready_seq_reg      [0:READY_DEPTH-1];
  reg     [      `BCP_SEQ_W-1:0] ready_seq_next     [0:READY_DEPTH-1];
  reg     [      `BCP_SEQ_W-1:0] ready_seq_plus_reg [0:READY_DEPTH-1];
  reg     [      `BCP_SEQ_W-1:0] ready_seq_plus_next[0:READY_DEPTH-1];
  reg     [`BCP_SLICE_CNT_W-1:0] ready_index_reg    [0:READY_DEPTH-1];
  reg     [`BCP_SLICE_CNT_W-1:0] ready_index_next   [0:READY_DEPTH-1];
  reg     [`BCP_SLICE_CNT_W-1:0] ready_end_reg      [0:READY_DEPTH-1];
  reg     [`BCP_SLICE_CNT_W-1:0] ready_end_next     [0:READY_DEPTH-1];
  reg     [        COUNTS_W-1:0] ready_counts_reg   [0:READY_DEPTH-1];
  reg     [        COUNTS_W-1:0] ready_counts_next  [0:READY_DEPTH-1];
  reg     [`BCP_SLICE_CNT_W-1:0] ready_void_reg     [0:READY_DEPTH-1];
  reg     [`BCP_SLICE_CNT_W-1:0] ready_void_next    [0:READY_DEPTH-1];
  reg     [     READY_DEPTH-1:0] ready_phase_reg;
  reg     [     READY_DEPTH-1:0] ready_phase_next;
  reg                            ready_any;
  /* verilator lint_off UNUSEDSIGNAL */
  reg                            imm_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [     READY_DEPTH-1:0] pick_reg;
  reg     [     READY_DEPTH-1:0] pick_next;

  // next copy of each ready record
  reg     [           LANES-1:0] entry_lanes        [0:READY_DEPTH-1];
  reg     [     READY_DEPTH-1:0] entry_last_lane;
  reg     [     READY_DEPTH-1:0] entry_done;
  reg     [     READY_DEPTH-1:0] entry_void;
  reg     [             LANES:0] plan;

  // pick for the next cycle
  reg     [     READY_DEPTH-1:0] moves;
  reg     [     READY_DEPTH-1:0] leaves;
  reg     [     READY_DEPTH-1:0] after_valid;
  reg     [      `BCP_SEQ_W-1:0] after_seq          [0:READY_DEPTH-1];
  reg     [     READY_DEPTH-1:0] hold_wins;
  reg     [     READY_DEPTH-1:0] after_wins;
  reg     [     READY_DEPTH-1:0] after_pick;
  reg                            closing;
  reg                            hold_later;
  reg                            after_later;

  // queue update
  reg                            shifted;
  reg                            placed;

  wire    [           REC_W-1:0] def_head;
  wire                           def_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           def_full;
  wire    [        DEF_ADDR_W:0] def_stored;
  reg     [      `BCP_SEQ_W-1:0] def_lag;
  reg     [      `BCP_SEQ_W-1:0] copy_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [      `BCP_EVQ_W-1:0] def_slot;
  wire    [      `BCP_SEQ_W-1:0] def_first;
  wire    [`BCP_SLICE_CNT_W-1:0] def_first_index;
  wire    [`BCP_SLICE_CNT_W-1:0] def_count;
  wire    [        COUNTS_W-1:0] def_lane_counts;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`BCP_SLICE_CNT_W-1:0] def_void;
  /* verilator lint_on UNUSEDSIGNAL */

  // copy selection
  reg     [`BCP_SLICE_CNT_W-1:0] def_cursor_reg;
  reg     [`BCP_SLICE_CNT_W-1:0] def_cursor_next;
  reg                            def_phase_reg;
  reg                            def_phase_next;
  reg     [             LANES:0] def_plan;
  reg                            def_last_lane;
  reg     [           LANES-1:0] def_lanes;
  reg     [      `BCP_SEQ_W-1:0] def_seq;
  reg                            def_ready;
  reg                            take_imm;
  reg                            take_def;
  reg                            def_pop;
  reg                            pick_any;
  reg     [      `BCP_SEQ_W-1:0] pick_seq;
  reg     [      `BCP_EVQ_W-1:0] pick_slot;
  reg     [`BCP_SLICE_CNT_W-1:0] pick_index;
  reg     [           LANES-1:0] pick_lanes;
  reg                            pick_void;
  reg     [      `BCP_EVQ_W-1:0] copy_slot;
  reg     [`BCP_SLICE_CNT_W-1:0] copy_index;
  reg                            copy_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  reg                            copy_void;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                            imm_hit;
  reg                            def_hit;
  reg                            read_hit;
  reg     [      `BCP_ROW_W-1:0] read_row;
  reg     [           LANES-1:0] copy_lanes;

  reg                            copy_valid_reg;
  reg     [           LANES-1:0] copy_lanes_reg;
  reg     [      `BCP_EVQ_W-1:0] copy_slot_reg;
  reg     [`BCP_SLICE_CNT_W-1:0] copy_index_reg;
  reg                            copy_empty_reg;

  reg     [           LANES-1:0] ram_en_next;
  reg     [      `BCP_ROW_W-1:0] ram_addr_next;

  integer                        row;
  integer                        lane;
  integer                        entry;
  integer                        other;

  // lanes read by a copy, and on top whether it ends its crossing (serial
  // lanes take a copy cycle each, lane 0 first)
  function [LANES:0] copy_plan;
    input [`BCP_SLICE_CNT_W-1:0] index;
    input [COUNTS_W-1:0] counts;
    input phase;
    reg [LANES-1:0] wanted;
    integer k;
    begin
      for (k = 0; k < LANES; k = k + 1) begin
        wanted[k] = index < counts[k*CNT_W+:CNT_W];
      end
      copy_plan = {(LANES + 1) {1'b0}};
      if (SERIAL == 0) begin
        copy_plan[LANES-1:0] = wanted;
        copy_plan[LANES] = 1'b1;
      end else if (phase || !wanted[0]) begin
        copy_plan[LANES-1] = 1'b1;
        copy_plan[LANES]   = 1'b1;
      end else begin
        copy_plan[0] = 1'b1;
        copy_plan[LANES] = !wanted[LANES-1];
      end
    end
  endfunction

  // crossing a is older than crossing b. Queued crossings lie within 512 of
  // each other, so the sign of the difference orders them across the wrap.
  /* verilator lint_off UNUSEDSIGNAL */
  function older;
    input [`BCP_SEQ_W-1:0] a;
    input [`BCP_SEQ_W-1:0] b;
    reg [`BCP_SEQ_W-1:0] difference;
    begin
      difference = a - b;
      older = difference[`BCP_SEQ_W-1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // deferred record fields
  assign {def_slot, def_first, def_first_index, def_count, def_lane_counts, def_void} = def_head;

  // written flags: set the new row and clear the rows of skipped crossings
  always @(*) begin
    gap = settle_seq_reg - expected_seq_reg;
    row_distance = {`BCP_ROW_W{1'b0}};
    written_next = written_reg;
    if (settle_valid_reg) begin
      if (any_written_reg) begin
        for (row = 0; row < ROWS; row = row + 1) begin
          row_distance = row[`BCP_ROW_W-1:0] - expected_seq_reg[`BCP_ROW_W-1:0];
          if ({{(`BCP_SEQ_W - `BCP_ROW_W) {1'b0}}, row_distance} < gap) begin
            written_next[row] = 1'b0;
          end
        end
      end
      written_next[settle_seq_reg[`BCP_ROW_W-1:0]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg      <= {ROWS{1'b0}};
      any_written_reg  <= 1'b0;
      settle_valid_reg <= 1'b0;
    end else begin
      written_reg      <= written_next;
      settle_valid_reg <= wr_valid;
      if (settle_valid_reg) begin
        any_written_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      settle_seq_reg <= wr_seq;
    end
    if (settle_valid_reg) begin
      last_seq_reg     <= settle_seq_reg;
      expected_seq_reg <= settle_seq_reg + 1'b1;
    end
  end

  // the engine walks the slices of the lane with the most
  always @(*) begin
    acc_walk = {`BCP_SLICE_CNT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (acc_count[lane*CNT_W+:CNT_W] > acc_walk) acc_walk = acc_count[lane*CNT_W+:CNT_W];
    end
  end

  // split the accept
  always @(*) begin
    acc_lag = last_seq_reg - acc_first;
    if (!any_written_reg || acc_lag[`BCP_SEQ_W-1]) begin
      settled_count = {`BCP_SLICE_CNT_W{1'b0}};
    end else if (acc_lag >= {{(`BCP_SEQ_W - `BCP_SLICE_CNT_W) {1'b0}}, acc_walk}) begin
      settled_count = acc_walk;
    end else begin
      settled_count = acc_lag[`BCP_SLICE_CNT_W-1:0] + 1'b1;
    end
    void_count = (acc_void > acc_walk) ? acc_walk : acc_void;
    ready_count = (settled_count > void_count) ? settled_count : void_count;
    imm_push = acc_valid && (ready_count != 0);
    def_push = acc_valid && (ready_count != acc_walk);
    def_rec = {
      acc_slot,
      acc_first + {{(`BCP_SEQ_W - `BCP_SLICE_CNT_W) {1'b0}}, ready_count},
      ready_count,
      acc_walk - ready_count,
      acc_count,
      {`BCP_SLICE_CNT_W{1'b0}}
    };
  end

  bcp_readout_pipe_fifo #(
      .WIDTH (REC_W),
      .DEPTH (DEF_DEPTH),
      .ADDR_W(DEF_ADDR_W)
  ) u_def_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (def_push),
      .push_data (def_rec),
      .pop       (def_pop),
      .head      (def_head),
      .head_valid(def_valid),
      .stored    (def_stored),
      .full      (def_full)
  );

  // next copy of each ready record
  always @(*) begin
    for (entry = 0; entry < READY_DEPTH; entry = entry + 1) begin
      plan = copy_plan(ready_index_reg[entry], ready_counts_reg[entry], ready_phase_reg[entry]);
      entry_lanes[entry] = plan[LANES-1:0];
      entry_last_lane[entry] = plan[LANES];
      entry_done[entry] = plan[LANES] && (ready_index_reg[entry] + 1'b1 == ready_end_reg[entry]);
      entry_void[entry] = ready_index_reg[entry] < ready_void_reg[entry];
    end
  end

  // the pick for the next cycle is made on the queue as this cycle's copy
  // leaves it, or as it stands when a row write takes the port, and only the
  // late row valid chooses between the two. A record pushed in this cycle is
  // picked from the cycle after next on.
  always @(*) begin
    for (entry = 0; entry < READY_DEPTH; entry = entry + 1) begin
      moves[entry] = pick_reg[entry] && entry_last_lane[entry];
      leaves[entry] = pick_reg[entry] && entry_done[entry];
      after_valid[entry] = ready_valid_reg[entry] && !leaves[entry];
      after_seq[entry] = moves[entry] ? ready_seq_plus_reg[entry] : ready_seq_reg[entry];
    end

    // oldest crossing first, the older record on a tie
    for (entry = 0; entry < READY_DEPTH; entry = entry + 1) begin
      hold_wins[entry]  = ready_valid_reg[entry];
      after_wins[entry] = after_valid[entry];
      for (other = 0; other < READY_DEPTH; other = other + 1) begin
        if (other < entry) begin
          hold_later  = !older(ready_seq_reg[entry], ready_seq_reg[other]);
          after_later = !older(after_seq[entry], after_seq[other]);
        end else begin
          hold_later  = older(ready_seq_reg[other], ready_seq_reg[entry]);
          after_later = older(after_seq[other], after_seq[entry]);
        end
        if (other != entry && ready_valid_reg[other] && hold_later) hold_wins[entry] = 1'b0;
        if (other != entry && after_valid[other] && after_later) after_wins[entry] = 1'b0;
      end
    end

    // the queue closes up behind a record that leaves
    closing = 1'b0;
    after_pick = after_wins;
    for (entry = 0; entry < READY_DEPTH - 1; entry = entry + 1) begin
      closing = closing || leaves[entry];
      if (closing) after_pick[entry] = after_wins[entry+1];
    end
    if (closing || leaves[READY_DEPTH-1]) after_pick[READY_DEPTH-1] = 1'b0;

    pick_next = wr_valid ? hold_wins : after_pick;
  end

  // the picked record, or the oldest deferred record when no record is ready
  always @(*) begin
    ready_any  = |ready_valid_reg;
    imm_full   = ready_valid_reg[READY_DEPTH-1];
    pick_any   = |pick_reg;
    pick_seq   = {`BCP_SEQ_W{1'b0}};
    pick_slot  = {`BCP_EVQ_W{1'b0}};
    pick_index = {`BCP_SLICE_CNT_W{1'b0}};
    pick_lanes = {LANES{1'b0}};
    pick_void  = 1'b0;
    for (entry = 0; entry < READY_DEPTH; entry = entry + 1) begin
      pick_seq   = pick_seq | ({`BCP_SEQ_W{pick_reg[entry]}} & ready_seq_reg[entry]);
      pick_slot  = pick_slot | ({`BCP_EVQ_W{pick_reg[entry]}} & ready_slot_reg[entry]);
      pick_index = pick_index | ({`BCP_SLICE_CNT_W{pick_reg[entry]}} & ready_index_reg[entry]);
      pick_lanes = pick_lanes | ({LANES{pick_reg[entry]}} & entry_lanes[entry]);
      pick_void  = pick_void | (pick_reg[entry] & entry_void[entry]);
    end

    def_seq = def_first + {{(`BCP_SEQ_W - `BCP_SLICE_CNT_W) {1'b0}}, def_cursor_reg};
    def_lag = last_seq_reg - def_seq;
    def_ready = def_valid && any_written_reg && !def_lag[`BCP_SEQ_W-1];
    def_plan = copy_plan(def_first_index + def_cursor_reg, def_lane_counts, def_phase_reg);
    def_lanes = def_plan[LANES-1:0];
    def_last_lane = def_plan[LANES];
    take_imm = !wr_valid && pick_any;
    take_def = !wr_valid && !ready_any && def_ready;

    // the slice in front, formed from registers alone
    copy_seq = pick_any ? pick_seq : def_seq;
    copy_slot = pick_any ? pick_slot : def_slot;
    copy_index = pick_any ? pick_index : def_first_index + def_cursor_reg;
    copy_lanes = pick_any ? pick_lanes : def_lanes;
    copy_void = pick_any && pick_void;
    imm_hit = written_reg[pick_seq[`BCP_ROW_W-1:0]] && !pick_void;
    def_hit = written_reg[def_seq[`BCP_ROW_W-1:0]];
    copy_hit = pick_any ? imm_hit : def_hit;
    read_hit = pick_any ? imm_hit : (!ready_any && def_ready && def_hit);
    read_row = copy_seq[`BCP_ROW_W-1:0];

    def_cursor_next = def_cursor_reg;
    def_phase_next = def_phase_reg;
    def_pop = 1'b0;
    if (take_def) begin
      def_phase_next = !def_last_lane;
      if (def_last_lane) begin
        if (def_cursor_reg + 1'b1 == def_count) begin
          def_pop         = 1'b1;
          def_cursor_next = {`BCP_SLICE_CNT_W{1'b0}};
        end else begin
          def_cursor_next = def_cursor_reg + 1'b1;
        end
      end
    end

    // The read request is formed from registers alone and the row write only
    // overrides it, so the late row valid meets a single gate before the
    // wide fan-out to the memory enables and addresses.
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      ram_en_next[lane] = wr_valid || (read_hit && copy_lanes[lane]);
    end
    ram_addr_next = wr_valid ? wr_seq[`BCP_ROW_W-1:0] : read_row;
  end

  // move the picked record on, close up behind it and put a new record on top
  always @(*) begin
    for (entry = 0; entry < READY_DEPTH; entry = entry + 1) begin
      ready_valid_next[entry]    = ready_valid_reg[entry];
      ready_slot_next[entry]     = ready_slot_reg[entry];
      ready_seq_next[entry]      = ready_seq_reg[entry];
      ready_seq_plus_next[entry] = ready_seq_plus_reg[entry];
      ready_index_next[entry]    = ready_index_reg[entry];
      ready_end_next[entry]      = ready_end_reg[entry];
      ready_counts_next[entry]   = ready_counts_reg[entry];
      ready_void_next[entry]     = ready_void_reg[entry];
      ready_phase_next[entry]    = ready_phase_reg[entry];
      if (take_imm && pick_reg[entry]) begin
        ready_phase_next[entry] = !entry_last_lane[entry];
        if (entry_last_lane[entry]) begin
          ready_seq_next[entry]      = ready_seq_plus_reg[entry];
          ready_seq_plus_next[entry] = ready_seq_plus_reg[entry] + 1'b1;
          ready_index_next[entry]    = ready_index_reg[entry] + 1'b1;
        end
      end
    end

    shifted = 1'b0;
    for (entry = 0; entry < READY_DEPTH - 1; entry = entry + 1) begin
      shifted = shifted || (take_imm && leaves[entry]);
      if (shifted) begin
        ready_valid_next[entry]    = ready_valid_reg[entry+1];
        ready_slot_next[entry]     = ready_slot_reg[entry+1];
        ready_seq_next[entry]      = ready_seq_reg[entry+1];
        ready_seq_plus_next[entry] = ready_seq_plus_reg[entry+1];
        ready_index_next[entry]    = ready_index_reg[entry+1];
        ready_end_next[entry]      = ready_end_reg[entry+1];
        ready_counts_next[entry]   = ready_counts_reg[entry+1];
        ready_void_next[entry]     = ready_void_reg[entry+1];
        ready_phase_next[entry]    = ready_phase_reg[entry+1];
      end
    end
    if (shifted || (take_imm && leaves[READY_DEPTH-1])) begin
      ready_valid_next[READY_DEPTH-1] = 1'b0;
    end

    placed = 1'b0;
    for (entry = 0; entry < READY_DEPTH; entry = entry + 1) begin
      if (imm_push && !placed && !ready_valid_next[entry]) begin
        placed                     = 1'b1;
        ready_valid_next[entry]    = 1'b1;
        ready_slot_next[entry]     = acc_slot;
        ready_seq_next[entry]      = acc_first;
        ready_seq_plus_next[entry] = acc_first + 1'b1;
        ready_index_next[entry]    = {`BCP_SLICE_CNT_W{1'b0}};
        ready_end_next[entry]      = ready_count;
        ready_counts_next[entry]   = acc_count;
        ready_void_next[entry]     = void_count;
        ready_phase_next[entry]    = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_valid_reg <= {READY_DEPTH{1'b0}};
      ready_phase_reg <= {READY_DEPTH{1'b0}};
      pick_reg        <= {READY_DEPTH{1'b0}};
      def_cursor_reg  <= {`BCP_SLICE_CNT_W{1'b0}};
      def_phase_reg   <= 1'b0;
      copy_valid_reg  <= 1'b0;
      copy_lanes_reg  <= {LANES{1'b0}};
    end else begin
      ready_valid_reg <= ready_valid_next;
      ready_phase_reg <= ready_phase_next;
      pick_reg        <= pick_next;
      def_cursor_reg  <= def_cursor_next;
      def_phase_reg   <= def_phase_next;
      copy_valid_reg  <= take_imm || take_def;
      copy_lanes_reg  <= copy_lanes;
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < READY_DEPTH; entry = entry + 1) begin
      ready_slot_reg[entry]     <= ready_slot_next[entry];
      ready_seq_reg[entry]      <= ready_seq_next[entry];
      ready_seq_plus_reg[entry] <= ready_seq_plus_next[entry];
      ready_index_reg[entry]    <= ready_index_next[entry];
      ready_end_reg[entry]      <= ready_end_next[entry];
      ready_counts_reg[entry]   <= ready_counts_next[entry];
      ready_void_reg[entry]     <= ready_void_next[entry];
    end
    copy_slot_reg  <= copy_slot;
    copy_index_reg <= copy_index;
    copy_empty_reg <= !copy_hit;
  end

  assign m_copy_valid = {LANES{copy_valid_reg}} & copy_lanes_reg;
  assign m_copy_slot = copy_slot_reg;
  assign m_copy_index = copy_index_reg;
  assign m_copy_empty = copy_empty_reg;

  assign ram_en = ram_en_next;
  assign ram_addr = ram_addr_next;

endmodule
