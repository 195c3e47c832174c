`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

module bcp_pulse_top (
    input wire clk,
    input wire rst_n,

    // timing
    input wire s_timing_valid,
    input wire s_timing_bcr,
    input wire s_timing_ecr,
    input wire s_timing_accept,

    // samples
    input wire [`BCP_WORD_W-1:0] s_sample_data,
    input wire                   s_sample_valid,
    input wire                   s_sample_sof,

    // tower link
    output wire [`BCP_WORD_W-1:0] m_link_data,
    output wire                   m_link_valid,
    output wire                   m_link_sof,

    // register access
    input  wire [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                              s_axil_awvalid,
    output wire                              s_axil_awready,
    input  wire [       `BCP_REG_DATA_W-1:0] s_axil_wdata,
    input  wire [                       3:0] s_axil_wstrb,
    input  wire                              s_axil_wvalid,
    output wire                              s_axil_wready,
    output wire [                       1:0] s_axil_bresp,
    output wire                              s_axil_bvalid,
    input  wire                              s_axil_bready,
    input  wire [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                              s_axil_arvalid,
    output wire                              s_axil_arready,
    output wire [       `BCP_REG_DATA_W-1:0] s_axil_rdata,
    output wire [                       1:0] s_axil_rresp,
    output wire                              s_axil_rvalid,
    input  wire                              s_axil_rready
);

  localparam LANES = `BCP_PULSE_LANES;
  localparam IW = `BCP_PULSE_WORD_INDEX_W;
  localparam GROUP_W = `BCP_PULSE_GROUP_W;
  localparam SAMPLES_W = LANES * `BCP_PULSE_HISTORY_SAMPLES * `BCP_PULSE_SAMPLE_W;
  localparam FILTERS_W = LANES * 3 * `BCP_PULSE_FILTER_W;
  localparam COEFS_W = LANES * `BCP_PULSE_COEFS_W;
  localparam TABLES_W = LANES * (`BCP_PULSE_PEDESTAL_W + 2 * `BCP_PULSE_SAT_THR_W);
  localparam KINDS_W = LANES * `BCP_PULSE_KIND_W;
  localparam EXCESS_W = LANES * `BCP_PULSE_EXCESS_W;
  localparam GAINS_W = LANES * `BCP_PULSE_GAIN_W;
  localparam CUTS_W = LANES * `BCP_PULSE_NOISE_CUT_W;

  // timing and slots
  wire                                 phase_zero;
  wire                                 run_restart;
  wire                                 xing_record;
  wire [`BCP_PULSE_SAMPLE_PHASE_W-1:0] sample_phase;
  wire                                 phase_change;

  // playback
  wire                                 play_enable;
  wire [   `BCP_PULSE_CROSSINGS_W-1:0] play_length;
  wire                                 play_active;
  wire                                 play_en;
  wire                                 play_we;
  wire [    `BCP_PULSE_BUF_ADDR_W-1:0] play_addr;
  wire [              `BCP_WORD_W-1:0] play_wdata;
  wire [              `BCP_WORD_W-1:0] play_rdata;

  // sample words and bad flags
  wire                                 word_valid;
  wire [                       IW-1:0] word_index;
  wire [                  GROUP_W-1:0] word_data;
  wire                                 word_run_start;
  wire                                 word_prev_bad;
  wire [              `BCP_WORD_W-1:0] spy_word;
  wire                                 bad_valid;
  wire                                 bad;
  wire                                 bad_run_start;

  // filter to peak finder
  wire                                 peak_valid;
  wire [                       IW-1:0] peak_index;
  wire [                SAMPLES_W-1:0] peak_samples;
  wire [                FILTERS_W-1:0] peak_filter;
  wire [                    LANES-1:0] peak_choice;
  wire [                    LANES-1:0] choice;

  // peak finder to calibration
  wire                                 calib_valid;
  wire [                       IW-1:0] calib_index;
  wire [                  KINDS_W-1:0] calib_kind;
  wire [                 EXCESS_W-1:0] calib_excess;

  // calibration to frame builder
  wire                                 tower_valid;
  wire [                       IW-1:0] tower_index;
  wire [                  GROUP_W-1:0] tower_data;

  // table rows
  wire [                  COEFS_W-1:0] filter_coefs;
  wire [                 TABLES_W-1:0] peak_tables;
  wire [                  GAINS_W-1:0] calib_gain;
  wire [                   CUTS_W-1:0] calib_noise_cut;
  wire [                    LANES-1:0] calib_enable;

  // frame slots
  wire                                 frame_start;
  wire [             `BCP_BUNCH_W-1:0] frame_bunch;
  wire                                 frame_marked;

  bcp_pulse_sample u_sample (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_sample_data   (s_sample_data),
      .s_sample_valid  (s_sample_valid),
      .s_sample_sof    (s_sample_sof),
      .phase_zero      (phase_zero),
      .run_restart     (run_restart),
      .xing_record     (xing_record),
      .sample_phase    (sample_phase),
      .phase_change    (phase_change),
      .play_enable     (play_enable),
      .play_length     (play_length),
      .play_active     (play_active),
      .play_en         (play_en),
      .play_we         (play_we),
      .play_addr       (play_addr),
      .play_wdata      (play_wdata),
      .play_rdata      (play_rdata),
      .m_word_valid    (word_valid),
      .m_word_index    (word_index),
      .m_word_data     (word_data),
      .m_word_run_start(word_run_start),
      .m_word_prev_bad (word_prev_bad),
      .m_spy_word      (spy_word),
      .m_bad_valid     (bad_valid),
      .m_bad           (bad),
      .m_bad_run_start (bad_run_start)
  );

  bcp_pulse_filter u_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_word_valid    (word_valid),
      .s_word_index    (word_index),
      .s_word_data     (word_data),
      .s_word_run_start(word_run_start),
      .s_word_prev_bad (word_prev_bad),
      .filter_coefs    (filter_coefs),
      .s_choice        (choice),
      .m_peak_valid    (peak_valid),
      .m_peak_index    (peak_index),
      .m_peak_samples  (peak_samples),
      .m_peak_filter   (peak_filter),
      .m_peak_choice   (peak_choice)
  );

  bcp_pulse_peak u_peak (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_peak_valid  (peak_valid),
      .s_peak_index  (peak_index),
      .s_peak_samples(peak_samples),
      .s_peak_filter (peak_filter),
      .s_peak_choice (peak_choice),
      .peak_tables   (peak_tables),
      .m_choice      (choice),
      .m_calib_valid (calib_valid),
      .m_calib_index (calib_index),
      .m_calib_kind  (calib_kind),
      .m_calib_excess(calib_excess)
  );

  bcp_pulse_calib u_calib (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_calib_valid  (calib_valid),
      .s_calib_index  (calib_index),
      .s_calib_kind   (calib_kind),
      .s_calib_excess (calib_excess),
      .calib_gain     (calib_gain),
      .calib_noise_cut(calib_noise_cut),
      .calib_enable   (calib_enable),
      .m_tower_valid  (tower_valid),
      .m_tower_index  (tower_index),
      .m_tower_data   (tower_data)
  );

  bcp_pulse_frame u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_tower_valid(tower_valid),
      .s_tower_index(tower_index),
      .s_tower_data (tower_data),
      .frame_start  (frame_start),
      .frame_bunch  (frame_bunch),
      .frame_marked (frame_marked),
      .m_link_data  (m_link_data),
      .m_link_valid (m_link_valid),
      .m_link_sof   (m_link_sof)
  );

  bcp_pulse_control u_control (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_timing_valid (s_timing_valid),
      .s_timing_bcr   (s_timing_bcr),
      .s_timing_ecr   (s_timing_ecr),
      .s_timing_accept(s_timing_accept),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .phase_zero     (phase_zero),
      .run_restart    (run_restart),
      .xing_record    (xing_record),
      .sample_phase   (sample_phase),
      .phase_change   (phase_change),
      .play_enable    (play_enable),
      .play_length    (play_length),
      .play_active    (play_active),
      .play_en        (play_en),
      .play_we        (play_we),
      .play_addr      (play_addr),
      .play_wdata     (play_wdata),
      .play_rdata     (play_rdata),
      .s_word_valid   (word_valid),
      .s_spy_word     (spy_word),
      .s_bad_valid    (bad_valid),
      .s_bad          (bad),
      .s_bad_run_start(bad_run_start),
      .filter_coefs   (filter_coefs),
      .peak_tables    (peak_tables),
      .calib_gain     (calib_gain),
      .calib_noise_cut(calib_noise_cut),
      .calib_enable   (calib_enable),
      .frame_start    (frame_start),
      .frame_bunch    (frame_bunch),
      .frame_marked   (frame_marked),
      .s_link_data    (m_link_data),
      .s_link_valid   (m_link_valid),
      .s_link_sof     (m_link_sof)
  );

endmodule
