`include "bcp_defines.vh"

module bcp_side_merge (
    input wire clk,
    input wire rst_n,

    input wire                              s_valid,
    input wire [     `BCP_WORD_INDEX_W-1:0] s_index,
    input wire [`BCP_SIDE_LINKS_DATA_W-1:0] s_data,
    input wire [   `BCP_NUM_SIDE_LINKS-1:0] s_used,
    input wire [        `BCP_OBJECTS_W-1:0] s_list_objects,
    input wire [          `BCP_MULTS_W-1:0] s_list_mults,
    input wire                              s_list_overflow,
    input wire                              s_list_tree_error,
    input wire [   `BCP_NUM_SIDE_LINKS-1:0] s_list_enable,
    input wire [          `BCP_BUNCH_W-1:0] s_bunch,
    input wire [            `BCP_SEQ_W-1:0] s_seq,
    input wire                              s_token,
    input wire                              s_delay_change,

    output wire [`BCP_WORD_W-1:0] m_side_data,
    output wire                   m_side_valid,
    output wire                   m_side_sof,
    output wire [ `BCP_SEQ_W-1:0] m_side_seq,
    output wire                   side_commit_done
);

  localparam WORD_W = `BCP_WORD_W;
  localparam INDEX_W = `BCP_WORD_INDEX_W;
  localparam LISTS = `BCP_NUM_SIDE_LINKS + 1;
  localparam SLOTS = `BCP_NUM_OBJECTS;
  localparam CANDIDATES = `BCP_SIDE_MERGE_OBJECTS;
  localparam ORDER_W = `BCP_SIDE_ORDER_W;
  localparam RANK_W = `BCP_SIDE_RANK_W;
  localparam COUNT_W = `BCP_SIDE_COUNT_W;
  localparam ET_W = `BCP_ET_W;
  localparam CHIP_W = `BCP_CHIP_ID_W;
  localparam MULT_W = `BCP_MULT_W;
  localparam SETS = `BCP_NUM_SETS;
  localparam SUM_W = MULT_W + 2;
  localparam [MULT_W-1:0] MULT_MAX = {MULT_W{1'b1}};
  localparam [INDEX_W-1:0] LAST_INDEX = `BCP_WORDS_PER_XING - 1;
  localparam [INDEX_W-1:0] LAST_OBJECT_WORD = SLOTS;
  localparam [RANK_W-1:0] OVERFLOW_RANK = SLOTS;
  localparam HEADER_W = `BCP_SF_MULT_LSB + `BCP_MULTS_W;

  // valid bit, key, then chip id and group index inverted so that lower wins
  /* verilator lint_off UNUSEDSIGNAL */
  function [ORDER_W-1:0] order_key;
    input [WORD_W-1:0] word;
    begin
      order_key = {
        word[`BCP_OBJ_VALID],
        word[`BCP_SOBJ_KEY_TAU] ? word[`BCP_OBJ_TAU_ET_LSB+:ET_W] : word[`BCP_OBJ_EM_ET_LSB+:ET_W],
        ~word[`BCP_SOBJ_CHIP_ID_LSB+:CHIP_W],
        ~word[`BCP_OBJ_ETA_LSB+1+:2],
        ~word[`BCP_OBJ_PHI_LSB+1+:3]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [COUNT_W-1:0] count8;
    input [SLOTS-1:0] bits;
    integer b;
    begin
      count8 = {COUNT_W{1'b0}};
      for (b = 0; b < SLOTS; b = b + 1) count8 = count8 + bits[b];
    end
  endfunction

  genvar c, x, y, k, l;
  integer n;

  wire header_word = s_valid && s_index == 0;
  wire last_word = s_valid && s_index == LAST_INDEX;

  // order keys of the arriving lane words
  wire [LISTS*ORDER_W-1:0] key_in;

  generate
    for (l = 1; l < LISTS; l = l + 1) begin : g_key_in
      assign key_in[l*ORDER_W+:ORDER_W] = order_key(s_data[(l-1)*WORD_W+:WORD_W]);
    end
  endgenerate
  assign key_in[0+:ORDER_W] = {ORDER_W{1'b0}};

  // stored candidates of the release in progress
  wire [CANDIDATES*ORDER_W-1:0] key;
  wire [ CANDIDATES*WORD_W-1:0] word;

  generate
    for (c = 0; c < CANDIDATES; c = c + 1) begin : g_store
      localparam LIST = c / SLOTS;
      localparam ARRIVAL_AT = (LIST == 0) ? 0 : c % SLOTS + 1;
      localparam [INDEX_W-1:0] ARRIVAL = ARRIVAL_AT[INDEX_W-1:0];
      reg [ORDER_W-1:0] key_reg;

      if (LIST == 0) begin : g_own
        always @(posedge clk) begin
          if (header_word) key_reg <= order_key(s_list_objects[c*WORD_W+:WORD_W]);
        end
        assign word[c*WORD_W+:WORD_W] = s_list_objects[c*WORD_W+:WORD_W];
      end else begin : g_lane
        reg [WORD_W-1:0] word_reg;
        always @(posedge clk) begin
          if (s_valid && s_index == ARRIVAL) begin
            key_reg  <= key_in[LIST*ORDER_W+:ORDER_W];
            word_reg <= s_data[(LIST-1)*WORD_W+:WORD_W];
          end
        end
        assign word[c*WORD_W+:WORD_W] = word_reg;
      end

      assign key[c*ORDER_W+:ORDER_W] = key_reg;
    end
  endgenerate

  // pair comparisons
  // each pair is compared once, when the later of its two words arrives, with
  // the own list taken from the keys stored with word 0. the lower candidate
  // index wins a tie, which gives the input and position rules.
  wire [CANDIDATES*CANDIDATES-1:0] beats;

  generate
    for (x = 0; x < CANDIDATES; x = x + 1) begin : g_first
      for (y = 0; y < CANDIDATES; y = y + 1) begin : g_second
        localparam LIST_X = x / SLOTS;
        localparam LIST_Y = y / SLOTS;
        localparam ARRIVAL_X = (LIST_X == 0) ? 0 : x % SLOTS + 1;
        localparam ARRIVAL_Y = (LIST_Y == 0) ? 0 : y % SLOTS + 1;
        localparam LATER = (ARRIVAL_X > ARRIVAL_Y) ? ARRIVAL_X : ARRIVAL_Y;
        localparam COMPARE_AT = (LATER == 0) ? 1 : LATER;
        localparam [INDEX_W-1:0] COMPARE_INDEX = COMPARE_AT[INDEX_W-1:0];

        if (x < y) begin : g_pair
          wire [ORDER_W-1:0] key_x = (ARRIVAL_X == COMPARE_AT) ?
              key_in[LIST_X*ORDER_W+:ORDER_W] : key[x*ORDER_W+:ORDER_W];
          wire [ORDER_W-1:0] key_y = (ARRIVAL_Y == COMPARE_AT) ?
              key_in[LIST_Y*ORDER_W+:ORDER_W] : key[y*ORDER_W+:ORDER_W];
          reg win_reg;

          always @(posedge clk) begin
            if (s_valid && s_index == COMPARE_INDEX) win_reg <= key_x >= key_y;
          end

          assign beats[y*CANDIDATES+x] = win_reg;
          assign beats[x*CANDIDATES+y] = !win_reg;
        end else if (x == y) begin : g_self
          assign beats[x*CANDIDATES+y] = 1'b0;
        end
      end
    end
  endgenerate

  // received header fields, taken with lane word 0
  reg [LISTS-2:0] lane_overflow_reg;
  reg [LISTS-2:0] lane_tree_error_reg;
  reg [(LISTS-1)*`BCP_MULTS_W-1:0] lane_mults_reg;

  always @(posedge clk) begin
    if (header_word) begin
      for (n = 0; n < LISTS - 1; n = n + 1) begin
        lane_overflow_reg[n] <= s_data[n*WORD_W+`BCP_SF_OVERFLOW];
        lane_tree_error_reg[n] <= s_data[n*WORD_W+`BCP_SF_TREE_ERROR];
        lane_mults_reg[n*`BCP_MULTS_W+:`BCP_MULTS_W] <= s_data[n*WORD_W+`BCP_SF_MULT_LSB+:`BCP_MULTS_W];
      end
    end
  end

  // crossing fields, flags and multiplicity sums, taken with lane word 9
  reg [LISTS-2:0] used_reg;
  reg [CANDIDATES*WORD_W-1:0] candidate_reg;
  reg list_overflow_reg;
  reg tree_error_reg;
  reg [LISTS-2:0] zeroed_reg;
  reg [`BCP_MULTS_W-1:0] mults_reg;
  reg [`BCP_BUNCH_W-1:0] bunch_reg;
  reg [`BCP_SEQ_W-1:0] seq_reg;
  reg token_reg;
  reg delay_change_reg;

  wire [LISTS-2:0] zeroed = s_list_enable & ~s_used;
  wire [LISTS-2:0] used_overflow = s_used & lane_overflow_reg;
  wire [LISTS-2:0] used_tree_error = s_used & lane_tree_error_reg;
  reg [`BCP_MULTS_W-1:0] mults_sum;
  reg [SUM_W-1:0] set_sum;

  always @(*) begin
    for (n = 0; n < SETS; n = n + 1) begin
      set_sum = {2'b00, s_list_mults[n*MULT_W+:MULT_W]};
      if (s_used[0]) set_sum = set_sum + {2'b00, lane_mults_reg[n*MULT_W+:MULT_W]};
      if (s_used[1]) set_sum = set_sum + {2'b00, lane_mults_reg[`BCP_MULTS_W+n*MULT_W+:MULT_W]};
      mults_sum[n*MULT_W+:MULT_W] = (set_sum > {2'b00, MULT_MAX}) ? MULT_MAX : set_sum[MULT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (last_word) begin
      used_reg          <= s_used;
      candidate_reg     <= word;
      list_overflow_reg <= s_list_overflow || |used_overflow;
      tree_error_reg    <= s_list_tree_error || |zeroed || |used_tree_error;
      zeroed_reg        <= zeroed;
      mults_reg         <= mults_sum;
      bunch_reg         <= s_bunch;
      seq_reg           <= s_seq;
      token_reg         <= s_token;
      delay_change_reg  <= s_delay_change;
    end
  end

  // stage valids: counts, ranks, slot decode, slot words
  reg count_valid_reg;
  reg rank_valid_reg;
  reg decode_valid_reg;
  reg select_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg  <= 1'b0;
      rank_valid_reg   <= 1'b0;
      decode_valid_reg <= 1'b0;
      select_valid_reg <= 1'b0;
    end else begin
      count_valid_reg  <= last_word;
      rank_valid_reg   <= count_valid_reg;
      decode_valid_reg <= rank_valid_reg;
      select_valid_reg <= decode_valid_reg;
    end
  end

  // beats of each candidate by list, then ranks among the used lists
  wire [CANDIDATES*RANK_W-1:0] rank;
  wire [CANDIDATES-1:0] selectable;

  generate
    for (y = 0; y < CANDIDATES; y = y + 1) begin : g_rank
      localparam LIST = y / SLOTS;
      reg [LISTS*COUNT_W-1:0] count_reg;
      reg [RANK_W-1:0] rank_reg;

      always @(posedge clk) begin
        if (last_word) begin
          for (n = 0; n < LISTS; n = n + 1) begin
            count_reg[n*COUNT_W+:COUNT_W] <= count8(beats[y*CANDIDATES+n*SLOTS+:SLOTS]);
          end
        end
      end

      wire [COUNT_W-1:0] own_count = count_reg[0+:COUNT_W];
      wire [COUNT_W-1:0] a_count = used_reg[0] ? count_reg[COUNT_W+:COUNT_W] : {COUNT_W{1'b0}};
      wire [COUNT_W-1:0] b_count = used_reg[1] ? count_reg[2*COUNT_W+:COUNT_W] : {COUNT_W{1'b0}};

      always @(posedge clk) begin
        if (count_valid_reg) rank_reg <= own_count + a_count + b_count;
      end

      assign rank[y*RANK_W+:RANK_W] = rank_reg;
      if (LIST == 0) begin : g_own
        assign selectable[y] = candidate_reg[y*WORD_W+`BCP_OBJ_VALID];
      end else begin : g_lane
        assign selectable[y] = used_reg[LIST-1] && candidate_reg[y*WORD_W+`BCP_OBJ_VALID];
      end
    end
  endgenerate

  // slot decode, overflow when a ninth object has a rank
  wire [SLOTS*CANDIDATES-1:0] slot_hot;
  reg merge_overflow_reg;
  reg merge_overflow;

  always @(*) begin
    merge_overflow = 1'b0;
    for (n = 0; n < CANDIDATES; n = n + 1) begin
      if (selectable[n] && rank[n*RANK_W+:RANK_W] == OVERFLOW_RANK) merge_overflow = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rank_valid_reg) merge_overflow_reg <= merge_overflow;
  end

  generate
    for (k = 0; k < SLOTS; k = k + 1) begin : g_decode
      localparam [RANK_W-1:0] RANK = k;
      reg [CANDIDATES-1:0] hot_reg;

      always @(posedge clk) begin
        if (rank_valid_reg) begin
          for (n = 0; n < CANDIDATES; n = n + 1) begin
            hot_reg[n] <= selectable[n] && rank[n*RANK_W+:RANK_W] == RANK;
          end
        end
      end

      assign slot_hot[k*CANDIDATES+:CANDIDATES] = hot_reg;
    end
  endgenerate

  // slot words
  wire [SLOTS*WORD_W-1:0] slot;

  generate
    for (k = 0; k < SLOTS; k = k + 1) begin : g_select
      reg [WORD_W-1:0] selected;
      reg [WORD_W-1:0] word_reg;

      always @(*) begin
        selected = {WORD_W{1'b0}};
        for (n = 0; n < CANDIDATES; n = n + 1) begin
          if (slot_hot[k*CANDIDATES+n]) selected = selected | candidate_reg[n*WORD_W+:WORD_W];
        end
      end

      always @(posedge clk) begin
        if (decode_valid_reg) word_reg <= selected;
      end

      assign slot[k*WORD_W+:WORD_W] = word_reg;
    end
  endgenerate

  // frame sequencer
  reg [WORD_W-1:0] data_reg;
  reg [WORD_W-1:0] data_next;
  reg valid_reg;
  reg valid_next;
  reg sof_reg;
  reg sof_next;
  reg [INDEX_W-1:0] index_reg;
  reg [INDEX_W-1:0] index_next;
  reg [`BCP_SEQ_W-1:0] frame_seq_reg;
  reg [`BCP_SEQ_W-1:0] frame_seq_next;
  reg frame_done_reg;
  reg frame_done_next;
  reg done_reg;
  reg done_next;
  reg [`BCP_CRC_W-1:0] crc_reg;
  reg [`BCP_CRC_W-1:0] crc_next;
  wire [`BCP_CRC_W-1:0] crc_step;

  wire [HEADER_W-1:0] header = {
    mults_reg, zeroed_reg, tree_error_reg, list_overflow_reg || merge_overflow_reg, bunch_reg
  };

  // the crc runs over the words already on the port
  bcp_crc32_d64 u_crc (
      .crc_in (crc_reg),
      .data   (data_reg),
      .crc_out(crc_step)
  );

  always @(*) begin
    data_next       = {WORD_W{1'b0}};
    valid_next      = 1'b0;
    sof_next        = 1'b0;
    index_next      = index_reg;
    frame_seq_next  = frame_seq_reg;
    frame_done_next = frame_done_reg;
    done_next       = 1'b0;
    crc_next        = crc_reg;

    if (valid_reg && index_reg < LAST_OBJECT_WORD) crc_next = crc_step;

    if (select_valid_reg) begin
      data_next       = {{(WORD_W - HEADER_W) {1'b0}}, header};
      valid_next      = 1'b1;
      sof_next        = 1'b1;
      index_next      = {INDEX_W{1'b0}};
      frame_seq_next  = seq_reg;
      frame_done_next = token_reg && delay_change_reg;
      crc_next        = `BCP_CRC_SEED;
    end else if (valid_reg && index_reg != LAST_INDEX) begin
      valid_next = 1'b1;
      index_next = index_reg + 1'b1;
      if (index_reg == LAST_OBJECT_WORD) begin
        data_next = {{(WORD_W - `BCP_CRC_W) {1'b0}}, crc_step ^ `BCP_CRC_XOROUT};
        done_next = frame_done_reg;
      end else begin
        data_next = slot[index_reg[INDEX_W-2:0]*WORD_W+:WORD_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      data_reg  <= {WORD_W{1'b0}};
      valid_reg <= 1'b0;
      sof_reg   <= 1'b0;
      index_reg <= {INDEX_W{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      data_reg  <= data_next;
      valid_reg <= valid_next;
      sof_reg   <= sof_next;
      index_reg <= index_next;
      done_reg  <= done_next;
    end
  end

  always @(posedge clk) begin
    frame_seq_reg  <= frame_seq_next;
    frame_done_reg <= frame_done_next;
    crc_reg        <= crc_next;
  end

  assign m_side_data      = data_reg;
  assign m_side_valid     = valid_reg;
  assign m_side_sof       = sof_reg;
  assign m_side_seq       = frame_seq_reg;
  assign side_commit_done = done_reg;

endmodule
