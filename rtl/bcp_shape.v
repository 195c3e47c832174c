`include "bcp_defines.vh"

module bcp_shape (
    input wire clk,
    input wire rst_n,

    input wire                            s_image_valid,
    input wire [  `BCP_STRIP_IMAGE_W-1:0] s_strips,
    input wire [  `BCP_NUM_STRIP_POS-1:0] s_strip_link_error,
    input wire [`BCP_NUM_STRIP_LINKS-1:0] s_zeroed,
    input wire [        `BCP_IMAGE_W-1:0] s_towers,

    output wire                            m_valid,
    output wire [          `BCP_COL_W-1:0] m_col,
    output wire [  `BCP_SHAPE_CODES_W-1:0] m_concentration,
    output wire [  `BCP_SHAPE_CODES_W-1:0] m_width,
    output wire [  `BCP_SHAPE_CODES_W-1:0] m_had_fraction,
    output wire [    `BCP_WIN_PER_COL-1:0] m_strip_sat,
    output wire [    `BCP_WIN_PER_COL-1:0] m_link_error,
    output wire [`BCP_NUM_STRIP_LINKS-1:0] m_zeroed
);

  localparam TW = `BCP_TOWER_W;
  localparam GW = `BCP_GROUP_BITS;
  localparam QW = `BCP_SHAPE_CODE_W;
  localparam XW = `BCP_COL_W;
  localparam COLS = `BCP_NUM_COLS;
  localparam WINS = `BCP_WIN_PER_COL;
  localparam ROWS = `BCP_STRIP_POS_PHI;
  localparam STRIP_COLS = `BCP_STRIP_POS_ETA;
  localparam ENV_ROWS = `BCP_ENV_PHI;
  localparam ENV_COLS = `BCP_ENV_ETA;
  localparam NUM_POS = `BCP_NUM_POS;
  localparam DEPTH = `BCP_SHAPE_DEPTH;
  localparam ZW = `BCP_NUM_STRIP_LINKS;

  genvar p;
  genvar pos;
  integer            sel_col;
  integer            col;
  integer            row;

  // column read select
  // the image cycle selects column 0 straight from the pulse, so an early
  // image restarts the sweep on its own column 0
  reg     [COLS-1:1] read_sel_reg;
  wire    [COLS-1:0] read_sel;
  wire               read_active;
  reg     [  XW-1:0] read_col;

  assign read_sel = {read_sel_reg & {(COLS - 1) {~s_image_valid}}, s_image_valid};
  assign read_active = |read_sel;

  always @(*) begin
    read_col = {XW{1'b0}};
    for (sel_col = 1; sel_col < COLS; sel_col = sel_col + 1) begin
      read_col = read_col | ({XW{read_sel[sel_col]}} & sel_col[XW-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_sel_reg <= {(COLS - 1) {1'b0}};
    end else if (s_image_valid) begin
      read_sel_reg <= {{(COLS - 2) {1'b0}}, 1'b1};
    end else begin
      read_sel_reg <= {read_sel_reg[COLS-2:1], 1'b0};
    end
  end

  // column mux, core columns c and c + 1
  reg [ROWS*GW-1:0] strip_left_next;
  reg [ROWS*GW-1:0] strip_right_next;
  reg [ROWS*TW-1:0] em_left_next;
  reg [ROWS*TW-1:0] em_right_next;
  reg [ROWS*TW-1:0] had_left_next;
  reg [ROWS*TW-1:0] had_right_next;
  reg [   ROWS-1:0] error_left_next;
  reg [   ROWS-1:0] error_right_next;

  always @(*) begin
    strip_left_next  = {ROWS * GW{1'b0}};
    strip_right_next = {ROWS * GW{1'b0}};
    em_left_next     = {ROWS * TW{1'b0}};
    em_right_next    = {ROWS * TW{1'b0}};
    had_left_next    = {ROWS * TW{1'b0}};
    had_right_next   = {ROWS * TW{1'b0}};
    error_left_next  = {ROWS{1'b0}};
    error_right_next = {ROWS{1'b0}};
    for (col = 0; col < COLS; col = col + 1) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        strip_left_next[row*GW+:GW] = strip_left_next[row*GW+:GW]
            | ({GW{read_sel[col]}} & s_strips[(row*STRIP_COLS+col)*GW+:GW]);
        strip_right_next[row*GW+:GW] = strip_right_next[row*GW+:GW]
            | ({GW{read_sel[col]}} & s_strips[(row*STRIP_COLS+col+1)*GW+:GW]);
        em_left_next[row*TW+:TW] = em_left_next[row*TW+:TW]
            | ({TW{read_sel[col]}} & s_towers[((row+1)*ENV_COLS+col+1)*TW+:TW]);
        em_right_next[row*TW+:TW] = em_right_next[row*TW+:TW]
            | ({TW{read_sel[col]}} & s_towers[((row+1)*ENV_COLS+col+2)*TW+:TW]);
        had_left_next[row*TW+:TW] = had_left_next[row*TW+:TW]
            | ({TW{read_sel[col]}} & s_towers[((ENV_ROWS+row+1)*ENV_COLS+col+1)*TW+:TW]);
        had_right_next[row*TW+:TW] = had_right_next[row*TW+:TW]
            | ({TW{read_sel[col]}} & s_towers[((ENV_ROWS+row+1)*ENV_COLS+col+2)*TW+:TW]);
        error_left_next[row] = error_left_next[row]
            | (read_sel[col] & s_strip_link_error[row*STRIP_COLS+col]);
        error_right_next[row] = error_right_next[row]
            | (read_sel[col] & s_strip_link_error[row*STRIP_COLS+col+1]);
      end
    end
  end

  // only the core towers reach the shape sums
  generate
    for (pos = 0; pos < NUM_POS; pos = pos + 1) begin : g_position
      if ((pos % (ENV_ROWS * ENV_COLS)) / ENV_COLS == 0
          || (pos % (ENV_ROWS * ENV_COLS)) / ENV_COLS > ROWS
          || pos % ENV_COLS == 0 || pos % ENV_COLS > STRIP_COLS) begin : g_environment
        wire unused_tower = &{1'b0, s_towers[pos*TW+:TW]};
      end
    end
  endgenerate

  // column register
  reg [ROWS*GW-1:0] strip_left_reg;
  reg [ROWS*GW-1:0] strip_right_reg;
  reg [ROWS*TW-1:0] em_left_reg;
  reg [ROWS*TW-1:0] em_right_reg;
  reg [ROWS*TW-1:0] had_left_reg;
  reg [ROWS*TW-1:0] had_right_reg;
  reg [   ROWS-1:0] error_left_reg;
  reg [   ROWS-1:0] error_right_reg;

  always @(posedge clk) begin
    strip_left_reg  <= strip_left_next;
    strip_right_reg <= strip_right_next;
    em_left_reg     <= em_left_next;
    em_right_reg    <= em_right_next;
    had_left_reg    <= had_left_next;
    had_right_reg   <= had_right_next;
    error_left_reg  <= error_left_next;
    error_right_reg <= error_right_next;
  end

  // column tags, one per pipeline register
  reg [   DEPTH-1:0] valid_pipe_reg;
  reg [DEPTH*XW-1:0] col_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {DEPTH{1'b0}};
      col_pipe_reg   <= {DEPTH * XW{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[DEPTH-2:0], read_active};
      col_pipe_reg   <= {col_pipe_reg[(DEPTH-1)*XW-1:0], read_col};
    end
  end

  // zeroed strip links of the crossing, moved to the outputs with column 0
  reg  [ZW-1:0] zeroed_image_reg;
  reg  [ZW-1:0] zeroed_out_reg;
  wire          first_col_out;

  assign first_col_out = valid_pipe_reg[DEPTH-2] && (col_pipe_reg[(DEPTH-2)*XW+:XW] == {XW{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      zeroed_image_reg <= {ZW{1'b0}};
      zeroed_out_reg   <= {ZW{1'b0}};
    end else begin
      if (s_image_valid) begin
        zeroed_image_reg <= s_zeroed;
      end
      if (first_col_out) begin
        zeroed_out_reg <= zeroed_image_reg;
      end
    end
  end

  // windows
  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_window
      bcp_shape_window u_window (
          .clk(clk),
          .s_strips({
            strip_right_reg[(p+1)*GW+:GW],
            strip_right_reg[p*GW+:GW],
            strip_left_reg[(p+1)*GW+:GW],
            strip_left_reg[p*GW+:GW]
          }),
          .s_em({
            em_right_reg[(p+1)*TW+:TW],
            em_right_reg[p*TW+:TW],
            em_left_reg[(p+1)*TW+:TW],
            em_left_reg[p*TW+:TW]
          }),
          .s_had({
            had_right_reg[(p+1)*TW+:TW],
            had_right_reg[p*TW+:TW],
            had_left_reg[(p+1)*TW+:TW],
            had_left_reg[p*TW+:TW]
          }),
          .s_link_error({
            error_right_reg[p+1], error_right_reg[p], error_left_reg[p+1], error_left_reg[p]
          }),
          .m_concentration(m_concentration[p*QW+:QW]),
          .m_width(m_width[p*QW+:QW]),
          .m_had_fraction(m_had_fraction[p*QW+:QW]),
          .m_strip_sat(m_strip_sat[p]),
          .m_link_error(m_link_error[p])
      );
    end
  endgenerate

  assign m_valid  = valid_pipe_reg[DEPTH-1];
  assign m_col    = col_pipe_reg[(DEPTH-1)*XW+:XW];
  assign m_zeroed = zeroed_out_reg;

endmodule
