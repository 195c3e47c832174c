`include "bcp_defines.vh"

module bcp_shape_window (
    input wire clk,

    input wire [4*`BCP_GROUP_BITS-1:0] s_strips,
    input wire [   4*`BCP_TOWER_W-1:0] s_em,
    input wire [   4*`BCP_TOWER_W-1:0] s_had,
    input wire [                  3:0] s_link_error,

    output wire [`BCP_SHAPE_CODE_W-1:0] m_concentration,
    output wire [`BCP_SHAPE_CODE_W-1:0] m_width,
    output wire [`BCP_SHAPE_CODE_W-1:0] m_had_fraction,
    output wire                         m_strip_sat,
    output wire                         m_link_error
);

  localparam STW = `BCP_STRIP_W;
  localparam TW = `BCP_TOWER_W;
  localparam GROUP = `BCP_STRIPS_PER_GROUP;
  localparam PROFILE = `BCP_STRIP_PROFILE;
  localparam SW = `BCP_STRIP_SUM_W;
  localparam NW = `BCP_STRIP_NEIGHBOR_W;
  localparam E3W = `BCP_STRIP_E3_W;
  localparam E8W = `BCP_STRIP_E8_W;
  localparam M1W = `BCP_STRIP_M1_W;
  localparam M2W = `BCP_STRIP_M2_W;
  localparam WW = `BCP_STRIP_WIDTH_SUM_W;
  localparam CW = `BCP_CORE_SUM_W;
  localparam CHW = `BCP_CORE_TOTAL_W;
  localparam QW = `BCP_SHAPE_CODE_W;
  localparam STEPS = `BCP_SHAPE_STEPS_PER_STAGE;
  localparam DIV_STAGES = `BCP_SHAPE_DIV_STEPS / STEPS;
  localparam KW = 3;
  localparam KSQ_W = 6;
  localparam TIE_TERMS = 2 * PROFILE - 3;
  localparam TIE_W = E8W + 4;
  localparam WIDTH_PART_W = E8W + 2;
  localparam HELD_QUOTIENT_W = STEPS * (DIV_STAGES - 1) * DIV_STAGES / 2;

  // limit and window flags carried beside the division
  localparam FLAGS = 7;
  localparam CONCENTRATION_MAX = 0;
  localparam WIDTH_MAX = 1;
  localparam WIDTH_ZERO = 2;
  localparam HAD_FRACTION_MAX = 3;
  localparam HAD_FRACTION_ZERO = 4;
  localparam STRIP_SAT = 5;
  localparam LINK_ERROR = 6;
  localparam [QW-1:0] CODE_MAX = `BCP_SHAPE_CODE_MAX;

  genvar k;
  genvar t;
  genvar stage;
  integer                  a;
  integer                  b;
  integer                  m;
  integer                  index;
  integer                  lower;
  integer                  upper;
  integer                  j;
  integer                  bit_index;

  // stage 1: strip profile, core sums and flags
  // positions are (p, c), (p + 1, c), (p, c + 1) and (p + 1, c + 1), so strips
  // 0 to 3 of the profile come from the first two and 4 to 7 from the others
  wire    [PROFILE*SW-1:0] profile_next;
  wire    [   4*GROUP-1:0] strip_full;
  wire    [        CW-1:0] em_core_next;
  wire    [        CW-1:0] had_core_next;

  generate
    for (k = 0; k < PROFILE; k = k + 1) begin : g_profile
      localparam UPPER = 2 * (k / GROUP) * GROUP + k % GROUP;
      localparam LOWER = UPPER + GROUP;
      assign profile_next[k*SW+:SW] = {1'b0, s_strips[UPPER*STW+:STW]}
          + {1'b0, s_strips[LOWER*STW+:STW]};
    end
    for (k = 0; k < 4 * GROUP; k = k + 1) begin : g_strip_full
      assign strip_full[k] = (s_strips[k*STW+:STW] == `BCP_STRIP_SAT);
    end
  endgenerate

  assign em_core_next = {2'b00, s_em[0*TW+:TW]} + {2'b00, s_em[1*TW+:TW]}
      + {2'b00, s_em[2*TW+:TW]} + {2'b00, s_em[3*TW+:TW]};
  assign had_core_next = {2'b00, s_had[0*TW+:TW]} + {2'b00, s_had[1*TW+:TW]}
      + {2'b00, s_had[2*TW+:TW]} + {2'b00, s_had[3*TW+:TW]};

  reg [PROFILE*SW-1:0] profile_reg;
  reg [        CW-1:0] em_core_reg;
  reg [        CW-1:0] had_core_s1_reg;
  reg                  strip_sat_s1_reg;
  reg                  link_error_s1_reg;

  always @(posedge clk) begin
    profile_reg       <= profile_next;
    em_core_reg       <= em_core_next;
    had_core_s1_reg   <= had_core_next;
    strip_sat_s1_reg  <= |strip_full;
    link_error_s1_reg <= |s_link_error;
  end

  // stage 2: peak candidates, E3, E8 and the moments
  // a candidate is a strip that no other strip beats on its value or, at an
  // equal value, on its neighbor sum; candidates share s and the neighbor sum
  wire [PROFILE*NW-1:0] neighbor;
  reg  [   PROFILE-1:0] candidate_next;
  reg  [        SW-1:0] peak_strip;
  reg  [        NW-1:0] peak_neighbor;
  reg                   strip_greater;
  reg                   strip_equal;
  reg                   neighbor_greater;
  reg                   neighbor_equal;
  reg  [       E8W-1:0] e8_next;
  reg  [       M1W-1:0] m1_next;
  reg  [       M2W-1:0] m2_next;
  wire [       E3W-1:0] e3_next;

  generate
    for (k = 0; k < PROFILE; k = k + 1) begin : g_neighbor
      if (k == 0) begin : g_first
        assign neighbor[k*NW+:NW] = {1'b0, profile_reg[(k+1)*SW+:SW]};
      end else if (k == PROFILE - 1) begin : g_last
        assign neighbor[k*NW+:NW] = {1'b0, profile_reg[(k-1)*SW+:SW]};
      end else begin : g_inner
        assign neighbor[k*NW+:NW] = {1'b0, profile_reg[(k-1)*SW+:SW]}
            + {1'b0, profile_reg[(k+1)*SW+:SW]};
      end
    end
  endgenerate

  always @(*) begin
    candidate_next = {PROFILE{1'b1}};
    for (a = 0; a < PROFILE; a = a + 1) begin
      for (b = a + 1; b < PROFILE; b = b + 1) begin
        strip_greater = (profile_reg[a*SW+:SW] > profile_reg[b*SW+:SW]);
        strip_equal = (profile_reg[a*SW+:SW] == profile_reg[b*SW+:SW]);
        neighbor_greater = (neighbor[a*NW+:NW] > neighbor[b*NW+:NW]);
        neighbor_equal = (neighbor[a*NW+:NW] == neighbor[b*NW+:NW]);
        if (strip_greater || (strip_equal && neighbor_greater)) begin
          candidate_next[b] = 1'b0;
        end
        if (!strip_greater && !strip_equal
            || strip_equal && !neighbor_greater && !neighbor_equal) begin
          candidate_next[a] = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    peak_strip    = {SW{1'b0}};
    peak_neighbor = {NW{1'b0}};
    for (m = 0; m < PROFILE; m = m + 1) begin
      peak_strip    = peak_strip | ({SW{candidate_next[m]}} & profile_reg[m*SW+:SW]);
      peak_neighbor = peak_neighbor | ({NW{candidate_next[m]}} & neighbor[m*NW+:NW]);
    end
  end

  assign e3_next = {2'b00, peak_strip} + {1'b0, peak_neighbor};

  always @(*) begin
    e8_next = {E8W{1'b0}};
    m1_next = {M1W{1'b0}};
    m2_next = {M2W{1'b0}};
    for (j = 0; j < PROFILE; j = j + 1) begin
      e8_next = e8_next + {{(E8W - SW) {1'b0}}, profile_reg[j*SW+:SW]};
      for (bit_index = 0; bit_index < KW; bit_index = bit_index + 1) begin
        if (((j >> bit_index) & 1) == 1) begin
          m1_next = m1_next + ({{(M1W - SW) {1'b0}}, profile_reg[j*SW+:SW]} << bit_index);
        end
      end
      for (bit_index = 0; bit_index < KSQ_W; bit_index = bit_index + 1) begin
        if ((((j * j) >> bit_index) & 1) == 1) begin
          m2_next = m2_next + ({{(M2W - SW) {1'b0}}, profile_reg[j*SW+:SW]} << bit_index);
        end
      end
    end
  end

  reg [PROFILE-1:0] candidate_reg;
  reg [    E3W-1:0] e3_s2_reg;
  reg [    E8W-1:0] e8_s2_reg;
  reg [    M1W-1:0] m1_s2_reg;
  reg [    M2W-1:0] m2_s2_reg;
  reg [    CHW-1:0] core_total_s2_reg;
  reg [     CW-1:0] had_core_s2_reg;
  reg               em_zero_s2_reg;
  reg               strip_sat_s2_reg;
  reg               link_error_s2_reg;

  always @(posedge clk) begin
    candidate_reg     <= candidate_next;
    e3_s2_reg         <= e3_next;
    e8_s2_reg         <= e8_next;
    m1_s2_reg         <= m1_next;
    m2_s2_reg         <= m2_next;
    core_total_s2_reg <= {1'b0, em_core_reg} + {1'b0, had_core_s1_reg};
    had_core_s2_reg   <= had_core_s1_reg;
    em_zero_s2_reg    <= (em_core_reg == {CW{1'b0}});
    strip_sat_s2_reg  <= strip_sat_s1_reg;
    link_error_s2_reg <= link_error_s1_reg;
  end

  // stage 3: k* among the candidates, and the limit tests that need no W
  // of two candidates a < b, a has the smaller or equal W exactly when
  // 2 M1 <= (a + b) E8, so one test per value of a + b settles every pair
  wire [TIE_TERMS:1] lower_nearer;
  reg  [PROFILE-1:0] peak;
  reg  [     KW-1:0] peak_index;
  reg  [  KSQ_W-1:0] peak_square;

  generate
    for (t = 1; t <= TIE_TERMS; t = t + 1) begin : g_tie
      localparam [TIE_W-1:0] FACTOR = t;
      wire [TIE_W-1:0] spread = {{(TIE_W - E8W) {1'b0}}, e8_s2_reg} * FACTOR;
      assign lower_nearer[t] = (spread >= {{(TIE_W - M1W - 1) {1'b0}}, m1_s2_reg, 1'b0});
    end
  endgenerate

  always @(*) begin
    peak = candidate_reg;
    for (lower = 0; lower < PROFILE; lower = lower + 1) begin
      for (upper = lower + 1; upper < PROFILE; upper = upper + 1) begin
        if (candidate_reg[lower] && candidate_reg[upper]) begin
          if (lower_nearer[lower+upper]) begin
            peak[upper] = 1'b0;
          end else begin
            peak[lower] = 1'b0;
          end
        end
      end
    end
  end

  always @(*) begin
    peak_index  = {KW{1'b0}};
    peak_square = {KSQ_W{1'b0}};
    for (index = 0; index < PROFILE; index = index + 1) begin
      peak_index  = peak_index | ({KW{peak[index]}} & index[KW-1:0]);
      peak_square = peak_square | ({KSQ_W{peak[index]}} & (index[KSQ_W-1:0] * index[KSQ_W-1:0]));
    end
  end

  // bit 1 of a square is always zero and is not stored
  reg [   KW-1:0] peak_index_reg;
  reg [KSQ_W-2:0] peak_square_reg;
  reg [  E3W-1:0] e3_s3_reg;
  reg [  E8W-1:0] e8_s3_reg;
  reg [  M1W-1:0] m1_s3_reg;
  reg [  M2W-1:0] m2_s3_reg;
  reg [  CHW-1:0] core_total_s3_reg;
  reg [   CW-1:0] had_core_s3_reg;
  reg             concentration_max_s3_reg;
  reg             strips_empty_s3_reg;
  reg             had_fraction_max_s3_reg;
  reg             cores_empty_s3_reg;
  reg             strip_sat_s3_reg;
  reg             link_error_s3_reg;

  always @(posedge clk) begin
    peak_index_reg <= peak_index;
    peak_square_reg <= {peak_square[KSQ_W-1:2], peak_square[0]};
    e3_s3_reg <= e3_s2_reg;
    e8_s3_reg <= e8_s2_reg;
    m1_s3_reg <= m1_s2_reg;
    m2_s3_reg <= m2_s2_reg;
    core_total_s3_reg <= core_total_s2_reg;
    had_core_s3_reg <= had_core_s2_reg;
    concentration_max_s3_reg <= (e8_s2_reg == {E8W{1'b0}})
        || ({{(E8W - E3W) {1'b0}}, e3_s2_reg} == e8_s2_reg);
    strips_empty_s3_reg <= (e8_s2_reg == {E8W{1'b0}});
    had_fraction_max_s3_reg <= em_zero_s2_reg && (core_total_s2_reg != {CHW{1'b0}});
    cores_empty_s3_reg <= (core_total_s2_reg == {CHW{1'b0}});
    strip_sat_s3_reg <= strip_sat_s2_reg;
    link_error_s3_reg <= link_error_s2_reg;
  end

  // stage 4: W = M2 - 2 k* M1 + k*^2 E8 and the width limit
  // the sum is taken modulo 2^17, which is exact because W fits
  wire [WW-1:0] spread_term;
  wire [WW-1:0] pull_term;
  wire [WW-1:0] width_sum;
  wire          width_limit;

  assign spread_term = {{(WW - E8W) {1'b0}}, e8_s3_reg} * {
    {(WW - KSQ_W) {1'b0}}, peak_square_reg[KSQ_W-2:1], 1'b0, peak_square_reg[0]
  };
  assign pull_term = {{(WW - M1W) {1'b0}}, m1_s3_reg} * {{(WW - KW - 1) {1'b0}}, peak_index_reg, 1'b0};
  assign width_sum = m2_s3_reg + spread_term - pull_term;
  assign width_limit = (width_sum[WW-1:2] >= {{(WW - 2 - E8W) {1'b0}}, e8_s3_reg});

  reg [         E3W-1:0] e3_s4_reg;
  reg [WIDTH_PART_W-1:0] width_part_s4_reg;
  reg [         E8W-1:0] e8_s4_reg;
  reg [         CHW-1:0] core_total_s4_reg;
  reg [          CW-1:0] had_core_s4_reg;
  reg [       FLAGS-1:0] flags_s4_reg;

  always @(posedge clk) begin
    e3_s4_reg                       <= e3_s3_reg;
    width_part_s4_reg               <= width_sum[WIDTH_PART_W-1:0];
    e8_s4_reg                       <= e8_s3_reg;
    core_total_s4_reg               <= core_total_s3_reg;
    had_core_s4_reg                 <= had_core_s3_reg;
    flags_s4_reg[CONCENTRATION_MAX] <= concentration_max_s3_reg;
    flags_s4_reg[WIDTH_MAX]         <= width_limit && !strips_empty_s3_reg;
    flags_s4_reg[WIDTH_ZERO]        <= strips_empty_s3_reg;
    flags_s4_reg[HAD_FRACTION_MAX]  <= had_fraction_max_s3_reg;
    flags_s4_reg[HAD_FRACTION_ZERO] <= cores_empty_s3_reg;
    flags_s4_reg[STRIP_SAT]         <= strip_sat_s3_reg;
    flags_s4_reg[LINK_ERROR]        <= link_error_s3_reg;
  end

  // stages 5 to 8: restoring division, two quotient bits a stage
  // the width divides W / 4 with the two low bits of W as the first dividend
  // bits, so 64 W / E8 needs no wider remainder; a quotient is kept in the
  // stage registers with only the bits it has so far
  wire [DIV_STAGES*E8W-1:0] concentration_remainder_in;
  wire [DIV_STAGES*E8W-1:0] width_remainder_in;
  wire [DIV_STAGES*CHW-1:0] had_remainder_in;
  wire [DIV_STAGES*E8W-1:0] e8_in;
  wire [DIV_STAGES*CHW-1:0] core_total_in;
  wire [DIV_STAGES*FLAGS-1:0] flags_in;
  wire [DIV_STAGES*E8W-1:0] concentration_remainder_next;
  wire [DIV_STAGES*E8W-1:0] width_remainder_next;
  wire [DIV_STAGES*CHW-1:0] had_remainder_next;
  wire [HELD_QUOTIENT_W-1:0] concentration_quotient_next;
  wire [HELD_QUOTIENT_W-1:0] width_quotient_next;
  wire [HELD_QUOTIENT_W-1:0] had_quotient_next;
  wire [QW-1:0] concentration_quotient;
  wire [QW-1:0] width_quotient;
  wire [QW-1:0] had_quotient;

  reg [(DIV_STAGES-1)*E8W-1:0] concentration_remainder_reg;
  reg [(DIV_STAGES-1)*E8W-1:0] width_remainder_reg;
  reg [(DIV_STAGES-1)*CHW-1:0] had_remainder_reg;
  reg [(DIV_STAGES-1)*E8W-1:0] e8_divide_reg;
  reg [(DIV_STAGES-1)*CHW-1:0] core_total_divide_reg;
  reg [(DIV_STAGES-1)*FLAGS-1:0] flags_divide_reg;
  reg [HELD_QUOTIENT_W-1:0] concentration_quotient_reg;
  reg [HELD_QUOTIENT_W-1:0] width_quotient_reg;
  reg [HELD_QUOTIENT_W-1:0] had_quotient_reg;

  assign concentration_remainder_in = {
    concentration_remainder_reg, {(E8W - E3W) {1'b0}}, e3_s4_reg
  };
  assign width_remainder_in = {width_remainder_reg, width_part_s4_reg[WIDTH_PART_W-1:STEPS]};
  assign had_remainder_in = {had_remainder_reg, {(CHW - CW) {1'b0}}, had_core_s4_reg};
  assign e8_in = {e8_divide_reg, e8_s4_reg};
  assign core_total_in = {core_total_divide_reg, core_total_s4_reg};
  assign flags_in = {flags_divide_reg, flags_s4_reg};

  generate
    for (stage = 0; stage < DIV_STAGES; stage = stage + 1) begin : g_divide
      localparam HELD = STEPS * stage;
      localparam HELD_LSB = STEPS * stage * (stage - 1) / 2;
      wire [STEPS-1:0] width_dividend;
      wire [STEPS-1:0] concentration_bits;
      wire [STEPS-1:0] width_bits;
      wire [STEPS-1:0] had_bits;

      if (stage == 0) begin : g_width_low
        assign width_dividend = width_part_s4_reg[STEPS-1:0];
      end else begin : g_width_zero
        assign width_dividend = {STEPS{1'b0}};
      end

      bcp_shape_divide #(
          .REMAINDER_W(E8W)
      ) u_concentration (
          .s_remainder(concentration_remainder_in[stage*E8W+:E8W]),
          .s_divisor  (e8_in[stage*E8W+:E8W]),
          .s_dividend ({STEPS{1'b0}}),
          .m_remainder(concentration_remainder_next[stage*E8W+:E8W]),
          .m_quotient (concentration_bits)
      );

      bcp_shape_divide #(
          .REMAINDER_W(E8W)
      ) u_width (
          .s_remainder(width_remainder_in[stage*E8W+:E8W]),
          .s_divisor  (e8_in[stage*E8W+:E8W]),
          .s_dividend (width_dividend),
          .m_remainder(width_remainder_next[stage*E8W+:E8W]),
          .m_quotient (width_bits)
      );

      bcp_shape_divide #(
          .REMAINDER_W(CHW)
      ) u_had_fraction (
          .s_remainder(had_remainder_in[stage*CHW+:CHW]),
          .s_divisor  (core_total_in[stage*CHW+:CHW]),
          .s_dividend ({STEPS{1'b0}}),
          .m_remainder(had_remainder_next[stage*CHW+:CHW]),
          .m_quotient (had_bits)
      );

      if (stage == 0) begin : g_first
        assign concentration_quotient_next[STEPS-1:0] = concentration_bits;
        assign width_quotient_next[STEPS-1:0] = width_bits;
        assign had_quotient_next[STEPS-1:0] = had_bits;
      end else if (stage < DIV_STAGES - 1) begin : g_middle
        assign concentration_quotient_next[HELD_LSB+HELD+:HELD+STEPS] = {
          concentration_quotient_reg[HELD_LSB+:HELD], concentration_bits
        };
        assign width_quotient_next[HELD_LSB+HELD+:HELD+STEPS] = {
          width_quotient_reg[HELD_LSB+:HELD], width_bits
        };
        assign had_quotient_next[HELD_LSB+HELD+:HELD+STEPS] = {
          had_quotient_reg[HELD_LSB+:HELD], had_bits
        };
      end else begin : g_last
        assign concentration_quotient = {
          concentration_quotient_reg[HELD_LSB+:HELD], concentration_bits
        };
        assign width_quotient = {width_quotient_reg[HELD_LSB+:HELD], width_bits};
        assign had_quotient = {had_quotient_reg[HELD_LSB+:HELD], had_bits};
      end
    end
  endgenerate

  always @(posedge clk) begin
    concentration_remainder_reg <= concentration_remainder_next[(DIV_STAGES-1)*E8W-1:0];
    width_remainder_reg         <= width_remainder_next[(DIV_STAGES-1)*E8W-1:0];
    had_remainder_reg           <= had_remainder_next[(DIV_STAGES-1)*CHW-1:0];
    e8_divide_reg               <= e8_in[(DIV_STAGES-1)*E8W-1:0];
    core_total_divide_reg       <= core_total_in[(DIV_STAGES-1)*CHW-1:0];
    flags_divide_reg            <= flags_in[(DIV_STAGES-1)*FLAGS-1:0];
    concentration_quotient_reg  <= concentration_quotient_next;
    width_quotient_reg          <= width_quotient_next;
    had_quotient_reg            <= had_quotient_next;
  end

  // codes with the limits applied
  wire [FLAGS-1:0] flags_last;
  reg  [   QW-1:0] concentration_reg;
  reg  [   QW-1:0] width_reg;
  reg  [   QW-1:0] had_fraction_reg;
  reg              strip_sat_reg;
  reg              link_error_reg;

  assign flags_last = flags_in[(DIV_STAGES-1)*FLAGS+:FLAGS];

  always @(posedge clk) begin
    concentration_reg <= flags_last[CONCENTRATION_MAX] ? CODE_MAX : concentration_quotient;
    width_reg <= flags_last[WIDTH_ZERO] ? {QW{1'b0}}
        : flags_last[WIDTH_MAX] ? CODE_MAX : width_quotient;
    had_fraction_reg <= flags_last[HAD_FRACTION_ZERO] ? {QW{1'b0}}
        : flags_last[HAD_FRACTION_MAX] ? CODE_MAX : had_quotient;
    strip_sat_reg <= flags_last[STRIP_SAT];
    link_error_reg <= flags_last[LINK_ERROR];
  end

  assign m_concentration = concentration_reg;
  assign m_width         = width_reg;
  assign m_had_fraction  = had_fraction_reg;
  assign m_strip_sat     = strip_sat_reg;
  assign m_link_error    = link_error_reg;

  wire unused_bits = &{
    1'b0,
    peak_square[1],
    concentration_remainder_next[(DIV_STAGES-1)*E8W+:E8W],
    width_remainder_next[(DIV_STAGES-1)*E8W+:E8W],
    had_remainder_next[(DIV_STAGES-1)*CHW+:CHW]
  };

endmodule
