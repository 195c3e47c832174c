`include "bcp_defines.vh"

module bcp_strip_map_select (
    input wire clk,

    input wire                                           s_valid,
    input wire [                  `BCP_WORD_INDEX_W-1:0] s_index,
    input wire [            `BCP_STRIP_LINKS_DATA_W-1:0] s_data,
    input wire [`BCP_STRIP_SEL_W*`BCP_NUM_STRIP_POS-1:0] active_sel,

    output wire [`BCP_GROUP_BITS*`BCP_NUM_STRIP_POS-1:0] m_assembled
);

  localparam NUM_POS = `BCP_NUM_STRIP_POS;
  localparam GROUP_BITS = `BCP_GROUP_BITS;
  localparam DATA_W = `BCP_STRIP_LINKS_DATA_W;
  localparam SEL_W = `BCP_STRIP_SEL_W;
  localparam SEL_WORD_LSB = `BCP_STRIP_SEL_WORD_LSB;
  localparam LANE_W = `BCP_STRIP_LANE_W;
  localparam LANES = `BCP_STRIP_LANES;
  localparam LANE_SLOTS = 1 << LANE_W;
  localparam INDEX_NONE = 4'hF;

  // released-word copies, each serving a block of 38 or 39 consecutive positions
  localparam COPIES = 4;

  integer                                    copy;
  integer                                    pos;
  integer                                    capture_pos;

  reg     [                             3:0] index_minus_one;
  reg     [               DATA_W*COPIES-1:0] word_reg;
  reg     [                             3:0] index_reg       [0:COPIES-1];
  wire    [GROUP_BITS*LANE_SLOTS*COPIES-1:0] lane_read;
  reg     [                      LANE_W-1:0] sel_lane;
  reg     [          GROUP_BITS*NUM_POS-1:0] pick_next;
  reg     [          GROUP_BITS*NUM_POS-1:0] pick_reg;
  reg     [                     NUM_POS-1:0] hit_next;
  reg     [                     NUM_POS-1:0] hit_reg;
  reg     [          GROUP_BITS*NUM_POS-1:0] assembled_reg;

  // strip words 1 to 8 carry their index minus one, everything else never matches
  always @(*) begin
    if (s_valid && s_index >= 4'd1 && s_index <= 4'd8) begin
      index_minus_one = s_index - 4'd1;
    end else begin
      index_minus_one = INDEX_NONE;
    end
  end

  always @(posedge clk) begin
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      word_reg[copy*DATA_W+:DATA_W] <= s_data;
      index_reg[copy] <= index_minus_one;
    end
  end

  // lane l of a word is bits 32l+31:32l; lanes 20 to 31 read zero
  genvar gcopy;
  generate
    for (gcopy = 0; gcopy < COPIES; gcopy = gcopy + 1) begin : g_copy
      assign lane_read[gcopy*LANE_SLOTS*GROUP_BITS+:LANE_SLOTS*GROUP_BITS] = {
        {((LANE_SLOTS - LANES) * GROUP_BITS) {1'b0}}, word_reg[gcopy*DATA_W+:DATA_W]
      };
    end
  endgenerate

  // 20-to-1 select from the position's copy and word match
  always @(*) begin
    for (pos = 0; pos < NUM_POS; pos = pos + 1) begin
      sel_lane = active_sel[pos*SEL_W+:LANE_W];
      pick_next[pos*GROUP_BITS+:GROUP_BITS] =
          lane_read[((pos*COPIES/NUM_POS)*LANE_SLOTS+{27'd0, sel_lane})*GROUP_BITS+:GROUP_BITS];
      hit_next[pos] = index_reg[pos*COPIES/NUM_POS] ==
          {1'b0, active_sel[pos*SEL_W+SEL_WORD_LSB+:SEL_W-SEL_WORD_LSB]};
    end
  end

  // capture when the word matches
  always @(posedge clk) begin
    pick_reg <= pick_next;
    hit_reg  <= hit_next;
    for (capture_pos = 0; capture_pos < NUM_POS; capture_pos = capture_pos + 1) begin
      if (hit_reg[capture_pos]) begin
        assembled_reg[capture_pos*GROUP_BITS+:GROUP_BITS] <=
            pick_reg[capture_pos*GROUP_BITS+:GROUP_BITS];
      end
    end
  end

  assign m_assembled = assembled_reg;

endmodule
