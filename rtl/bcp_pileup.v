`include "bcp_defines.vh"

module bcp_pileup (
    input wire clk,
    input wire rst_n,

    input wire                      s_image_valid,
    input wire [  `BCP_IMAGE_W-1:0] s_image_towers,
    input wire [  `BCP_NUM_POS-1:0] s_image_live,
    input wire [  `BCP_NUM_POS-1:0] s_image_link_err,
    input wire [  `BCP_BUNCH_W-1:0] s_image_bunch,
    input wire [    `BCP_SEQ_W-1:0] s_image_seq,
    input wire                      s_image_token,
    input wire [`BCP_NUM_LINKS-1:0] s_image_zeroed,

    input wire [  `BCP_STRIP_IMAGE_W-1:0] s_strip_strips,
    input wire [  `BCP_NUM_STRIP_POS-1:0] s_strip_link_error,
    input wire [`BCP_NUM_STRIP_LINKS-1:0] s_strip_zeroed,

    input wire [`BCP_COL_BINS_W-1:0] s_col_bin_shadow,

    output wire                      m_image_valid,
    output wire [  `BCP_IMAGE_W-1:0] m_image_towers,
    output wire [  `BCP_IMAGE_W-1:0] m_image_raw,
    output wire [  `BCP_NUM_POS-1:0] m_image_link_err,
    output wire [  `BCP_BUNCH_W-1:0] m_image_bunch,
    output wire [    `BCP_SEQ_W-1:0] m_image_seq,
    output wire                      m_image_token,
    output wire [`BCP_NUM_LINKS-1:0] m_image_zeroed,

    output wire [  `BCP_STRIP_IMAGE_W-1:0] m_strip_strips,
    output wire [  `BCP_NUM_STRIP_POS-1:0] m_strip_link_error,
    output wire [`BCP_NUM_STRIP_LINKS-1:0] m_strip_zeroed,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam TW = `BCP_TOWER_W;
  localparam [TW-1:0] TOWER_SAT = `BCP_TOWER_SAT;
  localparam ENV_ROWS = `BCP_ENV_PHI;
  localparam ENV_COLS = `BCP_ENV_ETA;
  localparam CORE_ROWS = `BCP_CORE_PHI;
  localparam NUM_POS = `BCP_NUM_POS;
  localparam RINGS = `BCP_NUM_RINGS;
  localparam ENTRY_W = `BCP_PU_ENTRY_W;
  localparam CEIL_W = `BCP_PU_CEIL_W;
  localparam SCALE_W = `BCP_PU_SCALE_W;
  localparam OFFSET_W = `BCP_PU_OFFSET_W;
  localparam SCALE_LSB = `BCP_PU_SCALE_LSB;
  localparam OFFSET_LSB = `BCP_PU_OFFSET_LSB;
  localparam SUM_W = `BCP_PU_RING_SUM_W;
  localparam COUNT_W = `BCP_PU_COUNT_W;
  localparam K_W = `BCP_PU_RECIPROCAL_W;
  localparam SHIFT = `BCP_PU_SHIFT;
  localparam STRIP_W = `BCP_STRIP_IMAGE_W;
  localparam STRIP_POS = `BCP_NUM_STRIP_POS;
  localparam STRIP_LINKS = `BCP_NUM_STRIP_LINKS;

  // sum * K(n) stays below 2^27 because the sum is at most n * 1023
  localparam PRODUCT_W = 27;
  localparam SCALED_W = PRODUCT_W + SCALE_W;
  localparam ESTIMATE_W = SCALED_W - SHIFT + 1;

  genvar ring;
  genvar row;

  // K(n) = ceil(65536 / n), K(0) = 0
  function [K_W-1:0] reciprocal;
    input [COUNT_W-1:0] count;
    begin
      case (count)
        5'd1: reciprocal = 17'd65536;
        5'd2: reciprocal = 17'd32768;
        5'd3: reciprocal = 17'd21846;
        5'd4: reciprocal = 17'd16384;
        5'd5: reciprocal = 17'd13108;
        5'd6: reciprocal = 17'd10923;
        5'd7: reciprocal = 17'd9363;
        5'd8: reciprocal = 17'd8192;
        5'd9: reciprocal = 17'd7282;
        5'd10: reciprocal = 17'd6554;
        5'd11: reciprocal = 17'd5958;
        5'd12: reciprocal = 17'd5462;
        5'd13: reciprocal = 17'd5042;
        5'd14: reciprocal = 17'd4682;
        5'd15: reciprocal = 17'd4370;
        5'd16: reciprocal = 17'd4096;
        default: reciprocal = {K_W{1'b0}};
      endcase
    end
  endfunction

  // tables
  wire [RINGS*ENTRY_W-1:0] selected_entries;
  wire [RINGS*ENTRY_W-1:0] active_entries;
  wire                     load_active;

  assign load_active = s_image_valid && s_image_token;

  bcp_pileup_tables u_tables (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_active     (load_active),
      .s_col_bin_shadow(s_col_bin_shadow),
      .selected_entries(selected_entries),
      .active_entries  (active_entries),
      .s_reg_addr      (s_reg_addr),
      .s_reg_wdata     (s_reg_wdata),
      .s_reg_write     (s_reg_write),
      .s_reg_read      (s_reg_read),
      .s_reg_sel       (s_reg_sel),
      .m_reg_rdata     (m_reg_rdata),
      .m_reg_ack       (m_reg_ack),
      .m_reg_err       (m_reg_err)
  );

  // valid and token through the stages
  reg valid1_reg;
  reg valid2_reg;
  reg valid3_reg;
  reg token1_reg;
  reg token2_reg;
  reg token3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
      valid3_reg <= 1'b0;
      token1_reg <= 1'b0;
      token2_reg <= 1'b0;
      token3_reg <= 1'b0;
    end else begin
      valid1_reg <= s_image_valid;
      valid2_reg <= valid1_reg;
      valid3_reg <= valid2_reg;
      token1_reg <= load_active;
      token2_reg <= token1_reg;
      token3_reg <= token2_reg;
    end
  end

  // ring estimates and the corrected image
  wire [TW*NUM_POS-1:0] corrected;

  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
      localparam RING_LAYER = ring / ENV_COLS;
      localparam ENV_COL = ring % ENV_COLS;

      // stage 1: clamp, sum and live count of the core rows
      // a tower that is not live already reads zero, and is masked again so
      // that the product bound holds for any input
      wire [     ENTRY_W-1:0] entry1;
      wire [      CEIL_W-1:0] ceiling;
      reg  [       SUM_W-1:0] sum_next;
      reg  [     COUNT_W-1:0] count_next;
      reg  [       SUM_W-1:0] sum1_reg;
      reg  [         K_W-1:0] k1_reg;
      wire [   CORE_ROWS-1:0] live;
      wire [CORE_ROWS*TW-1:0] clamped;

      assign entry1  = s_image_token ? selected_entries[ring*ENTRY_W+:ENTRY_W]
          : active_entries[ring*ENTRY_W+:ENTRY_W];
      assign ceiling = entry1[CEIL_W-1:0];

      for (row = 0; row < CORE_ROWS; row = row + 1) begin : g_row
        localparam POS = (RING_LAYER * ENV_ROWS + row + 1) * ENV_COLS + ENV_COL;
        wire [TW-1:0] tower = s_image_towers[POS*TW+:TW] & {TW{s_image_live[POS]}};

        assign live[row] = s_image_live[POS];
        assign clamped[row*TW+:TW] = (tower < ceiling) ? tower : ceiling;
      end

      integer term;

      always @(*) begin
        sum_next   = {SUM_W{1'b0}};
        count_next = {COUNT_W{1'b0}};
        for (term = 0; term < CORE_ROWS; term = term + 1) begin
          sum_next   = sum_next + {{(SUM_W - TW) {1'b0}}, clamped[term*TW+:TW]};
          count_next = count_next + {{(COUNT_W - 1) {1'b0}}, live[term]};
        end
      end

      always @(posedge clk) begin
        sum1_reg <= sum_next;
        k1_reg   <= reciprocal(count_next);
      end

      // stage 2: sum * K(n)
      wire [SUM_W+K_W-1:0] product;
      reg  [PRODUCT_W-1:0] product2_reg;

      assign product = sum1_reg * k1_reg;

      always @(posedge clk) begin
        product2_reg <= product[PRODUCT_W-1:0];
      end

      // stage 3: scale, shift, offset and limit
      wire [   ENTRY_W-1:0] entry3;
      wire [  SCALED_W-1:0] scaled;
      wire [ESTIMATE_W-1:0] offset_sum;
      reg  [        TW-1:0] estimate3_reg;

      assign entry3 = token2_reg ? selected_entries[ring*ENTRY_W+:ENTRY_W]
          : active_entries[ring*ENTRY_W+:ENTRY_W];
      assign scaled = product2_reg * entry3[SCALE_LSB+:SCALE_W];
      assign offset_sum = {1'b0, scaled[SCALED_W-1:SHIFT]}
          + {{(ESTIMATE_W - OFFSET_W) {1'b0}}, entry3[OFFSET_LSB+:OFFSET_W]};

      always @(posedge clk) begin
        estimate3_reg <= (|offset_sum[ESTIMATE_W-1:TW]) ? TOWER_SAT : offset_sum[TW-1:0];
      end

      // stage 4: subtraction from every tower of the ring
      for (row = 0; row < ENV_ROWS; row = row + 1) begin : g_tower
        localparam POS = (RING_LAYER * ENV_ROWS + row) * ENV_COLS + ENV_COL;
        wire [TW-1:0] raw = s_image_towers[POS*TW+:TW];
        wire [  TW:0] difference = {1'b0, raw} - {1'b0, estimate3_reg};

        assign corrected[POS*TW+:TW] = (raw == TOWER_SAT) ? TOWER_SAT
            : difference[TW] ? {TW{1'b0}} : difference[TW-1:0];
      end

      wire unused_ring = &{
        1'b0, product[SUM_W+K_W-1:PRODUCT_W], scaled[SHIFT-1:0], entry1[ENTRY_W-1:CEIL_W], entry3[CEIL_W-1:0]
      };
    end
  endgenerate

  reg                      image_valid_reg;
  reg                      image_token_reg;
  reg [    TW*NUM_POS-1:0] image_towers_reg;
  reg [    TW*NUM_POS-1:0] image_raw_reg;
  reg [       NUM_POS-1:0] image_link_err_reg;
  reg [  `BCP_BUNCH_W-1:0] image_bunch_reg;
  reg [    `BCP_SEQ_W-1:0] image_seq_reg;
  reg [`BCP_NUM_LINKS-1:0] image_zeroed_reg;
  reg [       STRIP_W-1:0] strip_strips_reg;
  reg [     STRIP_POS-1:0] strip_link_error_reg;
  reg [   STRIP_LINKS-1:0] strip_zeroed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      image_valid_reg <= 1'b0;
      image_token_reg <= 1'b0;
    end else begin
      image_valid_reg <= valid3_reg;
      if (valid3_reg) begin
        image_token_reg <= token3_reg;
      end
    end
  end

  // the mapper holds its outputs for the whole crossing, so the copies come
  // straight from its ports
  always @(posedge clk) begin
    if (valid3_reg) begin
      image_towers_reg     <= corrected;
      image_raw_reg        <= s_image_towers;
      image_link_err_reg   <= s_image_link_err;
      image_bunch_reg      <= s_image_bunch;
      image_seq_reg        <= s_image_seq;
      image_zeroed_reg     <= s_image_zeroed;
      strip_strips_reg     <= s_strip_strips;
      strip_link_error_reg <= s_strip_link_error;
      strip_zeroed_reg     <= s_strip_zeroed;
    end
  end

  assign m_image_valid      = image_valid_reg;
  assign m_image_towers     = image_towers_reg;
  assign m_image_raw        = image_raw_reg;
  assign m_image_link_err   = image_link_err_reg;
  assign m_image_bunch      = image_bunch_reg;
  assign m_image_seq        = image_seq_reg;
  assign m_image_token      = image_token_reg;
  assign m_image_zeroed     = image_zeroed_reg;
  assign m_strip_strips     = strip_strips_reg;
  assign m_strip_link_error = strip_link_error_reg;
  assign m_strip_zeroed     = strip_zeroed_reg;

  // rows 0, 17 and 18 are corrected but never summed, so their live flags go unread
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_outer
      localparam FIRST = ((ring / ENV_COLS) * ENV_ROWS) * ENV_COLS + ring % ENV_COLS;
      localparam LAST = FIRST + (ENV_ROWS - 2) * ENV_COLS;

      wire unused_live = &{1'b0, s_image_live[FIRST], s_image_live[LAST], s_image_live[LAST+ENV_COLS]};
    end
  endgenerate

endmodule
