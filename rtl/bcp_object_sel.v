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
    input wire [          `BCP_ZEROED_ALL_W-1:0] s_zeroed,

    output wire                         m_valid,
    output wire [   `BCP_OBJECTS_W-1:0] m_objects,
    output wire [ `BCP_NUM_OBJECTS-1:0] m_keys,
    output wire [     `BCP_MULTS_W-1:0] m_mults,
    output wire                         m_overflow,
    output wire [     `BCP_BUNCH_W-1:0] m_bunch,
    output wire [       `BCP_SEQ_W-1:0] m_seq,
    output wire                         m_token,
    output wire [`BCP_ZEROED_ALL_W-1:0] m_zeroed
);

  localparam WINDOWS = `BCP_WIN_PER_COL;
  localparam [`BCP_COL_W-1:0] LAST_COL = {`BCP_COL_W{1'b1}};
  localparam SETS = `BCP_NUM_SETS;
  localparam WORD_W = `BCP_WORD_W;
  localparam SORT_W = WORD_W + 1;
  localparam SLOTS = `BCP_NUM_OBJECTS;
  localparam ET_W = `BCP_ET_W;
  localparam PHI_FIELD_W = `BCP_OBJ_ETA_LSB - `BCP_OBJ_PHI_LSB;
  localparam ETA_FIELD_W = `BCP_OBJ_HITS_LSB - `BCP_OBJ_ETA_LSB;
  localparam COLUMN_HITS_W = 5;
  localparam [`BCP_MULT_W-1:0] MULT_MAX = {`BCP_MULT_W{1'b1}};

  function [COLUMN_HITS_W-1:0] count16;
    input [WINDOWS-1:0] bits;
    integer b;
    begin
      count16 = {COLUMN_HITS_W{1'b0}};
      for (b = 0; b < WINDOWS; b = b + 1) count16 = count16 + bits[b];
    end
  endfunction

  genvar p, k;

  // column order
  reg                   in_order_reg;
  reg                   in_order_next;
  reg  [`BCP_COL_W-1:0] next_col_reg;
  reg  [`BCP_COL_W-1:0] next_col_next;

  wire                  col_ok = s_valid && (s_col == 0 || (in_order_reg && s_col == next_col_reg));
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

  // window object words with the key flag above them, and keys
  wire [WINDOWS*SORT_W-1:0] win_word;
  wire [  WINDOWS*ET_W-1:0] win_key;
  wire [       WINDOWS-1:0] win_obj;

  generate
    for (p = 0; p < WINDOWS; p = p + 1) begin : g_win
      localparam [PHI_FIELD_W-1:0] PHI = p;
      wire [SETS-1:0] hits = s_hits[p*SETS+:SETS];
      wire [ET_W-1:0] em_et = s_em_et[p*ET_W+:ET_W];
      wire [ET_W-1:0] tau_et = s_tau_et[p*ET_W+:ET_W];

      assign win_obj[p] = s_local_max[p] && (|hits);
      assign win_word[p*SORT_W+:SORT_W] = {
        s_tau[p],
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
      assign win_key[p*ET_W+:ET_W] = s_tau[p] ? tau_et : em_et;
    end
  endgenerate

  // one object per group, ranked by key
  wire                    select_valid;
  wire [SLOTS*SORT_W-1:0] sorted_words;
  wire                    overflow;

  bcp_rank_sort #(
      .KEY_W (ET_W),
      .WORD_W(SORT_W)
  ) u_rank_sort (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (col_ok),
      .s_col     (s_col),
      .s_present (win_obj),
      .s_key     (win_key),
      .s_word    (win_word),
      .m_valid   (select_valid),
      .m_words   (sorted_words),
      .m_overflow(overflow)
  );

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
  reg [     `BCP_BUNCH_W-1:0] bunch_reg;
  reg [       `BCP_SEQ_W-1:0] seq_reg;
  reg                         token_reg;
  reg [`BCP_ZEROED_ALL_W-1:0] zeroed_reg;

  always @(posedge clk) begin
    if (xing_done) begin
      bunch_reg  <= s_bunch;
      seq_reg    <= s_seq;
      token_reg  <= s_token;
      zeroed_reg <= s_zeroed;
    end
  end

  // key flags split off the sorted words
  reg     [`BCP_OBJECTS_W-1:0] sorted_objects;
  reg     [         SLOTS-1:0] sorted_keys;
  integer                      slot;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      sorted_objects[slot*WORD_W+:WORD_W] = sorted_words[slot*SORT_W+:WORD_W];
      sorted_keys[slot] = sorted_words[slot*SORT_W+WORD_W];
    end
  end

  // outputs
  reg                         valid_reg;
  reg [   `BCP_OBJECTS_W-1:0] objects_reg;
  reg [            SLOTS-1:0] keys_reg;
  reg [     `BCP_MULTS_W-1:0] mults_reg;
  reg                         overflow_reg;
  reg [     `BCP_BUNCH_W-1:0] out_bunch_reg;
  reg [       `BCP_SEQ_W-1:0] out_seq_reg;
  reg                         out_token_reg;
  reg [`BCP_ZEROED_ALL_W-1:0] out_zeroed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= select_valid;
    end
  end

  always @(posedge clk) begin
    if (select_valid) begin
      objects_reg    <= sorted_objects;
      keys_reg       <= sorted_keys;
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
  assign m_keys     = keys_reg;
  assign m_mults    = mults_reg;
  assign m_overflow = overflow_reg;
  assign m_bunch    = out_bunch_reg;
  assign m_seq      = out_seq_reg;
  assign m_token    = out_token_reg;
  assign m_zeroed   = out_zeroed_reg;

endmodule
