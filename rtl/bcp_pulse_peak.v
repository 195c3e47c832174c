`include "bcp_pulse_defines.vh"

module bcp_pulse_peak (
    input wire clk,
    input wire rst_n,

    input wire s_peak_valid,
    input wire [`BCP_PULSE_WORD_INDEX_W-1:0] s_peak_index,
    input wire [`BCP_PULSE_LANES*`BCP_PULSE_HISTORY_SAMPLES*`BCP_PULSE_SAMPLE_W-1:0] s_peak_samples,
    input wire [`BCP_PULSE_LANES*3*`BCP_PULSE_FILTER_W-1:0] s_peak_filter,
    input wire [`BCP_PULSE_LANES-1:0] s_peak_choice,

    input wire [`BCP_PULSE_LANES*(`BCP_PULSE_PEDESTAL_W+2*`BCP_PULSE_SAT_THR_W)-1:0] peak_tables,

    output wire [                    `BCP_PULSE_LANES-1:0] m_choice,
    output wire                                            m_calib_valid,
    output wire [             `BCP_PULSE_WORD_INDEX_W-1:0] m_calib_index,
    output wire [  `BCP_PULSE_LANES*`BCP_PULSE_KIND_W-1:0] m_calib_kind,
    output wire [`BCP_PULSE_LANES*`BCP_PULSE_EXCESS_W-1:0] m_calib_excess
);

  localparam LANES = `BCP_PULSE_LANES;
  localparam SW = `BCP_PULSE_SAMPLE_W;
  localparam XW = `BCP_PULSE_HISTORY_SAMPLES * SW;
  localparam FW = `BCP_PULSE_FILTER_W;
  localparam PEDW = `BCP_PULSE_PEDESTAL_W;
  localparam DW = `BCP_PULSE_DIFF_W;
  localparam EW = `BCP_PULSE_EXCESS_W;
  localparam TW = `BCP_PULSE_SAT_THR_W;
  localparam ROW_W = PEDW + 2 * TW;
  localparam KW = `BCP_PULSE_KIND_W;
  localparam IW = `BCP_PULSE_WORD_INDEX_W;
  localparam [SW-1:0] SAT = `BCP_PULSE_SAMPLE_SAT;

  // samples in the window, x(n - 3) lowest
  localparam BEFORE3 = 0;
  localparam BEFORE2 = 1;
  localparam BEFORE1 = 2;
  localparam CENTER = 3;
  localparam AFTER2 = 5;

  genvar lane;

  reg          valid_reg;
  reg [IW-1:0] index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      index_reg <= {IW{1'b0}};
    end else begin
      valid_reg <= s_peak_valid;
      index_reg <= s_peak_index;
    end
  end

  assign m_calib_valid = valid_reg;
  assign m_calib_index = index_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire        [  XW-1:0] samples;
      wire        [     5:0] saturated;
      wire signed [  FW-1:0] filter_before;
      wire signed [  FW-1:0] filter_center;
      wire signed [  FW-1:0] filter_after;
      wire signed [PEDW-1:0] pedestal;
      wire        [  TW-1:0] sat_low;
      wire        [  TW-1:0] sat_high;

      assign samples = s_peak_samples[lane*XW+:XW];
      assign filter_before = s_peak_filter[(3*lane+0)*FW+:FW];
      assign filter_center = s_peak_filter[(3*lane+1)*FW+:FW];
      assign filter_after = s_peak_filter[(3*lane+2)*FW+:FW];
      assign pedestal = peak_tables[lane*ROW_W+:PEDW];
      assign sat_low = peak_tables[lane*ROW_W+PEDW+:TW];
      assign sat_high = peak_tables[lane*ROW_W+PEDW+TW+:TW];

      genvar position;
      for (position = 0; position < 6; position = position + 1) begin : g_sat
        assign saturated[position] = (samples[position*SW+:SW] == SAT);
      end

      // run start at n and its tower test
      wire run_first;
      wire edge_high;
      wire chosen_here;
      wire near_saturation;
      wire filter_peak;

      assign run_first = saturated[CENTER] && !saturated[BEFORE1] && !saturated[BEFORE2]
          && !saturated[BEFORE3];
      assign edge_high = (samples[BEFORE1*SW+:SW] > sat_high)
          && (samples[BEFORE2*SW+:SW] > sat_low);
      assign chosen_here = (run_first && edge_high) || s_peak_choice[lane];
      assign near_saturation = |saturated[AFTER2:BEFORE2];
      assign filter_peak = (filter_center > filter_before) && (filter_center >= filter_after);

      reg [KW-1:0] kind_next;

      always @(*) begin
        if (chosen_here) kind_next = `BCP_PULSE_KIND_SAT_PEAK;
        else if (near_saturation) kind_next = `BCP_PULSE_KIND_SAT_ZERO;
        else if (filter_peak) kind_next = `BCP_PULSE_KIND_PEAK;
        else kind_next = `BCP_PULSE_KIND_NONE;
      end

      // f(n) - PEDESTAL in 20 bits, clamped at zero
      wire signed [DW-1:0] difference;
      wire        [EW-1:0] excess_next;

      assign difference  = {filter_center[FW-1], filter_center} - {pedestal[PEDW-1], pedestal};
      assign excess_next = difference[DW-1] ? {EW{1'b0}} : difference[EW-1:0];

      reg          choice_reg;
      reg [KW-1:0] kind_reg;
      reg [EW-1:0] excess_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          choice_reg <= 1'b0;
          kind_reg   <= `BCP_PULSE_KIND_NONE;
          excess_reg <= {EW{1'b0}};
        end else begin
          choice_reg <= s_peak_valid && run_first && !edge_high;
          kind_reg   <= kind_next;
          excess_reg <= excess_next;
        end
      end

      assign m_choice[lane] = choice_reg;
      assign m_calib_kind[lane*KW+:KW] = kind_reg;
      assign m_calib_excess[lane*EW+:EW] = excess_reg;
    end
  endgenerate

endmodule
