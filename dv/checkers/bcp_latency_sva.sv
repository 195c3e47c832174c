`include "bcp_defines.vh"

module bcp_latency_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         aligned_valid,
    input logic [`BCP_WORD_INDEX_W-1:0] aligned_index,
    input logic                         image_valid,
    input logic                         pu_image_valid,
    input logic                         sums_valid,
    input logic [       `BCP_COL_W-1:0] sums_col,
    input logic                         dec_valid,
    input logic [       `BCP_COL_W-1:0] dec_col,
    input logic                         obj_valid,
    input logic                         m_result_valid,
    input logic                         m_result_sof,
    input logic                         jet_valid,
    input logic                         energy_valid,
    input logic                         m_jet_valid,
    input logic                         m_jet_sof,
    input logic                         strip_image_valid,
    input logic                         shape_valid,
    input logic [       `BCP_COL_W-1:0] shape_col
);

  localparam int WORDS = `BCP_WORDS_PER_XING;
  localparam logic [`BCP_WORD_INDEX_W-1:0] LAST_WORD = WORDS - 1;
  localparam logic [`BCP_COL_W-1:0] LAST_COL = `BCP_NUM_COLS - 1;

  // result word 0 in R + 40, aligned word 0 in R + 2
  localparam int RESULT_LATENCY = 38;

  wire word0 = aligned_valid && aligned_index == 0;
  wire first_col = dec_valid && dec_col == 0;

  // words of the result frame sent so far
  int unsigned frame_word;

  always_ff @(posedge clk) begin
    if (!rst_n) frame_word <= 0;
    else if (m_result_sof) frame_word <= 1;
    else if (m_result_valid) frame_word <= frame_word + 1;
    else frame_word <= 0;
  end

  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too

  // aligned stream, the assumption of the formal proofs
  a_aligned_next_word :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) aligned_valid && aligned_index != LAST_WORD |=> aligned_valid && aligned_index == $past(
      aligned_index
  ) + 1'b1);

  a_aligned_no_stray_word :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) aligned_valid && aligned_index != 0 |-> $past(
      aligned_valid
  ) && $past(
      aligned_index
  ) == aligned_index - 1'b1);

  // tower mapper, 12 cycles
  a_map_image_after_word0 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) word0 |-> ##12 image_valid);

  a_map_image_only_after_word0 :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) image_valid |-> $past(word0, 12));

  // pile-up unit, 4 cycles
  a_pileup_after_image :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) image_valid |-> ##4 pu_image_valid);

  a_pileup_only_after_image :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) pu_image_valid |-> $past(
      image_valid, 4
  ));

  // sum engine, 5 cycles to column 0, then one column a cycle
  a_sums_columns_after_image :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) pu_image_valid |-> ##5
      sums_valid && sums_col == 0 ##1 sums_valid && sums_col == 1 ##1 sums_valid && sums_col == 2
      ##1 sums_valid && sums_col == 3 ##1 sums_valid && sums_col == 4 ##1 sums_valid &&
      sums_col == 5 ##1 sums_valid && sums_col == 6 ##1 sums_valid && sums_col == 7);

  a_sums_column_origin :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) sums_valid |-> (sums_col == 0 && $past(
      pu_image_valid, 5
  )) || (sums_col != 0 && $past(
      sums_valid
  ) && $past(
      sums_col
  ) == sums_col - 1'b1));

  // strip image with the tower image, which the pile-up unit relies on
  a_strip_image_with_image :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) strip_image_valid == image_valid);

  // decision engine, 5 cycles, the shape codes of a column one cycle before its decisions
  a_dec_after_sums :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) sums_valid |-> ##5 dec_valid && dec_col == $past(
      sums_col, 5
  ));

  a_dec_only_after_sums :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) dec_valid |-> $past(
      sums_valid, 5
  ));

  a_shape_before_dec :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) shape_valid |=> dec_valid && dec_col == $past(
      shape_col
  ));

  a_dec_after_shape :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) dec_valid |-> $past(shape_valid));

  // object selector, 11 cycles from column 0
  a_obj_after_first_col :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) first_col |-> ##11 obj_valid);

  a_obj_only_after_first_col :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) obj_valid |-> $past(
      first_col, 11
  ));

  // output formatter, one cycle to word 0 and ten words a frame
  a_frame_after_obj :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) obj_valid |->
      ##1 m_result_valid && m_result_sof ##1 (m_result_valid && !m_result_sof) [* WORDS - 1]);

  a_sof_only_after_obj :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_result_sof |-> $past(obj_valid));

  a_valid_only_in_frame :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_result_valid && !m_result_sof |-> frame_word >= 1 && frame_word < WORDS);

  // whole path, from aligned word 0 to result word 0
  a_result_after_word0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) word0 |-> ##RESULT_LATENCY
      m_result_valid && m_result_sof ##1 (m_result_valid && !m_result_sof) [* WORDS - 1]);

  a_result_only_after_word0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_result_sof |-> $past(
      word0, RESULT_LATENCY
  ));

  // jets and energy sums with the objects, and the jet frame in the cycles of the result frame
  a_jet_with_obj :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) jet_valid == obj_valid);

  a_energy_with_obj :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) energy_valid == obj_valid);

  a_jet_frame_with_result :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_jet_valid == m_result_valid && m_jet_sof == m_result_sof);

  a_jet_frame_after_word0 :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) word0 |->
      ##RESULT_LATENCY m_jet_valid && m_jet_sof ##1 (m_jet_valid && !m_jet_sof) [* WORDS - 1]);

  // the definitions header states the same result cycle
  initial begin
    a_result_cycle_define : assert (`BCP_RESULT_WORD0_CYCLE == RESULT_LATENCY + 2);
  end

  c_frames_back_to_back :
  cover property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_result_sof && frame_word == WORDS);

endmodule

bind bcp_top bcp_latency_sva u_latency_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .aligned_valid    (aligned_valid),
    .aligned_index    (aligned_index),
    .image_valid      (image_valid),
    .pu_image_valid   (pu_image_valid),
    .sums_valid       (sums_valid),
    .sums_col         (sums_col),
    .dec_valid        (dec_valid),
    .dec_col          (dec_col),
    .obj_valid        (obj_valid),
    .m_result_valid   (m_result_valid),
    .m_result_sof     (m_result_sof),
    .jet_valid        (jet_valid),
    .energy_valid     (energy_valid),
    .m_jet_valid      (m_jet_valid),
    .m_jet_sof        (m_jet_sof),
    .strip_image_valid(strip_image_valid),
    .shape_valid      (shape_valid),
    .shape_col        (shape_col)
);
