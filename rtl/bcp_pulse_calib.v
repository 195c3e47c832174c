`include "bcp_pulse_defines.vh"

module bcp_pulse_calib (
    input wire clk,
    input wire rst_n,

    input wire                                            s_calib_valid,
    input wire [             `BCP_PULSE_WORD_INDEX_W-1:0] s_calib_index,
    input wire [  `BCP_PULSE_LANES*`BCP_PULSE_KIND_W-1:0] s_calib_kind,
    input wire [`BCP_PULSE_LANES*`BCP_PULSE_EXCESS_W-1:0] s_calib_excess,

    input wire [     `BCP_PULSE_LANES*`BCP_PULSE_GAIN_W-1:0] calib_gain,
    input wire [`BCP_PULSE_LANES*`BCP_PULSE_NOISE_CUT_W-1:0] calib_noise_cut,
    input wire [                       `BCP_PULSE_LANES-1:0] calib_enable,

    output wire                               m_tower_valid,
    output wire [`BCP_PULSE_WORD_INDEX_W-1:0] m_tower_index,
    output wire [     `BCP_PULSE_GROUP_W-1:0] m_tower_data
);

  localparam LANES = `BCP_PULSE_LANES;
  localparam EW = `BCP_PULSE_EXCESS_W;
  localparam GW = `BCP_PULSE_GAIN_W;
  localparam HALF_W = GW / 2;
  localparam PARTIAL_W = EW + HALF_W;
  localparam PRODUCT_W = `BCP_PULSE_CALIB_PRODUCT_W;
  localparam SHIFT = `BCP_PULSE_GAIN_SHIFT;
  localparam QW = PRODUCT_W - SHIFT;
  localparam NW = `BCP_PULSE_NOISE_CUT_W;
  localparam ETW = `BCP_PULSE_ET_W;
  localparam [ETW-1:0] ET_MAX = `BCP_PULSE_ET_MAX;
  localparam KW = `BCP_PULSE_KIND_W;
  localparam IW = `BCP_PULSE_WORD_INDEX_W;
  localparam DEPTH = 5;

  genvar lane;

  // group control
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH*IW-1:0] index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      index_reg <= {(DEPTH * IW) {1'b0}};
    end else begin
      valid_reg <= {valid_reg[DEPTH-2:0], s_calib_valid};
      index_reg <= {index_reg[(DEPTH-1)*IW-1:0], s_calib_index};
    end
  end

  assign m_tower_valid = valid_reg[DEPTH-1];
  assign m_tower_index = index_reg[(DEPTH-1)*IW+:IW];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [EW-1:0] excess;
      wire [GW-1:0] gain;
      wire [NW-1:0] noise_cut;

      assign excess = s_calib_excess[lane*EW+:EW];
      assign gain = calib_gain[lane*GW+:GW];
      assign noise_cut = calib_noise_cut[lane*NW+:NW];

      // kind of the crossing, carried to the tower select
      reg [(DEPTH-1)*KW-1:0] kind_reg;

      always @(posedge clk) begin
        if (!rst_n) kind_reg <= {((DEPTH - 1) * KW) {1'b0}};
        else kind_reg <= {kind_reg[(DEPTH-2)*KW-1:0], s_calib_kind[lane*KW+:KW]};
      end

      // partial products of the excess with the low and high halves of GAIN
      wire [PARTIAL_W-1:0] partial_low_next;
      wire [PARTIAL_W-1:0] partial_high_next;
      reg  [PARTIAL_W-1:0] partial_low_reg;
      reg  [PARTIAL_W-1:0] partial_high_reg;

      assign partial_low_next  = {{HALF_W{1'b0}}, excess} * {{EW{1'b0}}, gain[HALF_W-1:0]};
      assign partial_high_next = {{HALF_W{1'b0}}, excess} * {{EW{1'b0}}, gain[GW-1:HALF_W]};

      // excess * GAIN in 31 bits, of which only the quotient by 4096 is kept
      wire [PRODUCT_W-1:0] product_next;
      reg  [       QW-1:0] quotient_reg;
      wire                 unused_fraction;

      assign product_next = {{(PRODUCT_W - PARTIAL_W) {1'b0}}, partial_low_reg}
          + {partial_high_reg, {HALF_W{1'b0}}};
      assign unused_fraction = &{1'b0, product_next[SHIFT-1:0]};

      // quotient limited at 1023
      wire [ETW-1:0] limited_next;
      reg  [ETW-1:0] limited_reg;

      assign limited_next = (|quotient_reg[QW-1:ETW]) ? ET_MAX : quotient_reg[ETW-1:0];

      // NOISE_CUT
      wire [ETW-1:0] cut_next;
      reg  [ETW-1:0] cut_reg;

      assign cut_next = (limited_reg < noise_cut) ? {ETW{1'b0}} : limited_reg;

      // tower by kind and channel enable
      wire [ KW-1:0] kind;
      reg  [ETW-1:0] tower_next;
      reg  [ETW-1:0] tower_reg;

      assign kind = kind_reg[(DEPTH-2)*KW+:KW];

      always @(*) begin
        if (!calib_enable[lane]) tower_next = {ETW{1'b0}};
        else if (kind == `BCP_PULSE_KIND_SAT_PEAK) tower_next = ET_MAX;
        else if (kind == `BCP_PULSE_KIND_PEAK) tower_next = cut_reg;
        else tower_next = {ETW{1'b0}};
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          partial_low_reg  <= {PARTIAL_W{1'b0}};
          partial_high_reg <= {PARTIAL_W{1'b0}};
          quotient_reg     <= {QW{1'b0}};
          limited_reg      <= {ETW{1'b0}};
          cut_reg          <= {ETW{1'b0}};
          tower_reg        <= {ETW{1'b0}};
        end else begin
          partial_low_reg  <= partial_low_next;
          partial_high_reg <= partial_high_next;
          quotient_reg     <= product_next[PRODUCT_W-1:SHIFT];
          limited_reg      <= limited_next;
          cut_reg          <= cut_next;
          tower_reg        <= tower_next;
        end
      end

      assign m_tower_data[lane*ETW+:ETW] = tower_reg;
    end
  endgenerate

endmodule
