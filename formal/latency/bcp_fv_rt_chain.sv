`include "bcp_defines.vh"

module bcp_fv_rt_chain (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               aligned_valid,
    input wire [      `BCP_WORD_INDEX_W-1:0] aligned_index,
    input wire [      `BCP_LINKS_DATA_W-1:0] aligned_data,
    input wire [           `BCP_BUNCH_W-1:0] aligned_bunch,
    input wire [             `BCP_SEQ_W-1:0] aligned_seq,
    input wire                               aligned_token,
    input wire [        `BCP_ALL_LSTS_W-1:0] aligned_status,
    input wire [`BCP_STRIP_LINKS_DATA_W-1:0] aligned_strip_data,
    input wire [   `BCP_NUM_STRIP_LINKS-1:0] aligned_strip_enable,
    input wire                               commit_pending,
    input wire [        `BCP_REG_ADDR_W-1:0] reg_addr,
    input wire [        `BCP_REG_DATA_W-1:0] reg_wdata,
    input wire                               reg_write,
    input wire                               reg_read,
    input wire [          `BCP_RB_UNITS-1:0] reg_sel
);

  localparam COLS = `BCP_NUM_COLS;
  localparam WORDS = `BCP_WORDS_PER_XING;

  // cycles from aligned word 0, as in the internal schedule less two
  localparam IMAGE_LATENCY = 12;
  localparam PILEUP_LATENCY = 16;
  localparam SUMS_LATENCY = 21;
  localparam SHAPE_LATENCY = 25;
  localparam DEC_LATENCY = 26;
  localparam OBJ_LATENCY = 37;
  localparam RESULT_LATENCY = 38;
  localparam DEPTH = RESULT_LATENCY + WORDS - 1;
  localparam HISTORY = RESULT_LATENCY + WORDS;

  wire [`BCP_RB_UNITS*`BCP_REG_DATA_W-1:0] reg_rdata;
  wire [                `BCP_RB_UNITS-1:0] reg_ack;
  wire [                `BCP_RB_UNITS-1:0] reg_err;
  wire [                  `BCP_WORD_W-1:0] m_result_data;
  wire                                     m_result_valid;
  wire                                     m_result_sof;
  wire                                     commit_done;
  wire [                  `BCP_WORD_W-1:0] m_jet_data;
  wire                                     m_jet_valid;
  wire                                     m_jet_sof;

  // mapper outputs
  wire                                     row_valid;
  wire [               `BCP_NUM_LINKS-1:0] row_zeroed;
  wire [               `BCP_NUM_SLOTS-1:0] row_enable;
  wire [           `BCP_MAP_VERSION_W-1:0] row_map_version;
  wire                                     image_valid;
  wire [                 `BCP_IMAGE_W-1:0] image_towers;
  wire [                 `BCP_NUM_POS-1:0] image_live;
  wire [                 `BCP_NUM_POS-1:0] image_link_err;
  wire [                 `BCP_BUNCH_W-1:0] image_bunch;
  wire [                   `BCP_SEQ_W-1:0] image_seq;
  wire                                     image_token;
  wire [               `BCP_NUM_LINKS-1:0] image_zeroed;
  wire [           `BCP_NUM_STRIP_POS-1:0] core_em_mask;

  // strip mapper outputs
  wire                                     strip_row_valid;
  wire [         `BCP_NUM_STRIP_LINKS-1:0] strip_row_zeroed;
  wire [        `BCP_NUM_STRIP_GROUPS-1:0] strip_row_enable;
  wire [           `BCP_MAP_VERSION_W-1:0] strip_row_map_version;
  wire                                     strip_image_valid;
  wire [           `BCP_STRIP_IMAGE_W-1:0] strip_image;
  wire [           `BCP_NUM_STRIP_POS-1:0] strip_image_link_error;
  wire [         `BCP_NUM_STRIP_LINKS-1:0] strip_image_zeroed;

  // corrected and raw images, and the strip image delayed with them
  wire                                     pu_image_valid;
  wire [                 `BCP_IMAGE_W-1:0] pu_image_towers;
  wire [                 `BCP_IMAGE_W-1:0] pu_image_raw;
  wire [                 `BCP_NUM_POS-1:0] pu_image_link_err;
  wire [                 `BCP_BUNCH_W-1:0] pu_image_bunch;
  wire [                   `BCP_SEQ_W-1:0] pu_image_seq;
  wire                                     pu_image_token;
  wire [               `BCP_NUM_LINKS-1:0] pu_image_zeroed;
  wire [           `BCP_STRIP_IMAGE_W-1:0] pu_strip_image;
  wire [           `BCP_NUM_STRIP_POS-1:0] pu_strip_link_error;
  wire [         `BCP_NUM_STRIP_LINKS-1:0] pu_strip_zeroed;

  // shape codes, one column a cycle
  wire                                     shape_valid;
  wire [                   `BCP_COL_W-1:0] shape_col;
  wire [           `BCP_SHAPE_CODES_W-1:0] shape_concentration;
  wire [           `BCP_SHAPE_CODES_W-1:0] shape_width;
  wire [           `BCP_SHAPE_CODES_W-1:0] shape_had_fraction;
  wire [             `BCP_WIN_PER_COL-1:0] shape_strip_sat;
  wire [             `BCP_WIN_PER_COL-1:0] shape_link_error;
  wire [         `BCP_NUM_STRIP_LINKS-1:0] shape_zeroed;

  // window sums, one column a cycle
  wire                                     sums_valid;
  wire [                   `BCP_COL_W-1:0] sums_col;
  wire [              `BCP_EM_PAIRS_W-1:0] sums_em_pairs;
  wire [             `BCP_HAD_CORES_W-1:0] sums_had_core;
  wire [                 `BCP_RINGS_W-1:0] sums_em_ring;
  wire [                 `BCP_RINGS_W-1:0] sums_had_ring;
  wire [               `BCP_ROI_COL_W-1:0] sums_roi_prev;
  wire [               `BCP_ROI_COL_W-1:0] sums_roi_cur;
  wire [               `BCP_ROI_COL_W-1:0] sums_roi_next;
  wire [  `BCP_WIN_PER_COL*`BCP_ROI_W-1:0] sums_roi_core;
  wire [             `BCP_WIN_PER_COL-1:0] sums_sat;
  wire [             `BCP_WIN_PER_COL-1:0] sums_link_err;
  wire [                 `BCP_BUNCH_W-1:0] sums_bunch;
  wire [                   `BCP_SEQ_W-1:0] sums_seq;
  wire                                     sums_token;
  wire [               `BCP_NUM_LINKS-1:0] sums_zeroed;

  // decisions, one column a cycle
  wire                                     dec_valid;
  wire [                   `BCP_COL_W-1:0] dec_col;
  wire [                  `BCP_HITS_W-1:0] dec_hits;
  wire [             `BCP_WIN_PER_COL-1:0] dec_tau;
  wire [   `BCP_WIN_PER_COL*`BCP_ET_W-1:0] dec_em_et;
  wire [   `BCP_WIN_PER_COL*`BCP_ET_W-1:0] dec_tau_et;
  wire [  `BCP_WIN_PER_COL*`BCP_ROI_W-1:0] dec_roi;
  wire [             `BCP_WIN_PER_COL-1:0] dec_local_max;
  wire [             `BCP_WIN_PER_COL-1:0] dec_sat;
  wire [             `BCP_WIN_PER_COL-1:0] dec_link_err;
  wire [                 `BCP_BUNCH_W-1:0] dec_bunch;
  wire [                   `BCP_SEQ_W-1:0] dec_seq;
  wire                                     dec_token;
  wire [            `BCP_ZEROED_ALL_W-1:0] dec_zeroed;
  wire [              `BCP_COL_BINS_W-1:0] col_bin_shadow;

  // sorted objects of one crossing
  wire                                     obj_valid;
  wire [               `BCP_OBJECTS_W-1:0] obj_words;
  wire [                 `BCP_MULTS_W-1:0] obj_mults;
  wire                                     obj_overflow;
  wire [                 `BCP_BUNCH_W-1:0] obj_bunch;
  wire [                   `BCP_SEQ_W-1:0] obj_seq;
  wire                                     obj_token;
  wire [            `BCP_ZEROED_ALL_W-1:0] obj_zeroed;

  // sorted jets and energy sums of one crossing
  wire                                     jet_valid;
  wire [                  `BCP_JETS_W-1:0] jet_words;
  wire [             `BCP_JET_MULTS_W-1:0] jet_mults;
  wire                                     jet_overflow;
  wire                                     energy_valid;
  wire [             `BCP_ENERGY_ET_W-1:0] energy_et;
  wire [             `BCP_ENERGY_XY_W-1:0] energy_ex;
  wire [             `BCP_ENERGY_XY_W-1:0] energy_ey;
  wire                                     energy_sat;

  wire [                   `BCP_SEQ_W-1:0] result_seq;

  // tower mapper
  bcp_tower_map u_tower_map (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_valid          (aligned_valid),
      .s_index          (aligned_index),
      .s_data           (aligned_data),
      .s_bunch          (aligned_bunch),
      .s_seq            (aligned_seq),
      .s_token          (aligned_token),
      .s_status         (aligned_status[`BCP_LSTS_W-1:0]),
      .m_row_valid      (row_valid),
      .m_row_zeroed     (row_zeroed),
      .m_row_enable     (row_enable),
      .m_row_map_version(row_map_version),
      .m_image_valid    (image_valid),
      .m_image_towers   (image_towers),
      .m_image_live     (image_live),
      .m_image_link_err (image_link_err),
      .m_image_bunch    (image_bunch),
      .m_image_seq      (image_seq),
      .m_image_token    (image_token),
      .m_image_zeroed   (image_zeroed),
      .m_core_em_mask   (core_em_mask),
      .s_reg_addr       (reg_addr),
      .s_reg_wdata      (reg_wdata),
      .s_reg_write      (reg_write),
      .s_reg_read       (reg_read),
      .s_reg_sel        (reg_sel[`BCP_RB_MAP]),
      .m_reg_rdata      (reg_rdata[`BCP_RB_MAP*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack        (reg_ack[`BCP_RB_MAP]),
      .m_reg_err        (reg_err[`BCP_RB_MAP])
  );

  // strip mapper
  bcp_strip_map u_strip_map (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_valid           (aligned_valid),
      .s_index           (aligned_index),
      .s_data            (aligned_strip_data),
      .s_token           (aligned_token),
      .s_enable          (aligned_strip_enable),
      .s_status          (aligned_status[`BCP_ALL_LSTS_W-1:`BCP_LSTS_W]),
      .s_em_mask         (core_em_mask),
      .m_row_valid       (strip_row_valid),
      .m_row_zeroed      (strip_row_zeroed),
      .m_row_enable      (strip_row_enable),
      .m_row_map_version (strip_row_map_version),
      .m_image_valid     (strip_image_valid),
      .m_image_strips    (strip_image),
      .m_image_link_error(strip_image_link_error),
      .m_image_zeroed    (strip_image_zeroed),
      .s_reg_addr        (reg_addr),
      .s_reg_wdata       (reg_wdata),
      .s_reg_write       (reg_write),
      .s_reg_read        (reg_read),
      .s_reg_sel         (reg_sel[`BCP_RB_STRIP_MAP]),
      .m_reg_rdata       (reg_rdata[`BCP_RB_STRIP_MAP*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack         (reg_ack[`BCP_RB_STRIP_MAP]),
      .m_reg_err         (reg_err[`BCP_RB_STRIP_MAP])
  );

  // pile-up subtraction
  bcp_pileup u_pileup (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_image_valid     (image_valid),
      .s_image_towers    (image_towers),
      .s_image_live      (image_live),
      .s_image_link_err  (image_link_err),
      .s_image_bunch     (image_bunch),
      .s_image_seq       (image_seq),
      .s_image_token     (image_token),
      .s_image_zeroed    (image_zeroed),
      .s_strip_strips    (strip_image),
      .s_strip_link_error(strip_image_link_error),
      .s_strip_zeroed    (strip_image_zeroed),
      .s_col_bin_shadow  (col_bin_shadow),
      .m_image_valid     (pu_image_valid),
      .m_image_towers    (pu_image_towers),
      .m_image_raw       (pu_image_raw),
      .m_image_link_err  (pu_image_link_err),
      .m_image_bunch     (pu_image_bunch),
      .m_image_seq       (pu_image_seq),
      .m_image_token     (pu_image_token),
      .m_image_zeroed    (pu_image_zeroed),
      .m_strip_strips    (pu_strip_image),
      .m_strip_link_error(pu_strip_link_error),
      .m_strip_zeroed    (pu_strip_zeroed),
      .s_reg_addr        (reg_addr),
      .s_reg_wdata       (reg_wdata),
      .s_reg_write       (reg_write),
      .s_reg_read        (reg_read),
      .s_reg_sel         (reg_sel[`BCP_RB_PILEUP]),
      .m_reg_rdata       (reg_rdata[`BCP_RB_PILEUP*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack         (reg_ack[`BCP_RB_PILEUP]),
      .m_reg_err         (reg_err[`BCP_RB_PILEUP])
  );

  // sum engine
  bcp_sum_engine u_sum_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_image_valid   (pu_image_valid),
      .s_image_towers  (pu_image_towers),
      .s_image_raw     (pu_image_raw),
      .s_image_link_err(pu_image_link_err),
      .s_image_bunch   (pu_image_bunch),
      .s_image_seq     (pu_image_seq),
      .s_image_token   (pu_image_token),
      .s_image_zeroed  (pu_image_zeroed),
      .m_valid         (sums_valid),
      .m_col           (sums_col),
      .m_em_pairs      (sums_em_pairs),
      .m_had_core      (sums_had_core),
      .m_em_ring       (sums_em_ring),
      .m_had_ring      (sums_had_ring),
      .m_roi_prev      (sums_roi_prev),
      .m_roi_cur       (sums_roi_cur),
      .m_roi_next      (sums_roi_next),
      .m_roi_core      (sums_roi_core),
      .m_sat           (sums_sat),
      .m_link_err      (sums_link_err),
      .m_bunch         (sums_bunch),
      .m_seq           (sums_seq),
      .m_token         (sums_token),
      .m_zeroed        (sums_zeroed)
  );

  // shape codes
  bcp_shape u_shape (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_image_valid     (pu_image_valid),
      .s_strips          (pu_strip_image),
      .s_strip_link_error(pu_strip_link_error),
      .s_zeroed          (pu_strip_zeroed),
      .s_towers          (pu_image_towers),
      .m_valid           (shape_valid),
      .m_col             (shape_col),
      .m_concentration   (shape_concentration),
      .m_width           (shape_width),
      .m_had_fraction    (shape_had_fraction),
      .m_strip_sat       (shape_strip_sat),
      .m_link_error      (shape_link_error),
      .m_zeroed          (shape_zeroed)
  );

  // decision engine
  bcp_decision u_decision (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_valid         (sums_valid),
      .s_col           (sums_col),
      .s_em_pairs      (sums_em_pairs),
      .s_had_core      (sums_had_core),
      .s_em_ring       (sums_em_ring),
      .s_had_ring      (sums_had_ring),
      .s_roi_prev      (sums_roi_prev),
      .s_roi_cur       (sums_roi_cur),
      .s_roi_next      (sums_roi_next),
      .s_roi_core      (sums_roi_core),
      .s_sat           (sums_sat),
      .s_link_err      (sums_link_err),
      .s_bunch         (sums_bunch),
      .s_seq           (sums_seq),
      .s_token         (sums_token),
      .s_zeroed        (sums_zeroed),
      .commit_pending  (commit_pending),
      .s_concentration (shape_concentration),
      .s_width         (shape_width),
      .s_had_fraction  (shape_had_fraction),
      .s_strip_sat     (shape_strip_sat),
      .s_strip_link_err(shape_link_error),
      .s_strip_zeroed  (shape_zeroed),
      .m_valid         (dec_valid),
      .m_col           (dec_col),
      .m_hits          (dec_hits),
      .m_tau           (dec_tau),
      .m_em_et         (dec_em_et),
      .m_tau_et        (dec_tau_et),
      .m_roi           (dec_roi),
      .m_local_max     (dec_local_max),
      .m_sat           (dec_sat),
      .m_link_err      (dec_link_err),
      .m_bunch         (dec_bunch),
      .m_seq           (dec_seq),
      .m_token         (dec_token),
      .m_zeroed        (dec_zeroed),
      .m_col_bin_shadow(col_bin_shadow),
      .s_reg_addr      (reg_addr),
      .s_reg_wdata     (reg_wdata),
      .s_reg_write     (reg_write),
      .s_reg_read      (reg_read),
      .s_reg_sel       (reg_sel[`BCP_RB_DEC]),
      .m_reg_rdata     (reg_rdata[`BCP_RB_DEC*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack       (reg_ack[`BCP_RB_DEC]),
      .m_reg_err       (reg_err[`BCP_RB_DEC])
  );

  // object selector
  bcp_object_sel u_object_sel (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (dec_valid),
      .s_col      (dec_col),
      .s_hits     (dec_hits),
      .s_tau      (dec_tau),
      .s_em_et    (dec_em_et),
      .s_tau_et   (dec_tau_et),
      .s_roi      (dec_roi),
      .s_local_max(dec_local_max),
      .s_sat      (dec_sat),
      .s_link_err (dec_link_err),
      .s_bunch    (dec_bunch),
      .s_seq      (dec_seq),
      .s_token    (dec_token),
      .s_zeroed   (dec_zeroed),
      .m_valid    (obj_valid),
      .m_objects  (obj_words),
      .m_mults    (obj_mults),
      .m_overflow (obj_overflow),
      .m_bunch    (obj_bunch),
      .m_seq      (obj_seq),
      .m_token    (obj_token),
      .m_zeroed   (obj_zeroed)
  );

  // jet finder
  bcp_jet u_jet (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_sums_valid    (sums_valid),
      .s_sums_col      (sums_col),
      .s_em_ring       (sums_em_ring),
      .s_had_ring      (sums_had_ring),
      .s_roi_core      (sums_roi_core),
      .s_sat           (sums_sat),
      .s_link_err      (sums_link_err),
      .s_sums_token    (sums_token),
      .s_dec_valid     (dec_valid),
      .s_dec_col       (dec_col),
      .s_local_max     (dec_local_max),
      .s_col_bin_shadow(col_bin_shadow),
      .commit_pending  (commit_pending),
      .m_valid         (jet_valid),
      .m_jets          (jet_words),
      .m_mults         (jet_mults),
      .m_overflow      (jet_overflow),
      .s_reg_addr      (reg_addr),
      .s_reg_wdata     (reg_wdata),
      .s_reg_write     (reg_write),
      .s_reg_read      (reg_read),
      .s_reg_sel       (reg_sel[`BCP_RB_JET]),
      .m_reg_rdata     (reg_rdata[`BCP_RB_JET*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack       (reg_ack[`BCP_RB_JET]),
      .m_reg_err       (reg_err[`BCP_RB_JET])
  );

  // energy sums
  bcp_energy u_energy (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_image_valid   (pu_image_valid),
      .s_image_towers  (pu_image_towers),
      .s_image_token   (pu_image_token),
      .s_col_bin_shadow(col_bin_shadow),
      .m_valid         (energy_valid),
      .m_et            (energy_et),
      .m_ex            (energy_ex),
      .m_ey            (energy_ey),
      .m_sat           (energy_sat),
      .s_reg_addr      (reg_addr),
      .s_reg_wdata     (reg_wdata),
      .s_reg_write     (reg_write),
      .s_reg_read      (reg_read),
      .s_reg_sel       (reg_sel[`BCP_RB_ENERGY]),
      .m_reg_rdata     (reg_rdata[`BCP_RB_ENERGY*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack       (reg_ack[`BCP_RB_ENERGY]),
      .m_reg_err       (reg_err[`BCP_RB_ENERGY])
  );

  // output formatter
  bcp_out_format u_out_format (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (obj_valid),
      .s_objects     (obj_words),
      .s_mults       (obj_mults),
      .s_overflow    (obj_overflow),
      .s_bunch       (obj_bunch),
      .s_seq         (obj_seq),
      .s_token       (obj_token),
      .s_zeroed      (obj_zeroed),
      .s_jet_valid   (jet_valid),
      .s_jets        (jet_words),
      .s_jet_mults   (jet_mults),
      .s_jet_overflow(jet_overflow),
      .s_energy_valid(energy_valid),
      .s_energy_et   (energy_et),
      .s_energy_ex   (energy_ex),
      .s_energy_ey   (energy_ey),
      .s_energy_sat  (energy_sat),
      .m_result_data (m_result_data),
      .m_result_valid(m_result_valid),
      .m_result_sof  (m_result_sof),
      .m_result_seq  (result_seq),
      .commit_done   (commit_done),
      .m_jet_data    (m_jet_data),
      .m_jet_valid   (m_jet_valid),
      .m_jet_sof     (m_jet_sof)
  );

  wire started;
  wire word0;

  bcp_fv_aligned_stream stream (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aligned_valid),
      .s_index(aligned_index),
      .started(started),
      .word0  (word0)
  );

  // word 0 history, cleared by reset
  reg [HISTORY:1] history_reg;
  integer c;

  always @(posedge clk) begin
    history_reg <= {history_reg[HISTORY-1:1], word0} & {HISTORY{rst_n}};
  end

  always @(*) begin
    if (started) begin
      assert (image_valid == history_reg[IMAGE_LATENCY]);
      assert (strip_image_valid == history_reg[IMAGE_LATENCY]);
      assert (pu_image_valid == history_reg[PILEUP_LATENCY]);
      assert (sums_valid == |history_reg[SUMS_LATENCY+COLS-1:SUMS_LATENCY]);
      assert (shape_valid == |history_reg[SHAPE_LATENCY+COLS-1:SHAPE_LATENCY]);
      assert (dec_valid == |history_reg[DEC_LATENCY+COLS-1:DEC_LATENCY]);
      for (c = 0; c < COLS; c = c + 1) begin
        if (history_reg[SUMS_LATENCY+c]) assert (sums_col == c);
        if (history_reg[SHAPE_LATENCY+c]) assert (shape_col == c);
        if (history_reg[DEC_LATENCY+c]) assert (dec_col == c);
      end
      assert (obj_valid == history_reg[OBJ_LATENCY]);
      assert (jet_valid == history_reg[OBJ_LATENCY]);
      assert (energy_valid == history_reg[OBJ_LATENCY]);
      assert (m_result_sof == history_reg[RESULT_LATENCY]);
      assert (m_result_valid == |history_reg[DEPTH:RESULT_LATENCY]);
      assert (m_jet_sof == history_reg[RESULT_LATENCY]);
      assert (m_jet_valid == |history_reg[DEPTH:RESULT_LATENCY]);
      cover (m_result_sof && history_reg[HISTORY]);
    end
  end

endmodule
