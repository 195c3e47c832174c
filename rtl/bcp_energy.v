`include "bcp_defines.vh"

module bcp_energy (
    input wire clk,
    input wire rst_n,

    input wire                       s_image_valid,
    input wire [   `BCP_IMAGE_W-1:0] s_image_towers,
    input wire                       s_image_token,
    input wire [`BCP_COL_BINS_W-1:0] s_col_bin_shadow,

    output wire                        m_valid,
    output wire [`BCP_ENERGY_ET_W-1:0] m_et,
    output wire [`BCP_ENERGY_XY_W-1:0] m_ex,
    output wire [`BCP_ENERGY_XY_W-1:0] m_ey,
    output wire                        m_sat,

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
  localparam ROWS = `BCP_CORE_PHI;
  localparam COLS = `BCP_CORE_ETA;
  localparam ENV_ROWS = `BCP_ENV_PHI;
  localparam ENV_COLS = `BCP_ENV_ETA;
  localparam NUM_POS = `BCP_NUM_POS;
  localparam BINS = `BCP_NUM_ETA_BINS;
  localparam BW = `BCP_ETA_BIN_W;
  localparam CW = `BCP_NOISE_CUT_W;
  localparam CUT_PAIR_W = 2 * CW;
  localparam WW = `BCP_WEIGHT_W;
  localparam SW = `BCP_ROW_SUM_W;
  localparam ETW = `BCP_ENERGY_ET_W;
  localparam XYW = `BCP_ENERGY_XY_W;
  localparam FRAC = 10;
  localparam PRODUCT_W = SW + 1 + WW;
  localparam ACC_W = XYW + FRAC;
  localparam PAIR_W = SW + 1;
  localparam DW = `BCP_REG_DATA_W;
  localparam [2:0] LAST_COL = 3'd7;

  // register map, word addresses
  localparam [15:0] REGION_BASE = 16'h3800;
  localparam [11:0] COS_BLOCK = 12'h004;
  localparam [11:0] SIN_BLOCK = 12'h005;
  localparam HAD_FIELD_LSB = 16;

  genvar row;
  genvar pos;

  // register access

  reg  [BINS*CUT_PAIR_W-1:0] cut_shadow_reg;
  reg  [BINS*CUT_PAIR_W-1:0] cut_shadow_next;
  reg  [        ROWS*WW-1:0] cos_shadow_reg;
  reg  [        ROWS*WW-1:0] cos_shadow_next;
  reg  [        ROWS*WW-1:0] sin_shadow_reg;
  reg  [        ROWS*WW-1:0] sin_shadow_next;
  reg                        ack_reg;
  reg                        ack_next;
  reg                        err_reg;
  reg                        err_next;
  reg  [             DW-1:0] rdata_reg;
  reg  [             DW-1:0] rdata_next;

  wire                       reg_request;
  wire [               15:0] offset;
  wire                       cut_addr;
  wire                       cos_addr;
  wire                       sin_addr;
  wire [             BW-1:0] cut_bin;
  wire [                3:0] weight_row;
  wire [     CUT_PAIR_W-1:0] cut_read;

  assign reg_request = s_reg_sel && (s_reg_write || s_reg_read);
  assign offset = s_reg_addr - REGION_BASE;
  assign cut_addr = (offset < BINS);
  assign cos_addr = (offset[15:4] == COS_BLOCK);
  assign sin_addr = (offset[15:4] == SIN_BLOCK);
  assign cut_bin = offset[BW-1:0];
  assign weight_row = offset[3:0];

  // padded to the full bin index range so no read falls off the end
  wire [(1<<BW)*CUT_PAIR_W-1:0] cut_shadow_wide;

  assign cut_shadow_wide = {{((1 << BW) - BINS) * CUT_PAIR_W{1'b0}}, cut_shadow_reg};
  assign cut_read = cut_shadow_wide[cut_bin*CUT_PAIR_W+:CUT_PAIR_W];

  always @(*) begin
    ack_next        = reg_request;
    err_next        = 1'b0;
    rdata_next      = {DW{1'b0}};
    cut_shadow_next = cut_shadow_reg;
    cos_shadow_next = cos_shadow_reg;
    sin_shadow_next = sin_shadow_reg;

    if (reg_request) begin
      if (cut_addr) begin
        if (s_reg_write) begin
          cut_shadow_next[cut_bin*CUT_PAIR_W+:CUT_PAIR_W] = {
            s_reg_wdata[HAD_FIELD_LSB+:CW], s_reg_wdata[CW-1:0]
          };
        end else begin
          rdata_next[CW-1:0]            = cut_read[CW-1:0];
          rdata_next[HAD_FIELD_LSB+:CW] = cut_read[CW+:CW];
        end
      end else if (cos_addr) begin
        if (s_reg_write) begin
          cos_shadow_next[weight_row*WW+:WW] = s_reg_wdata[WW-1:0];
        end else begin
          rdata_next[WW-1:0] = cos_shadow_reg[weight_row*WW+:WW];
        end
      end else if (sin_addr) begin
        if (s_reg_write) begin
          sin_shadow_next[weight_row*WW+:WW] = s_reg_wdata[WW-1:0];
        end else begin
          rdata_next[WW-1:0] = sin_shadow_reg[weight_row*WW+:WW];
        end
      end else begin
        err_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg        <= 1'b0;
      err_reg        <= 1'b0;
      rdata_reg      <= {DW{1'b0}};
      cut_shadow_reg <= {BINS * CUT_PAIR_W{1'b0}};
      cos_shadow_reg <= {ROWS * WW{1'b0}};
      sin_shadow_reg <= {ROWS * WW{1'b0}};
    end else begin
      ack_reg        <= ack_next;
      err_reg        <= err_next;
      rdata_reg      <= rdata_next;
      cut_shadow_reg <= cut_shadow_next;
      cos_shadow_reg <= cos_shadow_next;
      sin_shadow_reg <= sin_shadow_next;
    end
  end

  assign m_reg_ack   = ack_reg;
  assign m_reg_err   = err_reg;
  assign m_reg_rdata = rdata_reg;

  // column read
  // the read rests on column 0, so the image cycle itself reads column 0

  reg     [        2:0] read_col_reg;
  reg     [   COLS-1:0] read_sel;
  wire                  read_active;
  reg     [ROWS*TW-1:0] col_em_next;
  reg     [ROWS*TW-1:0] col_had_next;
  reg                   col_sat_next;
  integer               sel_col;
  integer               col;
  integer               y;

  assign read_active = s_image_valid || (read_col_reg != 3'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      read_col_reg <= 3'd0;
    end else if (read_active) begin
      read_col_reg <= read_col_reg + 3'd1;
    end
  end

  always @(*) begin
    for (sel_col = 0; sel_col < COLS; sel_col = sel_col + 1) begin
      read_sel[sel_col] = ({29'd0, read_col_reg} == sel_col);
    end
  end

  always @(*) begin
    col_em_next  = {ROWS * TW{1'b0}};
    col_had_next = {ROWS * TW{1'b0}};
    for (col = 0; col < COLS; col = col + 1) begin
      for (y = 0; y < ROWS; y = y + 1) begin
        col_em_next[y*TW+:TW] = col_em_next[y*TW+:TW]
            | ({TW{read_sel[col]}} & s_image_towers[((y+1)*ENV_COLS+col+1)*TW+:TW]);
        col_had_next[y*TW+:TW] = col_had_next[y*TW+:TW]
            | ({TW{read_sel[col]}} & s_image_towers[((ENV_ROWS+y+1)*ENV_COLS+col+1)*TW+:TW]);
      end
    end
    col_sat_next = 1'b0;
    for (y = 0; y < ROWS; y = y + 1) begin
      col_sat_next = col_sat_next || (col_em_next[y*TW+:TW] == `BCP_TOWER_SAT)
          || (col_had_next[y*TW+:TW] == `BCP_TOWER_SAT);
    end
  end

  // the energy sums never read the environment outside the core
  generate
    for (pos = 0; pos < NUM_POS; pos = pos + 1) begin : g_position
      if ((pos % (ENV_ROWS * ENV_COLS)) / ENV_COLS == 0
          || (pos % (ENV_ROWS * ENV_COLS)) / ENV_COLS > ROWS
          || pos % ENV_COLS == 0 || pos % ENV_COLS > COLS) begin : g_environment
        wire unused_tower = &{1'b0, s_image_towers[pos*TW+:TW]};
      end
    end
  endgenerate

  // column register and its tags
  reg [ROWS*TW-1:0] col_em_reg;
  reg [ROWS*TW-1:0] col_had_reg;
  reg               col_sat_reg;
  reg               col_valid_reg;
  reg               col_first_reg;
  reg               col_last_reg;
  reg               col_token_reg;
  reg               sweep_token_reg;

  always @(posedge clk) begin
    col_em_reg  <= col_em_next;
    col_had_reg <= col_had_next;
    col_sat_reg <= col_sat_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      col_valid_reg   <= 1'b0;
      col_first_reg   <= 1'b0;
      col_last_reg    <= 1'b0;
      col_token_reg   <= 1'b0;
      sweep_token_reg <= 1'b0;
    end else begin
      col_valid_reg <= read_active;
      col_first_reg <= (read_col_reg == 3'd0);
      col_last_reg  <= (read_col_reg == LAST_COL);
      col_token_reg <= s_image_valid ? s_image_token : sweep_token_reg;
      if (s_image_valid) begin
        sweep_token_reg <= s_image_token;
      end
    end
  end

  // active noise cuts, one em and hadronic pair per column
  // the copy resolves the shadow bins, and position 0 always holds the
  // column in the gate stage. the pairs rotate by one per column, so eight
  // columns bring them back for the next crossing.

  reg     [COLS*CUT_PAIR_W-1:0] cut_column;
  reg     [COLS*CUT_PAIR_W-1:0] cut_active_reg;
  wire                          cut_load;
  integer                       cut_col;
  integer                       bin;

  assign cut_load = s_image_valid && s_image_token;

  always @(*) begin
    cut_column = {COLS * CUT_PAIR_W{1'b0}};
    for (cut_col = 0; cut_col < COLS; cut_col = cut_col + 1) begin
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        if ({27'd0, s_col_bin_shadow[cut_col*BW+:BW]} == bin) begin
          cut_column[cut_col*CUT_PAIR_W+:CUT_PAIR_W] = cut_shadow_reg[bin*CUT_PAIR_W+:CUT_PAIR_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_active_reg <= {COLS * CUT_PAIR_W{1'b0}};
    end else if (cut_load) begin
      cut_active_reg <= cut_column;
    end else if (col_valid_reg) begin
      cut_active_reg <= {
        cut_active_reg[CUT_PAIR_W-1:0], cut_active_reg[COLS*CUT_PAIR_W-1:CUT_PAIR_W]
      };
    end
  end

  // gate and row sums
  wire [     CW-1:0] em_cut;
  wire [     CW-1:0] had_cut;
  wire [ROWS*SW-1:0] row_sum_next;
  wire               sweep_sat_next;
  reg  [ROWS*SW-1:0] row_sum_reg;
  reg                sweep_sat_reg;

  assign em_cut  = cut_active_reg[CW-1:0];
  assign had_cut = cut_active_reg[CW+:CW];

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [TW-1:0] em = col_em_reg[row*TW+:TW];
      wire [TW-1:0] had = col_had_reg[row*TW+:TW];
      wire [TW-1:0] em_counted = (em >= em_cut) ? em : {TW{1'b0}};
      wire [TW-1:0] had_counted = (had >= had_cut) ? had : {TW{1'b0}};
      wire [SW-1:0] previous = col_first_reg ? {SW{1'b0}} : row_sum_reg[row*SW+:SW];

      assign row_sum_next[row*SW+:SW] = previous + {{(SW - TW) {1'b0}}, em_counted}
          + {{(SW - TW) {1'b0}}, had_counted};
    end
  endgenerate

  assign sweep_sat_next = col_sat_reg || (!col_first_reg && sweep_sat_reg);

  always @(posedge clk) begin
    if (col_valid_reg) begin
      row_sum_reg   <= row_sum_next;
      sweep_sat_reg <= sweep_sat_next;
    end
  end

  // row sums held for the multipliers
  // the sums of a crossing are final with its last column and are multiplied
  // while the next image is swept, so they move to a second bank. the bank
  // shifts by two rows per multiply cycle.

  wire               hold_load;
  wire               weight_load;
  reg  [ROWS*SW-1:0] hold_reg;
  reg                hold_sat_reg;
  reg  [        2:0] mult_count_reg;
  reg                mult_active_reg;

  assign hold_load   = col_valid_reg && col_last_reg;
  assign weight_load = hold_load && col_token_reg;

  always @(posedge clk) begin
    if (hold_load) begin
      hold_reg     <= row_sum_next;
      hold_sat_reg <= sweep_sat_next;
    end else if (mult_active_reg) begin
      hold_reg <= {{2 * SW{1'b0}}, hold_reg[ROWS*SW-1:2*SW]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mult_active_reg <= 1'b0;
      mult_count_reg  <= 3'd0;
    end else if (hold_load) begin
      mult_active_reg <= 1'b1;
      mult_count_reg  <= 3'd0;
    end else if (mult_active_reg) begin
      mult_active_reg <= (mult_count_reg != 3'd7);
      mult_count_reg  <= mult_count_reg + 3'd1;
    end
  end

  // active weights
  // copied when the token crossing's row sums enter the bank. positions 0
  // and 1 always hold the weights of the two rows at the bank's head, and
  // eight shifts by two bring the table back for the next crossing.

  reg [ROWS*WW-1:0] cos_active_reg;
  reg [ROWS*WW-1:0] sin_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cos_active_reg <= {ROWS * WW{1'b0}};
      sin_active_reg <= {ROWS * WW{1'b0}};
    end else if (weight_load) begin
      cos_active_reg <= cos_shadow_reg;
      sin_active_reg <= sin_shadow_reg;
    end else if (mult_active_reg) begin
      cos_active_reg <= {cos_active_reg[2*WW-1:0], cos_active_reg[ROWS*WW-1:2*WW]};
      sin_active_reg <= {sin_active_reg[2*WW-1:0], sin_active_reg[ROWS*WW-1:2*WW]};
    end
  end

  // multiply, four products per cycle
  // both operands must be signed for a signed product, so the unsigned row
  // sums are zero-extended into signed operands
  wire signed [         SW:0] row_even;
  wire signed [         SW:0] row_odd;
  wire signed [       WW-1:0] cos_even;
  wire signed [       WW-1:0] cos_odd;
  wire signed [       WW-1:0] sin_even;
  wire signed [       WW-1:0] sin_odd;
  wire signed [PRODUCT_W-1:0] cos_even_product;
  wire signed [PRODUCT_W-1:0] cos_odd_product;
  wire signed [PRODUCT_W-1:0] sin_even_product;
  wire signed [PRODUCT_W-1:0] sin_odd_product;

  assign row_even = {1'b0, hold_reg[SW-1:0]};
  assign row_odd = {1'b0, hold_reg[SW+:SW]};
  assign cos_even = cos_active_reg[WW-1:0];
  assign cos_odd = cos_active_reg[WW+:WW];
  assign sin_even = sin_active_reg[WW-1:0];
  assign sin_odd = sin_active_reg[WW+:WW];

  assign cos_even_product = row_even * cos_even;
  assign cos_odd_product = row_odd * cos_odd;
  assign sin_even_product = row_even * sin_even;
  assign sin_odd_product = row_odd * sin_odd;

  reg [PRODUCT_W-1:0] cos_even_product_reg;
  reg [PRODUCT_W-1:0] cos_odd_product_reg;
  reg [PRODUCT_W-1:0] sin_even_product_reg;
  reg [PRODUCT_W-1:0] sin_odd_product_reg;
  reg [   PAIR_W-1:0] row_pair_reg;
  reg                 product_sat_reg;
  reg                 product_valid_reg;
  reg                 product_first_reg;
  reg                 product_last_reg;

  always @(posedge clk) begin
    cos_even_product_reg <= cos_even_product;
    cos_odd_product_reg  <= cos_odd_product;
    sin_even_product_reg <= sin_even_product;
    sin_odd_product_reg  <= sin_odd_product;
    row_pair_reg         <= {1'b0, hold_reg[SW-1:0]} + {1'b0, hold_reg[SW+:SW]};
    product_sat_reg      <= hold_sat_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 1'b0;
      product_first_reg <= 1'b0;
      product_last_reg  <= 1'b0;
    end else begin
      product_valid_reg <= mult_active_reg;
      product_first_reg <= (mult_count_reg == 3'd0);
      product_last_reg  <= (mult_count_reg == 3'd7);
    end
  end

  // accumulate, one sum per multiplier and the ET sum
  reg  [ACC_W-1:0] cos_even_acc_reg;
  reg  [ACC_W-1:0] cos_odd_acc_reg;
  reg  [ACC_W-1:0] sin_even_acc_reg;
  reg  [ACC_W-1:0] sin_odd_acc_reg;
  reg  [  ETW-1:0] et_acc_reg;
  reg              sums_sat_reg;
  reg              sums_valid_reg;
  wire [ACC_W-1:0] acc_clear;

  assign acc_clear = {ACC_W{!product_first_reg}};

  always @(posedge clk) begin
    if (product_valid_reg) begin
      cos_even_acc_reg <= (cos_even_acc_reg & acc_clear)
          + {{(ACC_W - PRODUCT_W) {cos_even_product_reg[PRODUCT_W-1]}}, cos_even_product_reg};
      cos_odd_acc_reg <= (cos_odd_acc_reg & acc_clear)
          + {{(ACC_W - PRODUCT_W) {cos_odd_product_reg[PRODUCT_W-1]}}, cos_odd_product_reg};
      sin_even_acc_reg <= (sin_even_acc_reg & acc_clear)
          + {{(ACC_W - PRODUCT_W) {sin_even_product_reg[PRODUCT_W-1]}}, sin_even_product_reg};
      sin_odd_acc_reg <= (sin_odd_acc_reg & acc_clear)
          + {{(ACC_W - PRODUCT_W) {sin_odd_product_reg[PRODUCT_W-1]}}, sin_odd_product_reg};
      et_acc_reg <= (et_acc_reg & acc_clear[ETW-1:0]) + {{(ETW - PAIR_W) {1'b0}}, row_pair_reg};
    end
    sums_sat_reg <= product_sat_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sums_valid_reg <= 1'b0;
    end else begin
      sums_valid_reg <= product_valid_reg && product_last_reg;
    end
  end

  // final sums
  // Ex and Ey are the exact sums shifted right arithmetically by ten bits
  wire [ACC_W-1:0] ex_sum;
  wire [ACC_W-1:0] ey_sum;
  reg              out_valid_reg;
  reg  [  ETW-1:0] out_et_reg;
  reg  [  XYW-1:0] out_ex_reg;
  reg  [  XYW-1:0] out_ey_reg;
  reg              out_sat_reg;

  assign ex_sum = cos_even_acc_reg + cos_odd_acc_reg;
  assign ey_sum = sin_even_acc_reg + sin_odd_acc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_et_reg    <= {ETW{1'b0}};
      out_ex_reg    <= {XYW{1'b0}};
      out_ey_reg    <= {XYW{1'b0}};
      out_sat_reg   <= 1'b0;
    end else begin
      out_valid_reg <= sums_valid_reg;
      if (sums_valid_reg) begin
        out_et_reg  <= et_acc_reg;
        out_ex_reg  <= ex_sum[ACC_W-1:FRAC];
        out_ey_reg  <= ey_sum[ACC_W-1:FRAC];
        out_sat_reg <= sums_sat_reg;
      end
    end
  end

  // output delay
  // the sums wait for the sorted objects, which the shape codes hold back
  localparam DELAY = `BCP_SHAPE_SCHEDULE_SHIFT;
  localparam SUMS_W = ETW + 2 * XYW + 1;
  genvar stage;

  reg [DELAY-1:0] delay_valid_reg;
  reg [DELAY*SUMS_W-1:0] delay_sums_reg;
  wire [DELAY:0] delay_valid_chain = {delay_valid_reg, out_valid_reg};
  wire [(DELAY+1)*SUMS_W-1:0] delay_sums_chain = {
    delay_sums_reg, out_sat_reg, out_ey_reg, out_ex_reg, out_et_reg
  };

  generate
    for (stage = 0; stage < DELAY; stage = stage + 1) begin : g_delay
      always @(posedge clk) begin
        if (!rst_n) begin
          delay_valid_reg[stage] <= 1'b0;
          delay_sums_reg[stage*SUMS_W+:SUMS_W] <= {SUMS_W{1'b0}};
        end else begin
          delay_valid_reg[stage] <= delay_valid_chain[stage];
          if (delay_valid_chain[stage]) begin
            delay_sums_reg[stage*SUMS_W+:SUMS_W] <= delay_sums_chain[stage*SUMS_W+:SUMS_W];
          end
        end
      end
    end
  endgenerate

  assign m_valid = delay_valid_chain[DELAY];
  assign {m_sat, m_ey, m_ex, m_et} = delay_sums_chain[DELAY*SUMS_W+:SUMS_W];

  wire unused_bits = &{1'b0, ex_sum[FRAC-1:0], ey_sum[FRAC-1:0], s_reg_wdata[DW-1:HAD_FIELD_LSB+CW],
      s_reg_wdata[HAD_FIELD_LSB-1:WW]};

endmodule
