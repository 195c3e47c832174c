`include "bcp_defines.vh"

module bcp_top (
    input wire clk,
    input wire rst_n,

    // links
    input wire [`BCP_LINKS_DATA_W-1:0] s_link_data,
    input wire [   `BCP_NUM_LINKS-1:0] s_link_valid,
    input wire [   `BCP_NUM_LINKS-1:0] s_link_sof,

    // strip links
    input wire [`BCP_STRIP_LINKS_DATA_W-1:0] s_strip_data,
    input wire [`BCP_NUM_STRIP_LINKS-1:0] s_strip_valid,
    input wire [`BCP_NUM_STRIP_LINKS-1:0] s_strip_sof,

    // side inputs
    input wire [`BCP_SIDE_LINKS_DATA_W-1:0] s_side_data,
    input wire [   `BCP_NUM_SIDE_LINKS-1:0] s_side_valid,
    input wire [   `BCP_NUM_SIDE_LINKS-1:0] s_side_sof,

    // timing
    input wire s_timing_valid,
    input wire s_timing_bcr,
    input wire s_timing_ecr,
    input wire s_timing_accept,

    // result frames
    output wire [`BCP_WORD_W-1:0] m_result_data,
    output wire                   m_result_valid,
    output wire                   m_result_sof,

    // jet frames
    output wire [`BCP_WORD_W-1:0] m_jet_data,
    output wire                   m_jet_valid,
    output wire                   m_jet_sof,

    // side frames
    output wire [`BCP_WORD_W-1:0] m_side_data,
    output wire                   m_side_valid,
    output wire                   m_side_sof,

    // readout
    output wire [`BCP_WORD_W-1:0] m_readout_tdata,
    output wire                   m_readout_tvalid,
    input  wire                   m_readout_tready,
    output wire                   m_readout_tlast,
    output wire                   readout_busy,

    // register access
    input  wire [`BCP_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [ `BCP_REG_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`BCP_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [ `BCP_REG_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    output wire irq
);

  // register bus
  wire [                        `BCP_REG_ADDR_W-1:0] reg_addr;
  wire [                        `BCP_REG_DATA_W-1:0] reg_wdata;
  wire                                               reg_write;
  wire                                               reg_read;
  wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] reg_sel;
  wire [`BCP_RB_UNITS_WITH_SIDE*`BCP_REG_DATA_W-1:0] reg_rdata;
  wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] reg_ack;
  wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] reg_err;

  // local crossing record
  wire                                               xing_valid;
  wire [                           `BCP_BUNCH_W-1:0] xing_bunch;
  wire [                             `BCP_SEQ_W-1:0] xing_seq;
  wire                                               xing_accept;
  wire [                           `BCP_EVENT_W-1:0] xing_event;
  wire                                               xing_commit;
  wire                                               timing_resync;
  wire                                               commit_armed;
  wire                                               readout_margin_short;
  wire                                               commit_pending;
  wire                                               commit_done;
  wire                                               commit_side_change;
  wire [                      `BCP_NUM_RX_LINKS-1:0] link_resync;
  wire [                      `BCP_NUM_RX_LINKS-1:0] ctrl_link_resync;

  // receivers, tower links, strip links, then side inputs
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_valid;
  wire [          `BCP_NUM_RX_LINKS*`BCP_WORD_W-1:0] rx_data;
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_first;
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_last;
  wire [         `BCP_NUM_RX_LINKS*`BCP_BUNCH_W-1:0] rx_tag;
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_crc_ok;
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_bcn_ok;
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_abort;
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_locked;
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_lock_lost;
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_error;
  wire [      `BCP_NUM_RX_LINKS*`BCP_REG_DATA_W-1:0] rx_reg_rdata;
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_reg_ack;
  wire [                      `BCP_NUM_RX_LINKS-1:0] rx_reg_err;

  // aligned crossings
  wire                                               aligned_valid;
  wire [                      `BCP_WORD_INDEX_W-1:0] aligned_index;
  wire [                      `BCP_LINKS_DATA_W-1:0] aligned_data;
  wire [                           `BCP_BUNCH_W-1:0] aligned_bunch;
  wire [                             `BCP_SEQ_W-1:0] aligned_seq;
  wire                                               aligned_token;
  wire [                        `BCP_ALL_LSTS_W-1:0] aligned_status;
  wire [                `BCP_STRIP_LINKS_DATA_W-1:0] aligned_strip_data;
  wire [                   `BCP_NUM_STRIP_LINKS-1:0] aligned_strip_enable;
  wire [                   `BCP_NUM_STRIP_LINKS-1:0] strip_enable;
  wire [                     `BCP_NUM_ALL_LINKS-1:0] align_error;
  wire                                               release_start;
  wire                                               release_flush;
  wire [                             `BCP_SEQ_W-1:0] release_seq;
  wire [                                        7:0] align_latency;

  // playback in place of the port words, without a register on the port path
  wire [                      `BCP_NUM_RX_LINKS-1:0] play_select;
  wire [                      `BCP_NUM_RX_LINKS-1:0] play_valid;
  wire [                      `BCP_NUM_RX_LINKS-1:0] play_sof;
  wire [          `BCP_NUM_RX_LINKS*`BCP_WORD_W-1:0] play_data;

  // side aligner to side merge and control
  wire                                               bcr_recover;
  wire [                    `BCP_NUM_SIDE_LINKS-1:0] side_resync;
  wire                                               side_aligned_valid;
  wire [                      `BCP_WORD_INDEX_W-1:0] side_aligned_index;
  wire [                 `BCP_SIDE_LINKS_DATA_W-1:0] side_aligned_data;
  wire [                       `BCP_SIDE_LSTS_W-1:0] side_aligned_status;
  wire [                    `BCP_NUM_SIDE_LINKS-1:0] side_used;
  wire [                         `BCP_OBJECTS_W-1:0] side_list_objects;
  wire [                           `BCP_MULTS_W-1:0] side_list_mults;
  wire                                               side_list_overflow;
  wire                                               side_list_tree_error;
  wire [                    `BCP_NUM_SIDE_LINKS-1:0] side_list_enable;
  wire [                           `BCP_BUNCH_W-1:0] side_bunch;
  wire [                             `BCP_SEQ_W-1:0] side_seq;
  wire                                               side_token;
  wire                                               side_release;
  wire [                      `BCP_SIDE_DELAY_W-1:0] side_delay;
  wire [                    `BCP_NUM_SIDE_LINKS-1:0] side_keep;
  wire [                    `BCP_NUM_SIDE_LINKS-1:0] side_enable_active;
  wire                                               side_delay_change;
  wire [                    `BCP_NUM_SIDE_LINKS-1:0] side_error;

  // side frame tap for the readout pipeline
  wire [                             `BCP_SEQ_W-1:0] side_frame_seq;
  wire                                               side_commit_done;

  // mapper outputs
  wire                                               row_valid;
  wire [                         `BCP_NUM_LINKS-1:0] row_zeroed;
  wire [                         `BCP_NUM_SLOTS-1:0] row_enable;
  wire [                     `BCP_MAP_VERSION_W-1:0] row_map_version;
  wire                                               image_valid;
  wire [                           `BCP_IMAGE_W-1:0] image_towers;
  wire [                           `BCP_NUM_POS-1:0] image_live;
  wire [                           `BCP_NUM_POS-1:0] image_link_err;
  wire [                           `BCP_BUNCH_W-1:0] image_bunch;
  wire [                             `BCP_SEQ_W-1:0] image_seq;
  wire                                               image_token;
  wire [                         `BCP_NUM_LINKS-1:0] image_zeroed;
  wire [                     `BCP_NUM_STRIP_POS-1:0] core_em_mask;

  // strip mapper outputs
  wire                                               strip_row_valid;
  wire [                   `BCP_NUM_STRIP_LINKS-1:0] strip_row_zeroed;
  wire [                  `BCP_NUM_STRIP_GROUPS-1:0] strip_row_enable;
  wire [                     `BCP_MAP_VERSION_W-1:0] strip_row_map_version;
  wire                                               strip_image_valid;
  wire [                     `BCP_STRIP_IMAGE_W-1:0] strip_image;
  wire [                     `BCP_NUM_STRIP_POS-1:0] strip_image_link_error;
  wire [                   `BCP_NUM_STRIP_LINKS-1:0] strip_image_zeroed;

  // corrected and raw images, and the strip image delayed with them
  wire                                               pu_image_valid;
  wire [                           `BCP_IMAGE_W-1:0] pu_image_towers;
  wire [                           `BCP_IMAGE_W-1:0] pu_image_raw;
  wire [                           `BCP_NUM_POS-1:0] pu_image_link_err;
  wire [                           `BCP_BUNCH_W-1:0] pu_image_bunch;
  wire [                             `BCP_SEQ_W-1:0] pu_image_seq;
  wire                                               pu_image_token;
  wire [                         `BCP_NUM_LINKS-1:0] pu_image_zeroed;
  wire [                     `BCP_STRIP_IMAGE_W-1:0] pu_strip_image;
  wire [                     `BCP_NUM_STRIP_POS-1:0] pu_strip_link_error;
  wire [                   `BCP_NUM_STRIP_LINKS-1:0] pu_strip_zeroed;

  // shape codes, one window column a cycle
  wire                                               shape_valid;
  wire [                             `BCP_COL_W-1:0] shape_col;
  wire [                     `BCP_SHAPE_CODES_W-1:0] shape_concentration;
  wire [                     `BCP_SHAPE_CODES_W-1:0] shape_width;
  wire [                     `BCP_SHAPE_CODES_W-1:0] shape_had_fraction;
  wire [                       `BCP_WIN_PER_COL-1:0] shape_strip_sat;
  wire [                       `BCP_WIN_PER_COL-1:0] shape_link_error;
  wire [                   `BCP_NUM_STRIP_LINKS-1:0] shape_zeroed;

  // window sums, one column a cycle
  wire                                               sums_valid;
  wire [                             `BCP_COL_W-1:0] sums_col;
  wire [                        `BCP_EM_PAIRS_W-1:0] sums_em_pairs;
  wire [                       `BCP_HAD_CORES_W-1:0] sums_had_core;
  wire [                           `BCP_RINGS_W-1:0] sums_em_ring;
  wire [                           `BCP_RINGS_W-1:0] sums_had_ring;
  wire [                         `BCP_ROI_COL_W-1:0] sums_roi_prev;
  wire [                         `BCP_ROI_COL_W-1:0] sums_roi_cur;
  wire [                         `BCP_ROI_COL_W-1:0] sums_roi_next;
  wire [            `BCP_WIN_PER_COL*`BCP_ROI_W-1:0] sums_roi_core;
  wire [                       `BCP_WIN_PER_COL-1:0] sums_sat;
  wire [                       `BCP_WIN_PER_COL-1:0] sums_link_err;
  wire [                           `BCP_BUNCH_W-1:0] sums_bunch;
  wire [                             `BCP_SEQ_W-1:0] sums_seq;
  wire                                               sums_token;
  wire [                         `BCP_NUM_LINKS-1:0] sums_zeroed;

  // decisions, one column a cycle
  wire                                               dec_valid;
  wire [                             `BCP_COL_W-1:0] dec_col;
  wire [                            `BCP_HITS_W-1:0] dec_hits;
  wire [                       `BCP_WIN_PER_COL-1:0] dec_tau;
  wire [             `BCP_WIN_PER_COL*`BCP_ET_W-1:0] dec_em_et;
  wire [             `BCP_WIN_PER_COL*`BCP_ET_W-1:0] dec_tau_et;
  wire [            `BCP_WIN_PER_COL*`BCP_ROI_W-1:0] dec_roi;
  wire [                       `BCP_WIN_PER_COL-1:0] dec_local_max;
  wire [                       `BCP_WIN_PER_COL-1:0] dec_sat;
  wire [                       `BCP_WIN_PER_COL-1:0] dec_link_err;
  wire [                           `BCP_BUNCH_W-1:0] dec_bunch;
  wire [                             `BCP_SEQ_W-1:0] dec_seq;
  wire                                               dec_token;
  wire [                      `BCP_ZEROED_ALL_W-1:0] dec_zeroed;
  wire [                        `BCP_COL_BINS_W-1:0] col_bin_shadow;

  // sorted objects of one crossing
  wire                                               obj_valid;
  wire [                         `BCP_OBJECTS_W-1:0] obj_words;
  wire [                       `BCP_NUM_OBJECTS-1:0] obj_keys;
  wire [                           `BCP_MULTS_W-1:0] obj_mults;
  wire                                               obj_overflow;
  wire [                           `BCP_BUNCH_W-1:0] obj_bunch;
  wire [                             `BCP_SEQ_W-1:0] obj_seq;
  wire                                               obj_token;
  wire [                      `BCP_ZEROED_ALL_W-1:0] obj_zeroed;

  // sorted jets and energy sums of one crossing
  wire                                               jet_valid;
  wire [                            `BCP_JETS_W-1:0] jet_words;
  wire [                       `BCP_JET_MULTS_W-1:0] jet_mults;
  wire                                               jet_overflow;
  wire                                               energy_valid;
  wire [                       `BCP_ENERGY_ET_W-1:0] energy_et;
  wire [                       `BCP_ENERGY_XY_W-1:0] energy_ex;
  wire [                       `BCP_ENERGY_XY_W-1:0] energy_ey;
  wire                                               energy_sat;

  // result frame tap for the readout pipeline
  wire [                             `BCP_SEQ_W-1:0] result_seq;

  // readout pipeline to derandomizer
  wire                                               acc_valid;
  wire [                           `BCP_EVENT_W-1:0] acc_event;
  wire [                           `BCP_BUNCH_W-1:0] acc_bunch;
  wire [                       `BCP_SLICE_CNT_W-1:0] acc_ntower;
  wire [                       `BCP_SLICE_CNT_W-1:0] acc_nresult;
  wire [                       `BCP_SLICE_CNT_W-1:0] acc_njet;
  wire [                       `BCP_SLICE_CNT_W-1:0] acc_nstrip;
  wire [                       `BCP_SLICE_CNT_W-1:0] acc_nside;
  wire                                               acc_resp_valid;
  wire [                             `BCP_EVQ_W-1:0] acc_resp_slot;
  wire                                               acc_resp_keep;
  wire                                               tcopy_valid;
  wire [                             `BCP_EVQ_W-1:0] tcopy_slot;
  wire [                       `BCP_SLICE_CNT_W-1:0] tcopy_index;
  wire                                               tcopy_empty;
  wire [                        `BCP_SLICE_BITS-1:0] tcopy_data;
  wire                                               rcopy_valid;
  wire [                             `BCP_EVQ_W-1:0] rcopy_slot;
  wire [                       `BCP_SLICE_CNT_W-1:0] rcopy_index;
  wire                                               rcopy_empty;
  wire [                          `BCP_ROW_BITS-1:0] rcopy_data;
  wire                                               jcopy_valid;
  wire [                             `BCP_EVQ_W-1:0] jcopy_slot;
  wire [                       `BCP_SLICE_CNT_W-1:0] jcopy_index;
  wire                                               jcopy_empty;
  wire [                    `BCP_JET_SLICE_BITS-1:0] jcopy_data;
  wire                                               scopy_valid;
  wire [                             `BCP_EVQ_W-1:0] scopy_slot;
  wire [                       `BCP_SLICE_CNT_W-1:0] scopy_index;
  wire                                               scopy_empty;
  wire [                  `BCP_STRIP_SLICE_BITS-1:0] scopy_data;
  wire                                               xcopy_valid;
  wire [                             `BCP_EVQ_W-1:0] xcopy_slot;
  wire [                       `BCP_SLICE_CNT_W-1:0] xcopy_index;
  wire                                               xcopy_empty;
  wire [                     `BCP_SIDE_ROW_BITS-1:0] xcopy_data;
  wire [                       `BCP_SLICE_CNT_W-1:0] cfg_ntower_active;
  wire [                       `BCP_SLICE_CNT_W-1:0] cfg_nresult_active;
  wire [                       `BCP_SLICE_CNT_W-1:0] cfg_ntower_shadow;
  wire [                       `BCP_SLICE_CNT_W-1:0] cfg_nresult_shadow;
  wire [                       `BCP_SLICE_CNT_W-1:0] cfg_njet_active;
  wire [                       `BCP_SLICE_CNT_W-1:0] cfg_njet_shadow;
  wire [                       `BCP_SLICE_CNT_W-1:0] cfg_nstrip_active;
  wire [                       `BCP_SLICE_CNT_W-1:0] cfg_nstrip_shadow;
  wire [                       `BCP_SLICE_CNT_W-1:0] cfg_nside_active;
  wire [                       `BCP_SLICE_CNT_W-1:0] cfg_nside_shadow;
  wire                                               cfg_side_too_many;
  wire [                                        1:0] readout_error;

  // control
  bcp_control u_control (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_timing_valid         (s_timing_valid),
      .s_timing_bcr           (s_timing_bcr),
      .s_timing_ecr           (s_timing_ecr),
      .s_timing_accept        (s_timing_accept),
      .m_reg_addr             (reg_addr),
      .m_reg_wdata            (reg_wdata),
      .m_reg_write            (reg_write),
      .m_reg_read             (reg_read),
      .m_reg_sel              (reg_sel),
      .s_reg_rdata            (reg_rdata),
      .s_reg_ack              (reg_ack),
      .s_reg_err              (reg_err),
      .m_xing_valid           (xing_valid),
      .m_xing_bunch           (xing_bunch),
      .m_xing_seq             (xing_seq),
      .m_xing_accept          (xing_accept),
      .m_xing_event           (xing_event),
      .m_xing_commit          (xing_commit),
      .m_timing_resync        (timing_resync),
      .m_link_resync          (ctrl_link_resync),
      .m_bcr_recover          (bcr_recover),
      .m_play_select          (play_select),
      .m_play_valid           (play_valid),
      .m_play_sof             (play_sof),
      .m_play_data            (play_data),
      .s_release              (release_start),
      .s_release_seq          (release_seq),
      .s_aligned_valid        (aligned_valid),
      .s_aligned_index        (aligned_index),
      .s_aligned_data         (aligned_data),
      .s_aligned_bunch        (aligned_bunch),
      .s_aligned_status       (aligned_status),
      .s_aligned_strip_data   (aligned_strip_data),
      .s_row_valid            (row_valid),
      .s_row_zeroed           (row_zeroed),
      .s_row_map_version      (row_map_version),
      .s_strip_row_valid      (strip_row_valid),
      .s_strip_row_zeroed     (strip_row_zeroed),
      .s_strip_row_map_version(strip_row_map_version),
      .s_side_release         (side_release),
      .s_side_delay           (side_delay),
      .s_side_keep            (side_keep),
      .s_side_delay_change    (side_delay_change),
      .s_side_commit_done     (side_commit_done),
      .s_side_aligned_valid   (side_aligned_valid),
      .s_side_aligned_index   (side_aligned_index),
      .s_side_aligned_data    (side_aligned_data),
      .s_side_aligned_status  (side_aligned_status),
      .s_side_aligned_bunch   (side_bunch),
      .s_side_aligned_seq     (side_seq),
      .s_side_error           (side_error),
      .s_readout_side_too_many(cfg_side_too_many),
      .m_commit_armed         (commit_armed),
      .m_commit_pending       (commit_pending),
      .m_commit_side_change   (commit_side_change),
      .s_commit_done          (commit_done),
      .s_rx_locked            (rx_locked[`BCP_NUM_LINKS-1:0]),
      .s_rx_error             (rx_error),
      .s_align_error          (align_error),
      .s_align_latency        (align_latency),
      .s_strip_enable         (strip_enable),
      .s_readout_error        (readout_error),
      .s_readout_busy         (readout_busy),
      .s_readout_margin_short (readout_margin_short),
      .irq                    (irq)
  );

  // playback has no slot on the register bus, control answers it inside
  assign reg_rdata[`BCP_RB_PLAY*`BCP_REG_DATA_W+:`BCP_REG_DATA_W] = {`BCP_REG_DATA_W{1'b0}};
  assign reg_ack[`BCP_RB_PLAY] = 1'b0;
  assign reg_err[`BCP_RB_PLAY] = 1'b0;

  wire unused_play_sel;

  assign unused_play_sel = &{1'b0, reg_sel[`BCP_RB_PLAY]};

  // the side aligner resyncs the side receivers after a bcr that moves the count
  assign link_resync = ctrl_link_resync | {side_resync, {`BCP_NUM_ALL_LINKS{1'b0}}};

  // link receivers, each behind its playback select
  genvar link;
  generate
    for (link = 0; link < `BCP_NUM_RX_LINKS; link = link + 1) begin : g_rx
      wire [`BCP_WORD_W-1:0] rx_in_data;
      wire                   rx_in_valid;
      wire                   rx_in_sof;

      if (link < `BCP_NUM_LINKS) begin : g_tower
        assign rx_in_data  = play_select[link] ? play_data[link*`BCP_WORD_W+:`BCP_WORD_W] :
            s_link_data[link*`BCP_WORD_W+:`BCP_WORD_W];
        assign rx_in_valid = play_select[link] ? play_valid[link] : s_link_valid[link];
        assign rx_in_sof = play_select[link] ? play_sof[link] : s_link_sof[link];
      end else if (link < `BCP_NUM_ALL_LINKS) begin : g_strip
        assign rx_in_data  = play_select[link] ? play_data[link*`BCP_WORD_W+:`BCP_WORD_W] :
            s_strip_data[(link-`BCP_NUM_LINKS)*`BCP_WORD_W+:`BCP_WORD_W];
        assign rx_in_valid = play_select[link] ? play_valid[link] :
            s_strip_valid[link-`BCP_NUM_LINKS];
        assign rx_in_sof = play_select[link] ? play_sof[link] : s_strip_sof[link-`BCP_NUM_LINKS];
      end else begin : g_side
        assign rx_in_data  = play_select[link] ? play_data[link*`BCP_WORD_W+:`BCP_WORD_W] :
            s_side_data[(link-`BCP_FIRST_SIDE_LINK)*`BCP_WORD_W+:`BCP_WORD_W];
        assign rx_in_valid = play_select[link] ? play_valid[link] :
            s_side_valid[link-`BCP_FIRST_SIDE_LINK];
        assign rx_in_sof = play_select[link] ? play_sof[link] :
            s_side_sof[link-`BCP_FIRST_SIDE_LINK];
      end

      bcp_link_rx #(
          .LINK(link)
      ) u_link_rx (
          .clk(clk),
          .rst_n(rst_n),
          .s_link_data(rx_in_data),
          .s_link_valid(rx_in_valid),
          .s_link_sof(rx_in_sof),
          .resync(link_resync[link]),
          .m_valid(rx_valid[link]),
          .m_data(rx_data[link*`BCP_WORD_W+:`BCP_WORD_W]),
          .m_first(rx_first[link]),
          .m_last(rx_last[link]),
          .m_tag(rx_tag[link*`BCP_BUNCH_W+:`BCP_BUNCH_W]),
          .m_crc_ok(rx_crc_ok[link]),
          .m_bcn_ok(rx_bcn_ok[link]),
          .m_abort(rx_abort[link]),
          .locked(rx_locked[link]),
          .lock_lost(rx_lock_lost[link]),
          .error(rx_error[link]),
          .s_reg_addr(reg_addr),
          .s_reg_wdata(reg_wdata),
          .s_reg_write(reg_write),
          .s_reg_read(reg_read),
          .s_reg_sel(reg_sel[`BCP_RB_RX]),
          .m_reg_rdata(rx_reg_rdata[link*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
          .m_reg_ack(rx_reg_ack[link]),
          .m_reg_err(rx_reg_err[link])
      );
    end
  endgenerate

  // receivers answer only for their own link, so their responses merge by OR
  bcp_reg_merge #(
      .PORTS(`BCP_NUM_RX_LINKS)
  ) u_rx_reg_merge (
      .s_rdata(rx_reg_rdata),
      .s_ack  (rx_reg_ack),
      .s_err  (rx_reg_err),
      .m_rdata(reg_rdata[`BCP_RB_RX*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_ack  (reg_ack[`BCP_RB_RX]),
      .m_err  (reg_err[`BCP_RB_RX])
  );

  // link aligner, links 0 to 21 only
  bcp_link_align u_link_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_rx_valid    (rx_valid[`BCP_NUM_ALL_LINKS-1:0]),
      .s_rx_data     (rx_data[`BCP_NUM_ALL_LINKS*`BCP_WORD_W-1:0]),
      .s_rx_first    (rx_first[`BCP_NUM_ALL_LINKS-1:0]),
      .s_rx_last     (rx_last[`BCP_NUM_ALL_LINKS-1:0]),
      .s_rx_tag      (rx_tag[`BCP_NUM_ALL_LINKS*`BCP_BUNCH_W-1:0]),
      .s_rx_crc_ok   (rx_crc_ok[`BCP_NUM_ALL_LINKS-1:0]),
      .s_rx_bcn_ok   (rx_bcn_ok[`BCP_NUM_ALL_LINKS-1:0]),
      .s_rx_abort    (rx_abort[`BCP_NUM_ALL_LINKS-1:0]),
      .s_rx_locked   (rx_locked[`BCP_NUM_ALL_LINKS-1:0]),
      .s_rx_lock_lost(rx_lock_lost[`BCP_NUM_ALL_LINKS-1:0]),
      .s_xing_valid  (xing_valid),
      .s_xing_bunch  (xing_bunch),
      .s_xing_seq    (xing_seq),
      .s_xing_commit (xing_commit),
      .timing_resync (timing_resync),
      .m_valid       (aligned_valid),
      .m_index       (aligned_index),
      .m_data        (aligned_data),
      .m_strip_data  (aligned_strip_data),
      .m_strip_enable(aligned_strip_enable),
      .strip_enable  (strip_enable),
      .m_bunch       (aligned_bunch),
      .m_seq         (aligned_seq),
      .m_token       (aligned_token),
      .m_status      (aligned_status),
      .error         (align_error),
      .m_release     (release_start),
      .m_flush       (release_flush),
      .m_release_seq (release_seq),
      .m_latency     (align_latency),
      .s_reg_addr    (reg_addr),
      .s_reg_wdata   (reg_wdata),
      .s_reg_write   (reg_write),
      .s_reg_read    (reg_read),
      .s_reg_sel     (reg_sel[`BCP_RB_ALIGN]),
      .m_reg_rdata   (reg_rdata[`BCP_RB_ALIGN*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack     (reg_ack[`BCP_RB_ALIGN]),
      .m_reg_err     (reg_err[`BCP_RB_ALIGN])
  );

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
      .m_keys     (obj_keys),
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

  // side aligner, receivers 22 and 23 and the local list buffer
  bcp_side_align u_side_align (
      .clk(clk),
      .rst_n(rst_n),
      .s_rx_valid(rx_valid[`BCP_FIRST_SIDE_LINK+:`BCP_NUM_SIDE_LINKS]),
      .s_rx_data(rx_data[`BCP_FIRST_SIDE_LINK*`BCP_WORD_W+:`BCP_SIDE_LINKS_DATA_W]),
      .s_rx_first(rx_first[`BCP_FIRST_SIDE_LINK+:`BCP_NUM_SIDE_LINKS]),
      .s_rx_last(rx_last[`BCP_FIRST_SIDE_LINK+:`BCP_NUM_SIDE_LINKS]),
      .s_rx_tag(rx_tag[`BCP_FIRST_SIDE_LINK*`BCP_BUNCH_W+:`BCP_NUM_SIDE_LINKS*`BCP_BUNCH_W]),
      .s_rx_crc_ok(rx_crc_ok[`BCP_FIRST_SIDE_LINK+:`BCP_NUM_SIDE_LINKS]),
      .s_rx_bcn_ok(rx_bcn_ok[`BCP_FIRST_SIDE_LINK+:`BCP_NUM_SIDE_LINKS]),
      .s_rx_abort(rx_abort[`BCP_FIRST_SIDE_LINK+:`BCP_NUM_SIDE_LINKS]),
      .s_rx_locked(rx_locked[`BCP_FIRST_SIDE_LINK+:`BCP_NUM_SIDE_LINKS]),
      .s_rx_lock_lost(rx_lock_lost[`BCP_FIRST_SIDE_LINK+:`BCP_NUM_SIDE_LINKS]),
      .s_list_valid(obj_valid),
      .s_list_objects(obj_words),
      .s_list_keys(obj_keys),
      .s_list_mults(obj_mults),
      .s_list_overflow(obj_overflow),
      .s_list_bunch(obj_bunch),
      .s_list_seq(obj_seq),
      .s_list_token(obj_token),
      .s_list_zeroed(obj_zeroed),
      .s_aligned_valid(aligned_valid),
      .s_aligned_index(aligned_index),
      .s_aligned_bunch(aligned_bunch),
      .s_aligned_token(aligned_token),
      .s_flush(release_flush),
      .s_align_latency(align_latency),
      .s_bcr_recover(bcr_recover),
      .commit_pending(commit_pending),
      .m_side_resync(side_resync),
      .m_valid(side_aligned_valid),
      .m_index(side_aligned_index),
      .m_data(side_aligned_data),
      .m_status(side_aligned_status),
      .m_used(side_used),
      .m_list_objects(side_list_objects),
      .m_list_mults(side_list_mults),
      .m_list_overflow(side_list_overflow),
      .m_list_tree_error(side_list_tree_error),
      .m_list_enable(side_list_enable),
      .m_bunch(side_bunch),
      .m_seq(side_seq),
      .m_token(side_token),
      .m_side_release(side_release),
      .m_side_delay(side_delay),
      .m_side_enable(side_enable_active),
      .m_side_keep(side_keep),
      .m_side_delay_change(side_delay_change),
      .m_error(side_error),
      .s_reg_addr(reg_addr),
      .s_reg_wdata(reg_wdata),
      .s_reg_write(reg_write),
      .s_reg_read(reg_read),
      .s_reg_sel(reg_sel[`BCP_RB_SIDE_ALIGN]),
      .m_reg_rdata(reg_rdata[`BCP_RB_SIDE_ALIGN*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack(reg_ack[`BCP_RB_SIDE_ALIGN]),
      .m_reg_err(reg_err[`BCP_RB_SIDE_ALIGN])
  );

  // side merge and side frame
  bcp_side_merge u_side_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_valid          (side_aligned_valid),
      .s_index          (side_aligned_index),
      .s_data           (side_aligned_data),
      .s_used           (side_used),
      .s_list_objects   (side_list_objects),
      .s_list_mults     (side_list_mults),
      .s_list_overflow  (side_list_overflow),
      .s_list_tree_error(side_list_tree_error),
      .s_list_enable    (side_list_enable),
      .s_bunch          (side_bunch),
      .s_seq            (side_seq),
      .s_token          (side_token),
      .s_delay_change   (commit_side_change),
      .m_side_data      (m_side_data),
      .m_side_valid     (m_side_valid),
      .m_side_sof       (m_side_sof),
      .m_side_seq       (side_frame_seq),
      .side_commit_done (side_commit_done)
  );

  // readout pipeline
  bcp_readout_pipe u_readout_pipe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_xing_valid           (xing_valid),
      .s_xing_bunch           (xing_bunch),
      .s_xing_seq             (xing_seq),
      .s_xing_accept          (xing_accept),
      .s_xing_event           (xing_event),
      .s_xing_commit          (xing_commit),
      .s_aligned_valid        (aligned_valid),
      .s_aligned_index        (aligned_index),
      .s_aligned_data         (aligned_data),
      .s_aligned_bunch        (aligned_bunch),
      .s_aligned_seq          (aligned_seq),
      .s_aligned_status       (aligned_status[`BCP_LSTS_W-1:0]),
      .s_aligned_strip_data   (aligned_strip_data),
      .s_aligned_strip_status (aligned_status[`BCP_ALL_LSTS_W-1:`BCP_LSTS_W]),
      .s_row_valid            (row_valid),
      .s_row_zeroed           (row_zeroed),
      .s_row_enable           (row_enable),
      .s_row_map_version      (row_map_version),
      .s_strip_row_valid      (strip_row_valid),
      .s_strip_row_zeroed     (strip_row_zeroed),
      .s_strip_row_enable     (strip_row_enable),
      .s_strip_row_map_version(strip_row_map_version),
      .s_result_data          (m_result_data),
      .s_result_valid         (m_result_valid),
      .s_result_sof           (m_result_sof),
      .s_result_seq           (result_seq),
      .s_jet_data             (m_jet_data),
      .s_jet_valid            (m_jet_valid),
      .s_jet_sof              (m_jet_sof),
      .s_side_data            (m_side_data),
      .s_side_valid           (m_side_valid),
      .s_side_sof             (m_side_sof),
      .s_side_seq             (side_frame_seq),
      .m_acc_valid            (acc_valid),
      .m_acc_event            (acc_event),
      .m_acc_bunch            (acc_bunch),
      .m_acc_ntower           (acc_ntower),
      .m_acc_nresult          (acc_nresult),
      .m_acc_njet             (acc_njet),
      .m_acc_nstrip           (acc_nstrip),
      .m_acc_nside            (acc_nside),
      .s_acc_resp_valid       (acc_resp_valid),
      .s_acc_resp_slot        (acc_resp_slot),
      .s_acc_resp_keep        (acc_resp_keep),
      .m_tcopy_valid          (tcopy_valid),
      .m_tcopy_slot           (tcopy_slot),
      .m_tcopy_index          (tcopy_index),
      .m_tcopy_empty          (tcopy_empty),
      .m_tcopy_data           (tcopy_data),
      .m_rcopy_valid          (rcopy_valid),
      .m_rcopy_slot           (rcopy_slot),
      .m_rcopy_index          (rcopy_index),
      .m_rcopy_empty          (rcopy_empty),
      .m_rcopy_data           (rcopy_data),
      .m_jcopy_valid          (jcopy_valid),
      .m_jcopy_slot           (jcopy_slot),
      .m_jcopy_index          (jcopy_index),
      .m_jcopy_empty          (jcopy_empty),
      .m_jcopy_data           (jcopy_data),
      .m_scopy_valid          (scopy_valid),
      .m_scopy_slot           (scopy_slot),
      .m_scopy_index          (scopy_index),
      .m_scopy_empty          (scopy_empty),
      .m_scopy_data           (scopy_data),
      .m_xcopy_valid          (xcopy_valid),
      .m_xcopy_slot           (xcopy_slot),
      .m_xcopy_index          (xcopy_index),
      .m_xcopy_empty          (xcopy_empty),
      .m_xcopy_data           (xcopy_data),
      .m_cfg_ntower_active    (cfg_ntower_active),
      .m_cfg_nresult_active   (cfg_nresult_active),
      .m_cfg_ntower_shadow    (cfg_ntower_shadow),
      .m_cfg_nresult_shadow   (cfg_nresult_shadow),
      .m_cfg_njet_active      (cfg_njet_active),
      .m_cfg_njet_shadow      (cfg_njet_shadow),
      .m_cfg_nstrip_active    (cfg_nstrip_active),
      .m_cfg_nstrip_shadow    (cfg_nstrip_shadow),
      .m_cfg_nside_active     (cfg_nside_active),
      .m_cfg_nside_shadow     (cfg_nside_shadow),
      .m_cfg_side_too_many    (cfg_side_too_many),
      .s_reg_addr             (reg_addr),
      .s_reg_wdata            (reg_wdata),
      .s_reg_write            (reg_write),
      .s_reg_read             (reg_read),
      .s_reg_sel              (reg_sel[`BCP_RB_PIPE]),
      .m_reg_rdata            (reg_rdata[`BCP_RB_PIPE*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack              (reg_ack[`BCP_RB_PIPE]),
      .m_reg_err              (reg_err[`BCP_RB_PIPE])
  );

  // derandomizer and readout formatter
  bcp_derand u_derand (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_acc_valid         (acc_valid),
      .s_acc_event         (acc_event),
      .s_acc_bunch         (acc_bunch),
      .s_acc_ntower        (acc_ntower),
      .s_acc_nresult       (acc_nresult),
      .s_acc_njet          (acc_njet),
      .s_acc_nstrip        (acc_nstrip),
      .s_acc_nside         (acc_nside),
      .m_acc_resp_valid    (acc_resp_valid),
      .m_acc_resp_slot     (acc_resp_slot),
      .m_acc_resp_keep     (acc_resp_keep),
      .s_tcopy_valid       (tcopy_valid),
      .s_tcopy_slot        (tcopy_slot),
      .s_tcopy_index       (tcopy_index),
      .s_tcopy_empty       (tcopy_empty),
      .s_tcopy_data        (tcopy_data),
      .s_rcopy_valid       (rcopy_valid),
      .s_rcopy_slot        (rcopy_slot),
      .s_rcopy_index       (rcopy_index),
      .s_rcopy_empty       (rcopy_empty),
      .s_rcopy_data        (rcopy_data),
      .s_jcopy_valid       (jcopy_valid),
      .s_jcopy_slot        (jcopy_slot),
      .s_jcopy_index       (jcopy_index),
      .s_jcopy_empty       (jcopy_empty),
      .s_jcopy_data        (jcopy_data),
      .s_scopy_valid       (scopy_valid),
      .s_scopy_slot        (scopy_slot),
      .s_scopy_index       (scopy_index),
      .s_scopy_empty       (scopy_empty),
      .s_scopy_data        (scopy_data),
      .s_xcopy_valid       (xcopy_valid),
      .s_xcopy_slot        (xcopy_slot),
      .s_xcopy_index       (xcopy_index),
      .s_xcopy_empty       (xcopy_empty),
      .s_xcopy_data        (xcopy_data),
      .s_cfg_ntower_active (cfg_ntower_active),
      .s_cfg_nresult_active(cfg_nresult_active),
      .s_cfg_ntower_shadow (cfg_ntower_shadow),
      .s_cfg_nresult_shadow(cfg_nresult_shadow),
      .s_cfg_njet_active   (cfg_njet_active),
      .s_cfg_njet_shadow   (cfg_njet_shadow),
      .s_cfg_nstrip_active (cfg_nstrip_active),
      .s_cfg_nstrip_shadow (cfg_nstrip_shadow),
      .s_cfg_nside_active  (cfg_nside_active),
      .s_cfg_nside_shadow  (cfg_nside_shadow),
      .commit_armed        (commit_armed),
      .m_axis_tdata        (m_readout_tdata),
      .m_axis_tvalid       (m_readout_tvalid),
      .m_axis_tready       (m_readout_tready),
      .m_axis_tlast        (m_readout_tlast),
      .busy                (readout_busy),
      .margin_short        (readout_margin_short),
      .error               (readout_error),
      .s_reg_addr          (reg_addr),
      .s_reg_wdata         (reg_wdata),
      .s_reg_write         (reg_write),
      .s_reg_read          (reg_read),
      .s_reg_sel           (reg_sel[`BCP_RB_DERAND]),
      .m_reg_rdata         (reg_rdata[`BCP_RB_DERAND*`BCP_REG_DATA_W+:`BCP_REG_DATA_W]),
      .m_reg_ack           (reg_ack[`BCP_RB_DERAND]),
      .m_reg_err           (reg_err[`BCP_RB_DERAND])
  );

endmodule
