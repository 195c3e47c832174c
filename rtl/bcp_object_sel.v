`include "bcp_defines.vh"

module bcp_object_sel (
    input wire clk,
    input wire rst_n,

    input wire                                   s_valid,
    input wire [                 `BCP_COL_W-1:0] s_col,
    input wire [                `BCP_HITS_W-1:0] s_hits,
    input wire [           `BCP_WIN_PER_COL-1:0] s_tau,
    input wire [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] s_em_et,
    input wire [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] s_tau_et,
    input wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] s_roi,
    input wire [           `BCP_WIN_PER_COL-1:0] s_local_max,
    input wire [           `BCP_WIN_PER_COL-1:0] s_sat,
    input wire [           `BCP_WIN_PER_COL-1:0] s_link_err,
    input wire [               `BCP_BUNCH_W-1:0] s_bunch,
    input wire [                 `BCP_SEQ_W-1:0] s_seq,
    input wire                                   s_token,
    input wire [             `BCP_NUM_LINKS-1:0] s_zeroed,

    output wire                      m_valid,
    output wire [`BCP_OBJECTS_W-1:0] m_objects,
    output wire [  `BCP_MULTS_W-1:0] m_mults,
    output wire                      m_overflow,
    output wire [  `BCP_BUNCH_W-1:0] m_bunch,
    output wire [    `BCP_SEQ_W-1:0] m_seq,
    output wire                      m_token,
    output wire [`BCP_NUM_LINKS-1:0] m_zeroed
);

  localparam WINDOWS = `BCP_WIN_PER_COL;
  localparam GROUPS_PER_ROW = `BCP_CORE_PHI / 2;
  localparam NUM_ROWS = `BCP_CORE_ETA / 2;
  localparam ROW_W = `BCP_COL_W - 1;
  localparam [`BCP_COL_W-1:0] LAST_COL = {`BCP_COL_W{1'b1}};
  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};
  localparam SETS = `BCP_NUM_SETS;
  localparam WORD_W = `BCP_WORD_W;
  localparam PHI_FIELD_W = `BCP_OBJ_ETA_LSB - `BCP_OBJ_PHI_LSB;
  localparam ETA_FIELD_W = `BCP_OBJ_HITS_LSB - `BCP_OBJ_ETA_LSB;

  // sort key: object flag above the cluster et
  localparam KEY_W = `BCP_ET_W + 1;

  // a group is beaten by at most eight groups of one row
  localparam COUNT_W = 4;
  localparam RANK_W = `BCP_GROUP_W;
  localparam CROSS_W = GROUPS_PER_ROW * GROUPS_PER_ROW;
  localparam CROSS_ALL_W = LAST_ROW * CROSS_W;
  localparam COLUMN_HITS_W = 5;
  localparam [`BCP_MULT_W-1:0] MULT_MAX = {`BCP_MULT_W{1'b1}};

  function [COUNT_W-1:0] count8;
    input [GROUPS_PER_ROW-1:0] bits;
    integer b;
    begin
      count8 = {COUNT_W{1'b0}};
      for (b = 0; b < GROUPS_PER_ROW; b = b + 1) count8 = count8 + bits[b];
    end
  endfunction

  function [COLUMN_HITS_W-1:0] count16;
    input [WINDOWS-1:0] bits;
    integer b;
    begin
      count16 = {COLUMN_HITS_W{1'b0}};
      for (b = 0; b < WINDOWS; b = b + 1) count16 = count16 + bits[b];
    end
  endfunction

  genvar p, x, y, r, g, k;
  integer i, n;

  // column order
  reg                   in_order_reg;
  reg                   in_order_next;
  reg  [`BCP_COL_W-1:0] next_col_reg;
  reg  [`BCP_COL_W-1:0] next_col_next;

  wire                  col_ok = s_valid && (s_col == 0 || (in_order_reg && s_col == next_col_reg));
  wire                  row_done = col_ok && s_col[0];
  wire [     ROW_W-1:0] row = s_col[`BCP_COL_W-1:1];
  wire                  xing_done = col_ok && s_col == LAST_COL;

  always @(*) begin
    in_order_next = in_order_reg;
    next_col_next = next_col_reg;
    if (s_valid) begin
      in_order_next = col_ok && !xing_done;
      next_col_next = s_col + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_order_reg <= 1'b0;
      next_col_reg <= {`BCP_COL_W{1'b0}};
    end else begin
      in_order_reg <= in_order_next;
      next_col_reg <= next_col_next;
    end
  end

  // window object words and keys
  wire [WINDOWS*WORD_W-1:0] win_word;
  wire [ WINDOWS*KEY_W-1:0] win_key;
  wire [       WINDOWS-1:0] win_obj;

  generate
    for (p = 0; p < WINDOWS; p = p + 1) begin : g_win
      localparam [PHI_FIELD_W-1:0] PHI = p;
      wire [SETS-1:0] hits = s_hits[p*SETS+:SETS];
      wire [`BCP_ET_W-1:0] em_et = s_em_et[p*`BCP_ET_W+:`BCP_ET_W];
      wire [`BCP_ET_W-1:0] tau_et = s_tau_et[p*`BCP_ET_W+:`BCP_ET_W];
      wire [WORD_W-1:0] word;

      assign win_obj[p] = s_local_max[p] && (|hits);
      assign word = {
        s_link_err[p],
        s_sat[p],
        s_roi[p*`BCP_ROI_W+:`BCP_ROI_W],
        tau_et,
        em_et,
        hits,
        s_col[ETA_FIELD_W-1:0],
        PHI,
        1'b1
      };
      assign win_word[p*WORD_W+:WORD_W] = win_obj[p] ? word : {WORD_W{1'b0}};
      assign win_key[p*KEY_W+:KEY_W] = win_obj[p] ? {1'b1, s_tau[p] ? tau_et : em_et} :
          {KEY_W{1'b0}};
    end
  endgenerate

  // even column half of each group
  reg [GROUPS_PER_ROW*WORD_W-1:0] half_word_reg;
  reg [ GROUPS_PER_ROW*KEY_W-1:0] half_key_reg;

  always @(posedge clk) begin
    if (col_ok && !s_col[0]) begin
      for (i = 0; i < GROUPS_PER_ROW; i = i + 1) begin
        if (win_obj[2*i]) begin
          half_word_reg[i*WORD_W+:WORD_W] <= win_word[2*i*WORD_W+:WORD_W];
          half_key_reg[i*KEY_W+:KEY_W]    <= win_key[2*i*KEY_W+:KEY_W];
        end else begin
          half_word_reg[i*WORD_W+:WORD_W] <= win_word[(2*i+1)*WORD_W+:WORD_W];
          half_key_reg[i*KEY_W+:KEY_W]    <= win_key[(2*i+1)*KEY_W+:KEY_W];
        end
      end
    end
  end

  // group candidates of the row completed by an odd column
  wire [GROUPS_PER_ROW*WORD_W-1:0] cand_word;
  wire [ GROUPS_PER_ROW*KEY_W-1:0] cand_key;

  generate
    for (x = 0; x < GROUPS_PER_ROW; x = x + 1) begin : g_cand
      wire half_obj = half_key_reg[x*KEY_W+KEY_W-1];
      wire low_obj = win_obj[2*x];
      assign cand_word[x*WORD_W+:WORD_W] = half_obj ? half_word_reg[x*WORD_W+:WORD_W] :
          low_obj ? win_word[2*x*WORD_W+:WORD_W] : win_word[(2*x+1)*WORD_W+:WORD_W];
      assign cand_key[x*KEY_W+:KEY_W] = half_obj ? half_key_reg[x*KEY_W+:KEY_W] :
          low_obj ? win_key[2*x*KEY_W+:KEY_W] : win_key[(2*x+1)*KEY_W+:KEY_W];
    end
  endgenerate

  // candidates of the whole crossing, group g at g
  reg [`BCP_NUM_GROUPS*WORD_W-1:0] group_word_reg;
  reg [ `BCP_NUM_GROUPS*KEY_W-1:0] group_key_reg;

  always @(posedge clk) begin
    if (row_done) begin
      group_word_reg[row*GROUPS_PER_ROW*WORD_W+:GROUPS_PER_ROW*WORD_W] <= cand_word;
      group_key_reg[row*GROUPS_PER_ROW*KEY_W+:GROUPS_PER_ROW*KEY_W]    <= cand_key;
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
          assign new_beats[r*CROSS_W+x*GROUPS_PER_ROW+y] =
              cand_key[x*KEY_W+:KEY_W] > group_key_reg[(r*GROUPS_PER_ROW+y)*KEY_W+:KEY_W];
        end
      end
    end

    for (x = 0; x < GROUPS_PER_ROW; x = x + 1) begin : g_pair_low
      for (y = 0; y < GROUPS_PER_ROW; y = y + 1) begin : g_pair_high
        if (x < y) begin : g_used
          assign pair_beats[x*GROUPS_PER_ROW+y] = cand_key[x*KEY_W+:KEY_W] >= cand_key[y*KEY_W+:KEY_W];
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

  // multiplicities, one column at a time
  reg [SETS*COLUMN_HITS_W-1:0] column_hits_reg;
  reg                          column_first_reg;
  reg                          column_valid_reg;
  reg [  SETS*`BCP_MULT_W-1:0] mult_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      column_valid_reg <= 1'b0;
    end else begin
      column_valid_reg <= col_ok;
    end
  end

  generate
    for (k = 0; k < SETS; k = k + 1) begin : g_mult
      wire [WINDOWS-1:0] set_hits;
      wire [`BCP_MULT_W-1:0] base = column_first_reg ? {`BCP_MULT_W{1'b0}} :
          mult_reg[k*`BCP_MULT_W+:`BCP_MULT_W];
      wire [COLUMN_HITS_W:0] sum = {{(COLUMN_HITS_W + 1 - `BCP_MULT_W) {1'b0}}, base} +
          {1'b0, column_hits_reg[k*COLUMN_HITS_W+:COLUMN_HITS_W]};

      for (p = 0; p < WINDOWS; p = p + 1) begin : g_window
        assign set_hits[p] = s_hits[p*SETS+k];
      end

      always @(posedge clk) begin
        if (col_ok) begin
          column_hits_reg[k*COLUMN_HITS_W+:COLUMN_HITS_W] <= count16(set_hits);
        end
        if (column_valid_reg) begin
          mult_reg[k*`BCP_MULT_W+:`BCP_MULT_W] <= (sum > {{(COLUMN_HITS_W + 1 - `BCP_MULT_W) {1'b0}}, MULT_MAX}) ? MULT_MAX : sum[`BCP_MULT_W-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (col_ok) begin
      column_first_reg <= s_col == 0;
    end
  end

  // crossing fields, taken with the last column
  reg [  `BCP_BUNCH_W-1:0] bunch_reg;
  reg [    `BCP_SEQ_W-1:0] seq_reg;
  reg                      token_reg;
  reg [`BCP_NUM_LINKS-1:0] zeroed_reg;

  always @(posedge clk) begin
    if (xing_done) begin
      bunch_reg  <= s_bunch;
      seq_reg    <= s_seq;
      token_reg  <= s_token;
      zeroed_reg <= s_zeroed;
    end
  end

  // objects by rank, overflow when the ninth group has an object
  wire [`BCP_OBJECTS_W-1:0] sorted_words;
  reg                       overflow;

  generate
    for (k = 0; k < `BCP_NUM_OBJECTS; k = k + 1) begin : g_slot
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
      if (rank[n*RANK_W+:RANK_W] == `BCP_NUM_OBJECTS && group_key_reg[n*KEY_W+KEY_W-1]) begin
        overflow = 1'b1;
      end
    end
  end

  // outputs
  reg                      valid_reg;
  reg [`BCP_OBJECTS_W-1:0] objects_reg;
  reg [  `BCP_MULTS_W-1:0] mults_reg;
  reg                      overflow_reg;
  reg [  `BCP_BUNCH_W-1:0] out_bunch_reg;
  reg [    `BCP_SEQ_W-1:0] out_seq_reg;
  reg                      out_token_reg;
  reg [`BCP_NUM_LINKS-1:0] out_zeroed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= select_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (select_valid_reg) begin
      objects_reg    <= sorted_words;
      mults_reg      <= mult_reg;
      overflow_reg   <= overflow;
      out_bunch_reg  <= bunch_reg;
      out_seq_reg    <= seq_reg;
      out_token_reg  <= token_reg;
      out_zeroed_reg <= zeroed_reg;
    end
  end

  assign m_valid    = valid_reg;
  assign m_objects  = objects_reg;
  assign m_mults    = mults_reg;
  assign m_overflow = overflow_reg;
  assign m_bunch    = out_bunch_reg;
  assign m_seq      = out_seq_reg;
  assign m_token    = out_token_reg;
  assign m_zeroed   = out_zeroed_reg;

endmodule
