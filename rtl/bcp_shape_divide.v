`include "bcp_defines.vh"

module bcp_shape_divide #(
    parameter REMAINDER_W = 12
) (
    input  wire [               REMAINDER_W-1:0] s_remainder,
    input  wire [               REMAINDER_W-1:0] s_divisor,
    input  wire [`BCP_SHAPE_STEPS_PER_STAGE-1:0] s_dividend,
    output wire [               REMAINDER_W-1:0] m_remainder,
    output wire [`BCP_SHAPE_STEPS_PER_STAGE-1:0] m_quotient
);

  localparam STEPS = `BCP_SHAPE_STEPS_PER_STAGE;
  localparam RW = REMAINDER_W;

  genvar step;

  // one restoring step after another, the first taking the upper dividend bit
  // every step relies on a partial remainder below the divisor
  wire [(STEPS+1)*RW-1:0] remainder;

  assign remainder[RW-1:0] = s_remainder;

  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      wire [RW:0] shifted;
      wire [RW+1:0] trial;
      wire fits;

      assign shifted = {remainder[step*RW+:RW], s_dividend[STEPS-1-step]};
      assign trial = {1'b0, shifted} - {2'b00, s_divisor};
      assign fits = ~trial[RW+1];
      assign m_quotient[STEPS-1-step] = fits;
      assign remainder[(step+1)*RW+:RW] = fits ? trial[RW-1:0] : shifted[RW-1:0];

      wire unused_trial = &{1'b0, trial[RW]};
    end
  endgenerate

  assign m_remainder = remainder[STEPS*RW+:RW];

endmodule
