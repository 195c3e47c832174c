`include "bcp_defines.vh"

module bcp_rank_sort #(
    parameter KEY_W  = `BCP_ET_W,
    parameter WORD_W = `BCP_WORD_W
) (
    input wire clk,
    input wire rst_n,

    input wire                               s_valid,
    input wire [             `BCP_COL_W-1:0] s_col,
    input wire [       `BCP_WIN_PER_COL-1:0] s_present,
    input wire [ `BCP_WIN_PER_COL*KEY_W-1:0] s_key,
    input wire [`BCP_WIN_PER_COL*WORD_W-1:0] s_word,

    // valid in the cycle of m_valid only, straight from the rank stage
    output wire                               m_valid,
    output wire [`BCP_NUM_OBJECTS*WORD_W-1:0] m_words,
    output wire                               m_overflow
);

  localparam WINDOWS = `BCP_WIN_PER_COL;
  localparam GROUPS_PER_ROW = `BCP_CORE_PHI / 2;
  localparam NUM_ROWS = `BCP_CORE_ETA / 2;
  localparam ROW_W = `BCP_COL_W - 1;
  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};
  localparam SLOTS = `BCP_NUM_OBJECTS;

  // stored key: presence flag above the key
  localparam FLAG_KEY_W = KEY_W + 1;

  // a group is beaten by at most eight groups of one row
  localparam COUNT_W = 4;
  localparam RANK_W = `BCP_GROUP_W;
  localparam CROSS_W = GROUPS_PER_ROW * GROUPS_PER_ROW;
  localparam CROSS_ALL_W = LAST_ROW * CROSS_W;

  function [COUNT_W-1:0] count8;
    input [GROUPS_PER_ROW-1:0] bits;
    integer b;
    begin
      count8 = {COUNT_W{1'b0}};
      for (b = 0; b < GROUPS_PER_ROW; b = b + 1) count8 = count8 + bits[b];
    end
  endfunction

  genvar p, x, y, r, g, k;
  integer i, n;

  wire                          row_done = s_valid && s_col[0];
  wire [             ROW_W-1:0] row = s_col[`BCP_COL_W-1:1];

  // window words and keys, zero without an entry
  wire [    WINDOWS*WORD_W-1:0] win_word;
  wire [WINDOWS*FLAG_KEY_W-1:0] win_key;

  generate
    for (p = 0; p < WINDOWS; p = p + 1) begin : g_win
      assign win_word[p*WORD_W+:WORD_W] = s_present[p] ? s_word[p*WORD_W+:WORD_W] : {WORD_W{1'b0}};
      assign win_key[p*FLAG_KEY_W+:FLAG_KEY_W] = s_present[p] ? {1'b1, s_key[p*KEY_W+:KEY_W]} :
          {FLAG_KEY_W{1'b0}};
    end
  endgenerate

  // even column half of each group
  reg [GROUPS_PER_ROW*WORD_W-1:0] half_word_reg;
  reg [GROUPS_PER_ROW*FLAG_KEY_W-1:0] half_key_reg;

  always @(posedge clk) begin
    if (s_valid && !s_col[0]) begin
      for (i = 0; i < GROUPS_PER_ROW; i = i + 1) begin
        if (s_present[2*i]) begin
          half_word_reg[i*WORD_W+:WORD_W] <= win_word[2*i*WORD_W+:WORD_W];
          half_key_reg[i*FLAG_KEY_W+:FLAG_KEY_W] <= win_key[2*i*FLAG_KEY_W+:FLAG_KEY_W];
        end else begin
          half_word_reg[i*WORD_W+:WORD_W] <= win_word[(2*i+1)*WORD_W+:WORD_W];
          half_key_reg[i*FLAG_KEY_W+:FLAG_KEY_W] <= win_key[(2*i+1)*FLAG_KEY_W+:FLAG_KEY_W];
        end
      end
    end
  end

  // group candidates of the row completed by an odd column
  wire [GROUPS_PER_ROW*WORD_W-1:0] cand_word;
  wire [GROUPS_PER_ROW*FLAG_KEY_W-1:0] cand_key;

  generate
    for (x = 0; x < GROUPS_PER_ROW; x = x + 1) begin : g_cand
      wire half_present = half_key_reg[x*FLAG_KEY_W+FLAG_KEY_W-1];
      wire low_present = s_present[2*x];
      assign cand_word[x*WORD_W+:WORD_W] = half_present ? half_word_reg[x*WORD_W+:WORD_W] :
          low_present ? win_word[2*x*WORD_W+:WORD_W] : win_word[(2*x+1)*WORD_W+:WORD_W];
      assign cand_key[x*FLAG_KEY_W+:FLAG_KEY_W] = half_present ?
          half_key_reg[x*FLAG_KEY_W+:FLAG_KEY_W] : low_present ?
          win_key[2*x*FLAG_KEY_W+:FLAG_KEY_W] : win_key[(2*x+1)*FLAG_KEY_W+:FLAG_KEY_W];
    end
  endgenerate

  // candidates of the whole crossing, group g at g
  reg [`BCP_NUM_GROUPS*WORD_W-1:0] group_word_reg;
  reg [`BCP_NUM_GROUPS*FLAG_KEY_W-1:0] group_key_reg;

  always @(posedge clk) begin
    if (row_done) begin
      group_word_reg[row*GROUPS_PER_ROW*WORD_W+:GROUPS_PER_ROW*WORD_W] <= cand_word;
      group_key_reg[row*GROUPS_PER_ROW*FLAG_KEY_W+:GROUPS_PER_ROW*FLAG_KEY_W] <= cand_key;
    end
  end

  // compare the new row with the stored rows and with itself
  // stored rows hold lower group indices, so a new group must be strictly
  // larger to win a tie. results against rows at or above the new row are
  // left unused.
  wire [CROSS_ALL_W-1:0] new_beats;
  wire [    CROSS_W-1:0] pair_beats;

  generate
    for (r = 0; r < LAST_ROW; r = r + 1) begin : g_cross_row
      for (x = 0; x < GROUPS_PER_ROW; x = x + 1) begin : g_cross_new
        for (y = 0; y < GROUPS_PER_ROW; y = y + 1) begin : g_cross_old
          assign new_beats[r*CROSS_W+x*GROUPS_PER_ROW+y] = cand_key[x*FLAG_KEY_W+:FLAG_KEY_W] >
              group_key_reg[(r*GROUPS_PER_ROW+y)*FLAG_KEY_W+:FLAG_KEY_W];
        end
      end
    end

    for (x = 0; x < GROUPS_PER_ROW; x = x + 1) begin : g_pair_low
      for (y = 0; y < GROUPS_PER_ROW; y = y + 1) begin : g_pair_high
        if (x < y) begin : g_used
          assign pair_beats[x*GROUPS_PER_ROW+y] = cand_key[x*FLAG_KEY_W+:FLAG_KEY_W] >=
              cand_key[y*FLAG_KEY_W+:FLAG_KEY_W];
        end else begin : g_unused
          assign pair_beats[x*GROUPS_PER_ROW+y] = 1'b0;
        end
      end
    end
  endgenerate

  reg                   compare_valid_reg;
  reg [      ROW_W-1:0] compare_row_reg;
  reg [CROSS_ALL_W-1:0] new_beats_reg;
  reg [    CROSS_W-1:0] pair_beats_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      compare_valid_reg <= 1'b0;
    end else begin
      compare_valid_reg <= row_done;
    end
  end

  always @(posedge clk) begin
    if (row_done) begin
      compare_row_reg <= row;
      new_beats_reg   <= new_beats;
      pair_beats_reg  <= pair_beats;
    end
  end

  // per group, how many groups of each row beat it, then its rank
  wire [NUM_ROWS-1:0] compare_row_hot = {{(NUM_ROWS - 1) {1'b0}}, compare_valid_reg} << compare_row_reg;
  reg rank_load_reg;
  reg select_valid_reg;
  wire [`BCP_NUM_GROUPS*RANK_W-1:0] rank;

  always @(posedge clk) begin
    if (!rst_n) begin
      rank_load_reg    <= 1'b0;
      select_valid_reg <= 1'b0;
    end else begin
      rank_load_reg    <= compare_valid_reg && compare_row_reg == LAST_ROW;
      select_valid_reg <= rank_load_reg;
    end
  end

  generate
    for (g = 0; g < `BCP_NUM_GROUPS; g = g + 1) begin : g_group
      localparam GROUP_ROW = g / GROUPS_PER_ROW;
      localparam SLOT = g % GROUPS_PER_ROW;
      reg [RANK_W-1:0] rank_reg;

      for (r = 0; r < NUM_ROWS; r = r + 1) begin : g_by_row
        localparam ARRIVAL = (GROUP_ROW > r) ? GROUP_ROW : r;
        wire [GROUPS_PER_ROW-1:0] beaten_by;
        reg  [       COUNT_W-1:0] count_reg;

        for (x = 0; x < GROUPS_PER_ROW; x = x + 1) begin : g_other
          if (GROUP_ROW < r) begin : g_later_row
            assign beaten_by[x] = new_beats_reg[GROUP_ROW*CROSS_W+x*GROUPS_PER_ROW+SLOT];
          end else if (GROUP_ROW > r) begin : g_earlier_row
            assign beaten_by[x] = !new_beats_reg[r*CROSS_W+SLOT*GROUPS_PER_ROW+x];
          end else if (x < SLOT) begin : g_same_lower
            assign beaten_by[x] = pair_beats_reg[x*GROUPS_PER_ROW+SLOT];
          end else if (x > SLOT) begin : g_same_higher
            assign beaten_by[x] = !pair_beats_reg[SLOT*GROUPS_PER_ROW+x];
          end else begin : g_self
            assign beaten_by[x] = 1'b0;
          end
        end

        always @(posedge clk) begin
          if (compare_row_hot[ARRIVAL]) begin
            count_reg <= count8(beaten_by);
          end
        end
      end

      wire [RANK_W-1:0] low_rows = g_by_row[0].count_reg + g_by_row[1].count_reg;
      wire [RANK_W-1:0] high_rows = g_by_row[2].count_reg + g_by_row[3].count_reg;

      always @(posedge clk) begin
        if (rank_load_reg) begin
          rank_reg <= low_rows + high_rows;
        end
      end

      assign rank[g*RANK_W+:RANK_W] = rank_reg;
    end
  endgenerate

  // words by rank, overflow when the ninth group has an entry
  wire [SLOTS*WORD_W-1:0] sorted_words;
  reg                     overflow;

  generate
    for (k = 0; k < SLOTS; k = k + 1) begin : g_slot
      localparam [RANK_W-1:0] RANK = k;
      reg [WORD_W-1:0] word;

      always @(*) begin
        word = {WORD_W{1'b0}};
        for (n = 0; n < `BCP_NUM_GROUPS; n = n + 1) begin
          if (rank[n*RANK_W+:RANK_W] == RANK) word = word | group_word_reg[n*WORD_W+:WORD_W];
        end
      end

      assign sorted_words[k*WORD_W+:WORD_W] = word;
    end
  endgenerate

  always @(*) begin
    overflow = 1'b0;
    for (n = 0; n < `BCP_NUM_GROUPS; n = n + 1) begin
      if (rank[n*RANK_W+:RANK_W] == SLOTS && group_key_reg[n*FLAG_KEY_W+FLAG_KEY_W-1]) begin
        overflow = 1'b1;
      end
    end
  end

  assign m_valid    = select_valid_reg;
  assign m_words    = sorted_words;
  assign m_overflow = overflow;

endmodule
