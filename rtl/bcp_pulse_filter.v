`include "bcp_pulse_defines.vh"

module bcp_pulse_filter (
    input wire clk,
    input wire rst_n,

    input wire                               s_word_valid,
    input wire [`BCP_PULSE_WORD_INDEX_W-1:0] s_word_index,
    input wire [     `BCP_PULSE_GROUP_W-1:0] s_word_data,
    input wire                               s_word_run_start,
    input wire                               s_word_prev_bad,

    input wire [`BCP_PULSE_LANES*`BCP_PULSE_COEFS_W-1:0] filter_coefs,
    input wire [                   `BCP_PULSE_LANES-1:0] s_choice,

    output wire m_peak_valid,
    output wire [`BCP_PULSE_WORD_INDEX_W-1:0] m_peak_index,
    output wire [`BCP_PULSE_LANES*`BCP_PULSE_HISTORY_SAMPLES*`BCP_PULSE_SAMPLE_W-1:0] m_peak_samples,
    output wire [`BCP_PULSE_LANES*3*`BCP_PULSE_FILTER_W-1:0] m_peak_filter,
    output wire [`BCP_PULSE_LANES-1:0] m_peak_choice
);

  localparam LANES = `BCP_PULSE_LANES;
  localparam SW = `BCP_PULSE_SAMPLE_W;
  localparam CW = `BCP_PULSE_COEF_W;
  localparam CSW = `BCP_PULSE_COEFS_W;
  localparam PW = `BCP_PULSE_PRODUCT_W;
  localparam FW = `BCP_PULSE_FILTER_W;
  localparam XW = `BCP_PULSE_HISTORY_SAMPLES * SW;
  localparam HW = `BCP_PULSE_HISTORY_W;
  localparam STAGES = `BCP_PULSE_RING_STAGES;
  localparam IW = `BCP_PULSE_WORD_INDEX_W;

  // entry layout: samples x(m - 6) to x(m - 1) from bit 0, then f(m - 4),
  // f(m - 3) and the choice bit on top
  localparam F_OLD_LSB = XW;
  localparam F_NEW_LSB = XW + FW;
  localparam CHOICE_BIT = XW + 2 * FW;

  // stages of the ring that the data path touches
  localparam HEAD = 0;
  localparam OUTPUT = 4;
  localparam CHOICE = 5;

  genvar lane;

  // group control, shared by the lanes
  reg          valid_s1_reg;
  reg          valid_s2_reg;
  reg          valid_s3_reg;
  reg          valid_s4_reg;
  reg          valid_s5_reg;
  reg [IW-1:0] index_s1_reg;
  reg [IW-1:0] index_s2_reg;
  reg [IW-1:0] index_s3_reg;
  reg [IW-1:0] index_s4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_s1_reg <= 1'b0;
      valid_s2_reg <= 1'b0;
      valid_s3_reg <= 1'b0;
      valid_s4_reg <= 1'b0;
      valid_s5_reg <= 1'b0;
      index_s1_reg <= {IW{1'b0}};
      index_s2_reg <= {IW{1'b0}};
      index_s3_reg <= {IW{1'b0}};
      index_s4_reg <= {IW{1'b0}};
    end else begin
      valid_s1_reg <= s_word_valid;
      valid_s2_reg <= valid_s1_reg;
      valid_s3_reg <= valid_s2_reg;
      valid_s4_reg <= valid_s3_reg;
      valid_s5_reg <= valid_s4_reg;
      index_s1_reg <= s_word_index;
      index_s2_reg <= index_s1_reg;
      index_s3_reg <= index_s2_reg;
      index_s4_reg <= index_s3_reg;
    end
  end

  // new samples wait beside the adders until the entry is rewritten
  reg [`BCP_PULSE_GROUP_W-1:0] sample_s1_reg;
  reg [`BCP_PULSE_GROUP_W-1:0] sample_s2_reg;
  reg [`BCP_PULSE_GROUP_W-1:0] sample_s3_reg;
  reg [`BCP_PULSE_GROUP_W-1:0] sample_s4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_s1_reg <= {`BCP_PULSE_GROUP_W{1'b0}};
      sample_s2_reg <= {`BCP_PULSE_GROUP_W{1'b0}};
      sample_s3_reg <= {`BCP_PULSE_GROUP_W{1'b0}};
      sample_s4_reg <= {`BCP_PULSE_GROUP_W{1'b0}};
    end else begin
      sample_s1_reg <= s_word_data;
      sample_s2_reg <= sample_s1_reg;
      sample_s3_reg <= sample_s2_reg;
      sample_s4_reg <= sample_s3_reg;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg  [STAGES*HW-1:0] ring_reg;
      reg  [STAGES*HW-1:0] ring_next;
      reg  [       HW-1:0] shifted;
      reg  [       HW-1:0] chosen;
      wire [       HW-1:0] out_entry;

      wire [       HW-1:0] head;
      reg  [       HW-1:0] cleared;
      wire [       SW-1:0] sample;
      wire [      CSW-1:0] coefs;

      assign head   = ring_reg[HEAD*HW+:HW];
      assign sample = s_word_data[lane*SW+:SW];
      assign coefs  = filter_coefs[lane*CSW+:CSW];

      // the first crossing of a run starts from empty history, and a bad
      // crossing found at the end of its slot is zeroed one pass later
      always @(*) begin
        cleared = head;
        if (s_word_valid && s_word_prev_bad) cleared[XW-SW+:SW] = {SW{1'b0}};
        if (s_word_valid && s_word_run_start) cleared = {HW{1'b0}};
      end

      // products: c0 x(m - 4), c1 x(m - 3), c2 x(m - 2), c3 x(m - 1), c4 x(m)
      wire signed [PW-1:0] product0_next;
      wire signed [PW-1:0] product1_next;
      wire signed [PW-1:0] product2_next;
      wire signed [PW-1:0] product3_next;
      wire signed [PW-1:0] product4_next;

      assign product0_next = $signed(
          coefs[0*CW+:CW]
      ) * $signed(
          {{(PW - SW) {1'b0}}, cleared[2*SW+:SW]}
      );
      assign product1_next = $signed(
          coefs[1*CW+:CW]
      ) * $signed(
          {{(PW - SW) {1'b0}}, cleared[3*SW+:SW]}
      );
      assign product2_next = $signed(
          coefs[2*CW+:CW]
      ) * $signed(
          {{(PW - SW) {1'b0}}, cleared[4*SW+:SW]}
      );
      assign product3_next = $signed(
          coefs[3*CW+:CW]
      ) * $signed(
          {{(PW - SW) {1'b0}}, cleared[5*SW+:SW]}
      );
      assign product4_next = $signed(coefs[4*CW+:CW]) * $signed({{(PW - SW) {1'b0}}, sample});

      reg signed  [PW-1:0] product0_reg;
      reg signed  [PW-1:0] product1_reg;
      reg signed  [PW-1:0] product2_reg;
      reg signed  [PW-1:0] product3_reg;
      reg signed  [PW-1:0] product4_reg;

      // adder levels: five products to three, three to two, two to one
      wire signed [  PW:0] pair01_next;
      wire signed [  PW:0] pair23_next;
      reg signed  [  PW:0] pair01_reg;
      reg signed  [  PW:0] pair23_reg;
      reg signed  [PW-1:0] single_s2_reg;
      wire signed [PW+1:0] quad_next;
      reg signed  [PW+1:0] quad_reg;
      reg signed  [PW-1:0] single_s3_reg;
      wire signed [FW-1:0] filter_next;
      reg signed  [FW-1:0] filter_reg;

      assign pair01_next = {product0_reg[PW-1], product0_reg} + {product1_reg[PW-1], product1_reg};
      assign pair23_next = {product2_reg[PW-1], product2_reg} + {product3_reg[PW-1], product3_reg};
      assign quad_next   = {pair01_reg[PW], pair01_reg} + {pair23_reg[PW], pair23_reg};
      assign filter_next = {quad_reg[PW+1], quad_reg} + {{3{single_s3_reg[PW-1]}}, single_s3_reg};

      always @(posedge clk) begin
        if (!rst_n) begin
          product0_reg  <= {PW{1'b0}};
          product1_reg  <= {PW{1'b0}};
          product2_reg  <= {PW{1'b0}};
          product3_reg  <= {PW{1'b0}};
          product4_reg  <= {PW{1'b0}};
          pair01_reg    <= {(PW + 1) {1'b0}};
          pair23_reg    <= {(PW + 1) {1'b0}};
          single_s2_reg <= {PW{1'b0}};
          quad_reg      <= {(PW + 2) {1'b0}};
          single_s3_reg <= {PW{1'b0}};
          filter_reg    <= {FW{1'b0}};
        end else begin
          product0_reg  <= product0_next;
          product1_reg  <= product1_next;
          product2_reg  <= product2_next;
          product3_reg  <= product3_next;
          product4_reg  <= product4_next;
          pair01_reg    <= pair01_next;
          pair23_reg    <= pair23_next;
          single_s2_reg <= product4_reg;
          quad_reg      <= quad_next;
          single_s3_reg <= single_s2_reg;
          filter_reg    <= filter_next;
        end
      end

      // the ring: the cleared entry leaves the head, the new sample and f(m - 2)
      // are shifted in as it leaves the output stage, and the peak finder's
      // choice bit is written one stage later
      assign out_entry = ring_reg[OUTPUT*HW+:HW];

      always @(*) begin
        shifted = {
          1'b0,
          filter_reg,
          out_entry[F_NEW_LSB+:FW],
          sample_s4_reg[lane*SW+:SW],
          out_entry[SW+:XW-SW]
        };
        chosen = ring_reg[CHOICE*HW+:HW];
        chosen[CHOICE_BIT] = s_choice[lane];

        ring_next = {ring_reg[(STAGES-1)*HW-1:0], ring_reg[(STAGES-1)*HW+:HW]};
        ring_next[(HEAD+1)*HW+:HW] = s_word_valid ? cleared : head;
        if (valid_s4_reg) ring_next[(OUTPUT+1)*HW+:HW] = shifted;
        if (valid_s5_reg) ring_next[(CHOICE+1)*HW+:HW] = chosen;
      end

      always @(posedge clk) begin
        if (!rst_n) ring_reg <= {(STAGES * HW) {1'b0}};
        else ring_reg <= ring_next;
      end

      assign m_peak_samples[lane*XW+:XW] = out_entry[XW-1:0];
      assign m_peak_filter[lane*3*FW+:3*FW] = {
        filter_reg, out_entry[F_NEW_LSB+:FW], out_entry[F_OLD_LSB+:FW]
      };
      assign m_peak_choice[lane] = out_entry[CHOICE_BIT];
    end
  endgenerate

  assign m_peak_valid = valid_s4_reg;
  assign m_peak_index = index_s4_reg;

endmodule
