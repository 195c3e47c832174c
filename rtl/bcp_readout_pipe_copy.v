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
  localparam IMM_DEPTH = 8;
  localparam IMM_ADDR_W = 3;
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
  reg     [           REC_W-1:0] imm_rec;
  reg     [           REC_W-1:0] def_rec;

  wire    [           REC_W-1:0] imm_head;
  wire                           imm_valid;
  wire    [           REC_W-1:0] def_head;
  wire                           def_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           imm_full;
  wire                           def_full;
  wire    [        IMM_ADDR_W:0] imm_stored;
  wire    [        DEF_ADDR_W:0] def_stored;
  reg     [      `BCP_SEQ_W-1:0] def_lag;
  reg     [      `BCP_SEQ_W-1:0] copy_seq;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [      `BCP_EVQ_W-1:0] imm_slot;
  wire    [      `BCP_SEQ_W-1:0] imm_first;
  wire    [`BCP_SLICE_CNT_W-1:0] imm_first_index;
  wire    [`BCP_SLICE_CNT_W-1:0] imm_count;
  wire    [        COUNTS_W-1:0] imm_lane_counts;
  wire    [`BCP_SLICE_CNT_W-1:0] imm_void;
  wire    [      `BCP_EVQ_W-1:0] def_slot;
  wire    [      `BCP_SEQ_W-1:0] def_first;
  wire    [`BCP_SLICE_CNT_W-1:0] def_first_index;
  wire    [`BCP_SLICE_CNT_W-1:0] def_count;
  wire    [        COUNTS_W-1:0] def_lane_counts;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`BCP_SLICE_CNT_W-1:0] def_void;
  /* verilator lint_on UNUSEDSIGNAL */

  // copy selection
  reg     [`BCP_SLICE_CNT_W-1:0] imm_cursor_reg;
  reg     [`BCP_SLICE_CNT_W-1:0] imm_cursor_next;
  reg     [`BCP_SLICE_CNT_W-1:0] def_cursor_reg;
  reg     [`BCP_SLICE_CNT_W-1:0] def_cursor_next;
  reg                            imm_phase_reg;
  reg                            imm_phase_next;
  reg                            def_phase_reg;
  reg                            def_phase_next;
  reg                            read_phase;
  reg                            read_last_lane;
  reg     [      `BCP_SEQ_W-1:0] imm_seq;
  reg     [      `BCP_SEQ_W-1:0] def_seq;
  reg                            def_ready;
  reg                            take_imm;
  reg                            take_def;
  reg                            imm_pop;
  reg                            def_pop;
  reg     [      `BCP_EVQ_W-1:0] copy_slot;
  reg     [`BCP_SLICE_CNT_W-1:0] copy_index;
  reg                            copy_hit;
  reg                            copy_void;
  reg                            imm_hit;
  reg                            def_hit;
  reg                            read_hit;
  reg     [      `BCP_ROW_W-1:0] read_row;
  reg     [           LANES-1:0] read_lanes;
  reg     [        COUNTS_W-1:0] copy_counts;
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

  // record fields
  assign {imm_slot, imm_first, imm_first_index, imm_count, imm_lane_counts, imm_void} = imm_head;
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
    imm_rec = {acc_slot, acc_first, {`BCP_SLICE_CNT_W{1'b0}}, ready_count, acc_count, void_count};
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
      .DEPTH (IMM_DEPTH),
      .ADDR_W(IMM_ADDR_W)
  ) u_imm_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (imm_push),
      .push_data (imm_rec),
      .pop       (imm_pop),
      .head      (imm_head),
      .head_valid(imm_valid),
      .stored    (imm_stored),
      .full      (imm_full)
  );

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

  // pick one slice a cycle, ready slices of new accepts first
  always @(*) begin
    imm_seq = imm_first + {{(`BCP_SEQ_W - `BCP_SLICE_CNT_W) {1'b0}}, imm_cursor_reg};
    def_seq = def_first + {{(`BCP_SEQ_W - `BCP_SLICE_CNT_W) {1'b0}}, def_cursor_reg};
    def_lag = last_seq_reg - def_seq;
    def_ready = def_valid && any_written_reg && !def_lag[`BCP_SEQ_W-1];
    take_imm = !wr_valid && imm_valid;
    take_def = !wr_valid && !imm_valid && def_ready;

    // the slice at the head of the queue in front, formed from registers alone
    copy_seq = imm_valid ? imm_seq : def_seq;
    copy_slot = imm_valid ? imm_slot : def_slot;
    copy_index = imm_valid ? imm_first_index + imm_cursor_reg : def_first_index + def_cursor_reg;
    copy_counts = imm_valid ? imm_lane_counts : def_lane_counts;
    read_phase = imm_valid ? imm_phase_reg : def_phase_reg;

    copy_void = imm_valid && (imm_cursor_reg < imm_void);
    imm_hit = written_reg[imm_seq[`BCP_ROW_W-1:0]] && !copy_void;
    def_hit = written_reg[def_seq[`BCP_ROW_W-1:0]];
    copy_hit = imm_valid ? imm_hit : def_hit;
    read_hit = imm_valid ? imm_hit : (def_ready && def_hit);
    read_row = copy_seq[`BCP_ROW_W-1:0];

    // a lane whose count the slice is past reads nothing
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      read_lanes[lane] = copy_index < copy_counts[lane*CNT_W+:CNT_W];
    end

    // serial lanes take a copy cycle each, lane 0 first, and share the cursor
    if (SERIAL != 0) begin
      copy_lanes = {LANES{1'b0}};
      if (read_phase || !read_lanes[0]) begin
        copy_lanes[LANES-1] = 1'b1;
        read_last_lane = 1'b1;
      end else begin
        copy_lanes[0]  = 1'b1;
        read_last_lane = !read_lanes[LANES-1];
      end
    end else begin
      copy_lanes     = read_lanes;
      read_last_lane = 1'b1;
    end

    imm_cursor_next = imm_cursor_reg;
    def_cursor_next = def_cursor_reg;
    imm_phase_next = imm_phase_reg;
    def_phase_next = def_phase_reg;
    imm_pop = 1'b0;
    def_pop = 1'b0;
    if (take_imm) begin
      imm_phase_next = !read_last_lane;
      if (read_last_lane) begin
        if (imm_cursor_reg + 1'b1 == imm_count) begin
          imm_pop         = 1'b1;
          imm_cursor_next = {`BCP_SLICE_CNT_W{1'b0}};
        end else begin
          imm_cursor_next = imm_cursor_reg + 1'b1;
        end
      end
    end
    if (take_def) begin
      def_phase_next = !read_last_lane;
      if (read_last_lane) begin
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

  always @(posedge clk) begin
    if (!rst_n) begin
      imm_cursor_reg <= {`BCP_SLICE_CNT_W{1'b0}};
      def_cursor_reg <= {`BCP_SLICE_CNT_W{1'b0}};
      imm_phase_reg  <= 1'b0;
      def_phase_reg  <= 1'b0;
      copy_valid_reg <= 1'b0;
      copy_lanes_reg <= {LANES{1'b0}};
    end else begin
      imm_cursor_reg <= imm_cursor_next;
      def_cursor_reg <= def_cursor_next;
      imm_phase_reg  <= imm_phase_next;
      def_phase_reg  <= def_phase_next;
      copy_valid_reg <= take_imm || take_def;
      copy_lanes_reg <= copy_lanes;
    end
  end

  always @(posedge clk) begin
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
