`include "bcp_defines.vh"

module bcp_side_align_sched #(
    parameter RECORDS  = `BCP_SIDE_LIST_DEPTH,
    parameter RECORD_W = 6
) (
    input wire clk,
    input wire rst_n,

    input wire                         s_list_valid,
    input wire [     `BCP_BUNCH_W-1:0] s_list_bunch,
    input wire                         s_list_token,
    input wire [`BCP_SIDE_DELAY_W-1:0] s_list_delay,
    input wire [`BCP_SIDE_DELAY_W-1:0] s_list_delay_next,
    input wire [                  1:0] s_list_enable,
    input wire [                  9:0] s_list_side_latency,

    input wire                         token_load,
    input wire [`BCP_SIDE_DELAY_W-1:0] token_delay,

    input wire                         s_flush,
    input wire [`BCP_SIDE_DELAY_W-1:0] flush_delay,

    input wire       s_bcr_recover,
    input wire       fallback_valid,
    input wire [9:0] fallback_latency,
    input wire [9:0] active_latency,

    output wire                    list_write,
    output wire [    RECORD_W-1:0] list_index,
    output wire                    release_go,
    output wire                    release_bypass,
    output wire [    RECORD_W-1:0] release_index,
    output wire [`BCP_BUNCH_W-1:0] release_bunch,
    output wire [             1:0] release_enable,
    output wire                    flush,
    output wire                    resync
);

  localparam TIME_W = 11;
  localparam LATENCY_W = 10;
  localparam [TIME_W-1:0] LIMIT_OFFSET = 11'd27;
  localparam [TIME_W-1:0] FLUSH_OFFSET = `BCP_SIDE_RELEASE_OFFSET;
  localparam [LATENCY_W-1:0] RECOVERY_FIRST = 10'd6;
  localparam [LATENCY_W-1:0] RECOVERY_MARGIN = 10'd22;
  localparam [TIME_W-1:0] CUT_OFFSET = 11'd10;
  localparam FLUSH_SPAN = `BCP_SIDE_RELEASE_OFFSET + (1 << `BCP_SIDE_DELAY_W) - 1;

  integer i;

  reg [TIME_W-1:0] now_reg;

  // release records
  reg [RECORDS-1:0] rec_valid;
  reg [TIME_W-1:0] rec_time[0:RECORDS-1];
  reg [`BCP_BUNCH_W-1:0] rec_bunch[0:RECORDS-1];
  reg [1:0] rec_enable[0:RECORDS-1];
  reg [LATENCY_W-1:0] rec_latency[0:RECORDS-1];
  reg [RECORD_W-1:0] wr_ptr_reg;
  reg [RECORD_W-1:0] rd_ptr_reg;

  // head record, one cycle behind the ring
  reg head_valid_reg;
  reg [TIME_W-1:0] head_time_reg;
  reg [`BCP_BUNCH_W-1:0] head_bunch_reg;
  reg [1:0] head_enable_reg;

  // drops at a token
  reg [TIME_W-1:0] limit_reg;
  reg [TIME_W-1:0] limit_rel_reg;
  reg [TIME_W-1:0] limit_rel_next;
  reg list_beyond_reg;
  reg list_delay_zero_reg;
  reg limit_active_reg;
  reg drop_check_reg;
  reg drop_apply_reg;
  reg [RECORDS-1:0] drop_vec_reg;
  reg any_drop_reg;
  reg jump_pending_reg;
  reg [RECORD_W-1:0] jump_ptr_reg;

  // flushes at Fs, one bit per cycle ahead
  reg [FLUSH_SPAN-1:0] flush_map_reg;
  reg [FLUSH_SPAN-1:0] flush_map_next;
  reg flush_cut_reg;
  wire [FLUSH_SPAN:0] flush_later;
  wire [FLUSH_SPAN-1:0] flush_new;

  // bcr recovery
  reg recovery_on_reg;
  reg [LATENCY_W-1:0] recovery_age_reg;
  reg [LATENCY_W-1:0] first_latency_reg;
  reg resync_reg;

  wire [TIME_W-1:0] list_time = now_reg + {{(TIME_W - `BCP_SIDE_DELAY_W) {1'b0}}, s_list_delay};
  wire list_dropped = limit_active_reg && !s_list_token && list_beyond_reg;
  wire list_kept = s_list_valid && !list_dropped;
  wire bypass_go = list_kept && list_delay_zero_reg;
  wire ring_write = list_kept && !bypass_go;
  wire head_due = head_valid_reg && (head_time_reg == now_reg);
  wire pop = head_due;
  wire jump = jump_pending_reg && !rec_valid[rd_ptr_reg];
  wire write_at_head = ring_write && (wr_ptr_reg == rd_ptr_reg);
  wire head_dropped = drop_apply_reg && drop_vec_reg[rd_ptr_reg];
  wire flush_due = flush_map_reg[0];
  wire flush_cut = drop_check_reg && (|(flush_map_reg & flush_later[FLUSH_SPAN-1:0]));
  wire [LATENCY_W-1:0] first_latency = rec_valid[rd_ptr_reg] ? rec_latency[rd_ptr_reg] :
      fallback_valid ? fallback_latency : active_latency;
  wire recovery_fire = recovery_on_reg && (recovery_age_reg + RECOVERY_MARGIN >= first_latency_reg);

  // The bunch and enables of a release are selected without the arriving list's valid and drop
  // decision, which are late. A record due in a bypass cycle would be a second release in that
  // cycle, which the drops rule out, so the head takes precedence only for the select.
  wire bypass_select = list_delay_zero_reg && !head_due;

  // ring pointers and valid bits
  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg    <= {TIME_W{1'b0}};
      wr_ptr_reg <= {RECORD_W{1'b0}};
      rd_ptr_reg <= {RECORD_W{1'b0}};
      rec_valid  <= {RECORDS{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
      if (list_kept) wr_ptr_reg <= wr_ptr_reg + 1'b1;

      // a bypassed record is released as it arrives and leaves no entry
      if (bypass_go) rd_ptr_reg <= wr_ptr_reg + 1'b1;
      else if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      else if (jump) rd_ptr_reg <= jump_ptr_reg;

      if (drop_apply_reg) rec_valid <= rec_valid & ~drop_vec_reg;
      if (pop) rec_valid[rd_ptr_reg] <= 1'b0;
      if (ring_write) rec_valid[wr_ptr_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ring_write) begin
      rec_time[wr_ptr_reg]    <= list_time;
      rec_bunch[wr_ptr_reg]   <= s_list_bunch;
      rec_enable[wr_ptr_reg]  <= s_list_enable;
      rec_latency[wr_ptr_reg] <= s_list_side_latency;
    end
  end

  // head
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= (rec_valid[rd_ptr_reg] || write_at_head) && !pop && !jump && !head_dropped;
    end
  end

  always @(posedge clk) begin
    if (write_at_head) begin
      head_time_reg   <= list_time;
      head_bunch_reg  <= s_list_bunch;
      head_enable_reg <= s_list_enable;
    end else begin
      head_time_reg   <= rec_time[rd_ptr_reg];
      head_bunch_reg  <= rec_bunch[rd_ptr_reg];
      head_enable_reg <= rec_enable[rd_ptr_reg];
    end
  end

  // drops of older side releases at a token
  // Side releases that the new delay would overtake are cleared from the tail of the ring, and
  // the head jumps over the hole once the kept ones have left. Older lists still on their way
  // are dropped as they arrive, against the same limit.
  always @(posedge clk) begin
    if (!rst_n) begin
      limit_active_reg <= 1'b0;
      drop_check_reg   <= 1'b0;
      drop_apply_reg   <= 1'b0;
      any_drop_reg     <= 1'b0;
      jump_pending_reg <= 1'b0;
    end else begin
      drop_check_reg <= token_load;
      drop_apply_reg <= drop_check_reg;
      any_drop_reg   <= drop_apply_reg && (|drop_vec_reg);
      if (token_load) limit_active_reg <= 1'b1;
      else if (s_list_valid && s_list_token) limit_active_reg <= 1'b0;
      if (any_drop_reg) jump_pending_reg <= 1'b1;
      else if (jump || bypass_go) jump_pending_reg <= 1'b0;
    end
  end

  // The compare of an arriving list with the limit is made a cycle ahead, on the next list
  // delay and limit, because at SIDE_DELAY 0 the release and the lane tag match follow it in the
  // arrival cycle. The distance to the limit stops at zero, so it stays within 0 to 537 and the
  // compare never wraps. Only the token's own list arrives once the limit has passed.
  always @(*) begin
    if (token_load) begin
      limit_rel_next = LIMIT_OFFSET - 1'b1 + {{(TIME_W - `BCP_SIDE_DELAY_W) {1'b0}}, token_delay};
    end else if (limit_rel_reg != {TIME_W{1'b0}}) begin
      limit_rel_next = limit_rel_reg - 1'b1;
    end else begin
      limit_rel_next = {TIME_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      list_delay_zero_reg <= 1'b1;
      limit_rel_reg       <= {TIME_W{1'b0}};
    end else begin
      list_delay_zero_reg <= (s_list_delay_next == {`BCP_SIDE_DELAY_W{1'b0}});
      limit_rel_reg       <= limit_rel_next;
    end
  end

  always @(posedge clk) begin
    if (token_load) begin
      limit_reg <= now_reg + LIMIT_OFFSET + {{(TIME_W - `BCP_SIDE_DELAY_W) {1'b0}}, token_delay};
    end
    list_beyond_reg <= $signed(
        {{(TIME_W - `BCP_SIDE_DELAY_W) {1'b0}}, s_list_delay_next} - limit_rel_next
    ) > 0;
    for (i = 0; i < RECORDS; i = i + 1) begin
      if (drop_check_reg) drop_vec_reg[i] <= rec_valid[i] && ($signed(rec_time[i] - limit_reg) > 0);
    end
    if (any_drop_reg) jump_ptr_reg <= wr_ptr_reg;
  end

  // flush map
  // Bit k is a flush due k cycles ahead, so each pending Fs has a bit of its own however close the
  // flushes come. A token that lowers SIDE_DELAY can fall before pending flushes. The lanes are
  // then emptied in S(T) instead, which lies ten cycles past the distance to the drop limit. In
  // the cycle after the token's word 0 the bits later than S(T) are cleared, and S(T) is set in
  // the next cycle, when at least 35 cycles remain, so that the OR over the map and the fan-out
  // to every bit fall in different cycles.
  genvar position;
  generate
    for (position = 0; position <= FLUSH_SPAN; position = position + 1) begin : g_flush_later
      localparam [TIME_W-1:0] LATER_LIMIT = position - CUT_OFFSET - 1;
      if (position > CUT_OFFSET) begin : g_compare
        assign flush_later[position] = (limit_rel_reg <= LATER_LIMIT);
      end else begin : g_never
        assign flush_later[position] = 1'b0;
      end
    end

    for (position = 0; position < FLUSH_SPAN; position = position + 1) begin : g_flush_new
      localparam [TIME_W-1:0] DELAY = position + 1 - FLUSH_OFFSET;
      if (position >= FLUSH_OFFSET - 1) begin : g_decode
        assign flush_new[position] = s_flush &&
            ({{(TIME_W - `BCP_SIDE_DELAY_W) {1'b0}}, flush_delay} == DELAY);
      end else begin : g_never
        assign flush_new[position] = 1'b0;
      end
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < FLUSH_SPAN - 1; i = i + 1) begin
      flush_map_next[i] = (flush_map_reg[i+1] && !(drop_check_reg && flush_later[i+1])) ||
          (flush_cut_reg && flush_later[i+2] && !flush_later[i+1]) || flush_new[i];
    end
    flush_map_next[FLUSH_SPAN-1] = flush_new[FLUSH_SPAN-1];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_map_reg <= {FLUSH_SPAN{1'b0}};
      flush_cut_reg <= 1'b0;
    end else begin
      flush_map_reg <= flush_map_next;
      flush_cut_reg <= flush_cut;
    end
  end

  // bcr recovery on the side schedule
  always @(posedge clk) begin
    if (!rst_n) begin
      recovery_on_reg   <= 1'b0;
      recovery_age_reg  <= {LATENCY_W{1'b0}};
      first_latency_reg <= {LATENCY_W{1'b0}};
      resync_reg        <= 1'b0;
    end else begin
      first_latency_reg <= first_latency;
      resync_reg        <= recovery_fire;
      if (s_bcr_recover) begin
        recovery_on_reg  <= 1'b1;
        recovery_age_reg <= RECOVERY_FIRST;
      end else begin
        recovery_on_reg <= recovery_on_reg && !recovery_fire;
        if (recovery_on_reg) recovery_age_reg <= recovery_age_reg + 1'b1;
      end
    end
  end

  assign list_write     = list_kept;
  assign list_index     = wr_ptr_reg;
  assign release_go     = head_due || bypass_go;
  assign release_bypass = bypass_go;
  assign release_index  = rd_ptr_reg;
  assign release_bunch  = bypass_select ? s_list_bunch : head_bunch_reg;
  assign release_enable = bypass_select ? s_list_enable : head_enable_reg;
  assign flush          = flush_due;
  assign resync         = resync_reg;

endmodule
