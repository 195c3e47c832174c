`include "bcp_defines.vh"

module bcp_sum_engine (
    input wire clk,
    input wire rst_n,

    input wire                      s_image_valid,
    input wire [  `BCP_IMAGE_W-1:0] s_image_towers,
    input wire [  `BCP_IMAGE_W-1:0] s_image_raw,
    input wire [  `BCP_NUM_POS-1:0] s_image_link_err,
    input wire [  `BCP_BUNCH_W-1:0] s_image_bunch,
    input wire [    `BCP_SEQ_W-1:0] s_image_seq,
    input wire                      s_image_token,
    input wire [`BCP_NUM_LINKS-1:0] s_image_zeroed,

    output wire                                   m_valid,
    output wire [                 `BCP_COL_W-1:0] m_col,
    output wire [            `BCP_EM_PAIRS_W-1:0] m_em_pairs,
    output wire [           `BCP_HAD_CORES_W-1:0] m_had_core,
    output wire [               `BCP_RINGS_W-1:0] m_em_ring,
    output wire [               `BCP_RINGS_W-1:0] m_had_ring,
    output wire [             `BCP_ROI_COL_W-1:0] m_roi_prev,
    output wire [             `BCP_ROI_COL_W-1:0] m_roi_cur,
    output wire [             `BCP_ROI_COL_W-1:0] m_roi_next,
    output wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] m_roi_core,
    output wire [           `BCP_WIN_PER_COL-1:0] m_sat,
    output wire [           `BCP_WIN_PER_COL-1:0] m_link_err,
    output wire [               `BCP_BUNCH_W-1:0] m_bunch,
    output wire [                 `BCP_SEQ_W-1:0] m_seq,
    output wire                                   m_token,
    output wire [             `BCP_NUM_LINKS-1:0] m_zeroed
);

  localparam TW = `BCP_TOWER_W;
  localparam ROWS = `BCP_ENV_PHI;
  localparam COLS = `BCP_ENV_ETA;
  localparam WINS = `BCP_WIN_PER_COL;
  localparam PAIR_ROWS = ROWS - 1;
  localparam CW = TW + 1;
  localparam PW = `BCP_PAIR_W;
  localparam SW = 12;
  localparam QW = 13;
  localparam RW = `BCP_RING_W;
  localparam HCW = `BCP_CORE2_W;
  localparam ROIW = `BCP_ROI_W;
  localparam XW = 4;
  localparam LAST_COL = COLS - 1;
  localparam FIRST_OUT_COL = 3;
  localparam META_W = `BCP_BUNCH_W + `BCP_SEQ_W + 1 + `BCP_NUM_LINKS;

  genvar y;

  // column read select
  // column 0 has a fixed path of its own, so the swept read covers columns 1
  // to 10 in ten cycles and finishes while the image is still held
  reg  [LAST_COL:1] read_sel_reg;
  reg  [LAST_COL:1] read_sel_next;
  reg  [    XW-1:0] read_col_reg;
  reg  [    XW-1:0] read_col_next;
  wire              read_active;

  assign read_active = s_image_valid | ~read_sel_reg[1];

  always @(*) begin
    if (s_image_valid) begin
      read_sel_next = {{(LAST_COL - 2) {1'b0}}, 2'b10};
      read_col_next = 4'd2;
    end else if (read_sel_reg[1] || read_sel_reg[LAST_COL]) begin
      read_sel_next = {{(LAST_COL - 1) {1'b0}}, 1'b1};
      read_col_next = 4'd1;
    end else begin
      read_sel_next = {read_sel_reg[LAST_COL-1:1], 1'b0};
      read_col_next = read_col_reg + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_sel_reg <= {{(LAST_COL - 1) {1'b0}}, 1'b1};
      read_col_reg <= 4'd1;
    end else begin
      read_sel_reg <= read_sel_next;
      read_col_reg <= read_col_next;
    end
  end

  // column mux
  reg [ROWS*TW-1:0] col_em_next;
  reg [ROWS*TW-1:0] col_had_next;
  reg [ROWS*TW-1:0] raw_em_next;
  reg [ROWS*TW-1:0] raw_had_next;
  reg [ROWS-1:0]    col_err_em_next;
  reg [ROWS-1:0]    col_err_had_next;
  integer row;
  integer col;

  always @(*) begin
    col_em_next      = {ROWS * TW{1'b0}};
    col_had_next     = {ROWS * TW{1'b0}};
    raw_em_next      = {ROWS * TW{1'b0}};
    raw_had_next     = {ROWS * TW{1'b0}};
    col_err_em_next  = {ROWS{1'b0}};
    col_err_had_next = {ROWS{1'b0}};
    for (col = 1; col <= LAST_COL; col = col + 1) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        col_em_next[row*TW+:TW] = col_em_next[row*TW+:TW]
            | ({TW{read_sel_reg[col]}} & s_image_towers[(row*COLS+col)*TW+:TW]);
        col_had_next[row*TW+:TW] = col_had_next[row*TW+:TW]
            | ({TW{read_sel_reg[col]}} & s_image_towers[((ROWS+row)*COLS+col)*TW+:TW]);
        raw_em_next[row*TW+:TW] = raw_em_next[row*TW+:TW]
            | ({TW{read_sel_reg[col]}} & s_image_raw[(row*COLS+col)*TW+:TW]);
        raw_had_next[row*TW+:TW] = raw_had_next[row*TW+:TW]
            | ({TW{read_sel_reg[col]}} & s_image_raw[((ROWS+row)*COLS+col)*TW+:TW]);
        col_err_em_next[row] = col_err_em_next[row]
            | (read_sel_reg[col] & s_image_link_err[row*COLS+col]);
        col_err_had_next[row] = col_err_had_next[row]
            | (read_sel_reg[col] & s_image_link_err[(ROWS+row)*COLS+col]);
      end
    end
  end

  // column register and its tag
  reg [    ROWS*TW-1:0] col_em_reg;
  reg [    ROWS*TW-1:0] col_had_reg;
  reg [    ROWS*TW-1:0] raw_em_reg;
  reg [    ROWS*TW-1:0] raw_had_reg;
  reg [(WINS+1)*TW-1:0] prev_em_reg;
  reg [       ROWS-1:0] col_err_reg;
  reg                   col_valid_reg;
  reg [         XW-1:0] col_x_reg;

  always @(posedge clk) begin
    col_em_reg  <= col_em_next;
    col_had_reg <= col_had_next;
    raw_em_reg  <= raw_em_next;
    raw_had_reg <= raw_had_next;
    prev_em_reg <= col_em_reg[TW+:(WINS+1)*TW];
    col_err_reg <= col_err_em_next | col_err_had_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      col_valid_reg <= 1'b0;
      col_x_reg     <= 4'd0;
    end else begin
      col_valid_reg <= read_active;
      col_x_reg     <= read_col_reg;
    end
  end

  // column 0 pairs and raw tower sums, straight from the images
  wire [PAIR_ROWS*PW-1:0] c0_ve_next;
  wire [PAIR_ROWS*PW-1:0] c0_vh_next;
  wire [        ROWS-1:0] c0_sat_next;
  wire [        ROWS-1:0] c0_err_next;
  reg  [PAIR_ROWS*PW-1:0] c0_ve_reg;
  reg  [PAIR_ROWS*PW-1:0] c0_vh_reg;
  reg  [        ROWS-1:0] c0_sat_reg;
  reg  [        ROWS-1:0] c0_err_reg;
  wire [     ROWS*CW-1:0] c0_raw_next;
  reg  [     ROWS*CW-1:0] c0_raw_reg;

  generate
    for (y = 0; y < ROWS; y = y + 1) begin : g_c0_tower
      assign c0_sat_next[y] = (s_image_towers[(y*COLS)*TW+:TW] == `BCP_TOWER_SAT)
          | (s_image_towers[((ROWS+y)*COLS)*TW+:TW] == `BCP_TOWER_SAT);
      assign c0_err_next[y] = s_image_link_err[y*COLS] | s_image_link_err[(ROWS+y)*COLS];
      assign c0_raw_next[y*CW+:CW] = {1'b0, s_image_raw[(y*COLS)*TW+:TW]}
          + {1'b0, s_image_raw[((ROWS+y)*COLS)*TW+:TW]};
    end
    for (y = 0; y < PAIR_ROWS; y = y + 1) begin : g_c0_pair
      assign c0_ve_next[y*PW+:PW] = {1'b0, s_image_towers[(y*COLS)*TW+:TW]}
          + {1'b0, s_image_towers[((y+1)*COLS)*TW+:TW]};
      assign c0_vh_next[y*PW+:PW] = {1'b0, s_image_towers[((ROWS+y)*COLS)*TW+:TW]}
          + {1'b0, s_image_towers[((ROWS+y+1)*COLS)*TW+:TW]};
    end
  endgenerate

  always @(posedge clk) begin
    c0_ve_reg  <= c0_ve_next;
    c0_vh_reg  <= c0_vh_next;
    c0_sat_reg <= c0_sat_next;
    c0_err_reg <= c0_err_next;
    c0_raw_reg <= c0_raw_next;
  end

  // column 0 strips, roi halves and flags
  wire [     WINS*SW-1:0] c0_se;
  wire [     WINS*SW-1:0] c0_sh;
  wire [PAIR_ROWS*SW-1:0] c0_raw_w;
  wire [        WINS-1:0] c0_sat4;
  wire [        WINS-1:0] c0_err4;

  generate
    for (y = 0; y < WINS; y = y + 1) begin : g_c0_strip
      assign c0_se[y*SW+:SW] = {1'b0, c0_ve_reg[y*PW+:PW]} + {1'b0, c0_ve_reg[(y+2)*PW+:PW]};
      assign c0_sh[y*SW+:SW] = {1'b0, c0_vh_reg[y*PW+:PW]} + {1'b0, c0_vh_reg[(y+2)*PW+:PW]};
      assign c0_sat4[y] = |c0_sat_reg[y+:4];
      assign c0_err4[y] = |c0_err_reg[y+:4];
    end
    for (y = 0; y < PAIR_ROWS; y = y + 1) begin : g_c0_raw_w
      assign c0_raw_w[y*SW+:SW] = {1'b0, c0_raw_reg[y*CW+:CW]} + {1'b0, c0_raw_reg[(y+1)*CW+:CW]};
    end
  endgenerate

  // per-column sums of the swept column
  wire [PAIR_ROWS*PW-1:0] ve_next;
  wire [PAIR_ROWS*PW-1:0] vh_next;
  wire [ (WINS+1)*PW-1:0] hp_next;
  wire [     WINS*SW-1:0] w_next;
  wire [     ROWS*CW-1:0] raw_sum_next;
  wire [PAIR_ROWS*SW-1:0] raw_w_next;
  wire [     WINS*SW-1:0] se_next;
  wire [     WINS*SW-1:0] sh_next;
  wire [     WINS*PW-1:0] me_next;
  wire [     WINS*PW-1:0] mh_next;
  wire [        ROWS-1:0] tower_sat;
  wire [        WINS-1:0] sat4_next;
  wire [        WINS-1:0] err4_next;

  generate
    for (y = 0; y < ROWS; y = y + 1) begin : g_tower
      assign tower_sat[y] = (col_em_reg[y*TW+:TW] == `BCP_TOWER_SAT)
          | (col_had_reg[y*TW+:TW] == `BCP_TOWER_SAT);
    end
    for (y = 0; y < PAIR_ROWS; y = y + 1) begin : g_pair
      assign ve_next[y*PW+:PW] = {1'b0, col_em_reg[y*TW+:TW]} + {1'b0, col_em_reg[(y+1)*TW+:TW]};
      assign vh_next[y*PW+:PW] = {1'b0, col_had_reg[y*TW+:TW]} + {1'b0, col_had_reg[(y+1)*TW+:TW]};
    end
    // corrected 2x1x2 sums, window rows only
    for (y = 0; y < WINS; y = y + 1) begin : g_w
      assign w_next[y*SW+:SW] = {1'b0, ve_next[(y+1)*PW+:PW]} + {1'b0, vh_next[(y+1)*PW+:PW]};
    end
    // raw 2x1x2 sums, every row
    for (y = 0; y < ROWS; y = y + 1) begin : g_raw_sum
      assign raw_sum_next[y*CW+:CW] = {1'b0, raw_em_reg[y*TW+:TW]} + {1'b0, raw_had_reg[y*TW+:TW]};
    end
    for (y = 0; y < PAIR_ROWS; y = y + 1) begin : g_raw_w
      assign raw_w_next[y*SW+:SW] = {1'b0, raw_sum_next[y*CW+:CW]}
          + {1'b0, raw_sum_next[(y+1)*CW+:CW]};
    end
    // eta pairs of rows 1 to 17 between the previous column and this one
    for (y = 0; y <= WINS; y = y + 1) begin : g_eta_pair
      assign hp_next[y*PW+:PW] = {1'b0, prev_em_reg[y*TW+:TW]} + {1'b0, col_em_reg[(y+1)*TW+:TW]};
    end
    for (y = 0; y < WINS; y = y + 1) begin : g_strip
      assign se_next[y*SW+:SW] = {1'b0, ve_next[y*PW+:PW]} + {1'b0, ve_next[(y+2)*PW+:PW]};
      assign sh_next[y*SW+:SW] = {1'b0, vh_next[y*PW+:PW]} + {1'b0, vh_next[(y+2)*PW+:PW]};
      assign me_next[y*PW+:PW] = {1'b0, col_em_reg[y*TW+:TW]} + {1'b0, col_em_reg[(y+3)*TW+:TW]};
      assign mh_next[y*PW+:PW] = {1'b0, col_had_reg[y*TW+:TW]} + {1'b0, col_had_reg[(y+3)*TW+:TW]};
      assign sat4_next[y] = |tower_sat[y+:4];
      assign err4_next[y] = |col_err_reg[y+:4];
    end
  endgenerate

  reg [     WINS*PW-1:0] ve_s1_reg;
  reg [     WINS*PW-1:0] vh_s1_reg;
  reg [ (WINS+1)*PW-1:0] hp_s1_reg;
  reg [     WINS*SW-1:0] w_s1_reg;
  reg [PAIR_ROWS*SW-1:0] raw_w_s1_reg;
  reg [     WINS*SW-1:0] se_s1_reg;
  reg [     WINS*SW-1:0] sh_s1_reg;
  reg [     WINS*PW-1:0] me_s1_reg;
  reg [     WINS*PW-1:0] mh_s1_reg;
  reg [        WINS-1:0] sat4_s1_reg;
  reg [        WINS-1:0] err4_s1_reg;
  reg                    s1_valid_reg;
  reg [          XW-1:0] s1_x_reg;

  always @(posedge clk) begin
    ve_s1_reg    <= ve_next[PW+:WINS*PW];
    vh_s1_reg    <= vh_next[PW+:WINS*PW];
    hp_s1_reg    <= hp_next;
    w_s1_reg     <= w_next;
    raw_w_s1_reg <= raw_w_next;
    se_s1_reg    <= se_next;
    sh_s1_reg    <= sh_next;
    me_s1_reg    <= me_next;
    mh_s1_reg    <= mh_next;
    sat4_s1_reg  <= sat4_next;
    err4_s1_reg  <= err4_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_x_reg     <= 4'd0;
    end else begin
      s1_valid_reg <= col_valid_reg;
      s1_x_reg     <= col_x_reg;
    end
  end

  // sliding window of earlier columns
  // while column 1 is in the first stage, the slot of the column before it
  // takes the fixed column 0 path instead of the previous image's column 10
  wire                    inject_c0;
  reg  [     WINS*PW-1:0] ve_d1_reg;
  reg  [     WINS*PW-1:0] ve_d2_reg;
  reg  [     WINS*PW-1:0] vh_d1_reg;
  reg  [     WINS*PW-1:0] vh_d2_reg;
  reg  [ (WINS+1)*PW-1:0] hp_d1_reg;
  reg  [     WINS*SW-1:0] w_d1_reg;
  reg  [     WINS*SW-1:0] w_d2_reg;
  reg  [PAIR_ROWS*SW-1:0] raw_w_d1_reg;
  reg  [     WINS*SW-1:0] se_d1_reg;
  reg  [     WINS*SW-1:0] sh_d1_reg;
  reg  [        WINS-1:0] sat4_d1_reg;
  reg  [        WINS-1:0] sat4_d2_reg;
  reg  [        WINS-1:0] sat4_d3_reg;
  reg  [        WINS-1:0] err4_d1_reg;
  reg  [        WINS-1:0] err4_d2_reg;
  reg  [        WINS-1:0] err4_d3_reg;

  assign inject_c0 = col_valid_reg && (col_x_reg == 4'd1);

  always @(posedge clk) begin
    ve_d1_reg   <= ve_s1_reg;
    ve_d2_reg   <= ve_d1_reg;
    vh_d1_reg   <= vh_s1_reg;
    vh_d2_reg   <= vh_d1_reg;
    hp_d1_reg   <= hp_s1_reg;
    w_d1_reg    <= w_s1_reg;
    w_d2_reg    <= w_d1_reg;
    sat4_d2_reg <= sat4_d1_reg;
    sat4_d3_reg <= sat4_d2_reg;
    err4_d2_reg <= err4_d1_reg;
    err4_d3_reg <= err4_d2_reg;
    if (inject_c0) begin
      raw_w_d1_reg <= c0_raw_w;
      se_d1_reg    <= c0_se;
      sh_d1_reg    <= c0_sh;
      sat4_d1_reg  <= c0_sat4;
      err4_d1_reg  <= c0_err4;
    end else begin
      raw_w_d1_reg <= raw_w_s1_reg;
      se_d1_reg    <= se_s1_reg;
      sh_d1_reg    <= sh_s1_reg;
      sat4_d1_reg  <= sat4_s1_reg;
      err4_d1_reg  <= err4_s1_reg;
    end
  end

  // ring accumulation, one column a cycle
  wire [WINS*QW-1:0] qe_next;
  wire [WINS*QW-1:0] qh_next;
  wire [WINS*QW-1:0] pe_next;
  wire [WINS*QW-1:0] ph_next;
  reg  [WINS*QW-1:0] qe_reg;
  reg  [WINS*QW-1:0] qh_reg;
  reg  [WINS*QW-1:0] pe_reg;
  reg  [WINS*QW-1:0] ph_reg;

  generate
    for (y = 0; y < WINS; y = y + 1) begin : g_ring_acc
      assign qe_next[y*QW+:QW] = {1'b0, se_d1_reg[y*SW+:SW]} + {2'b0, me_s1_reg[y*PW+:PW]};
      assign qh_next[y*QW+:QW] = {1'b0, sh_d1_reg[y*SW+:SW]} + {2'b0, mh_s1_reg[y*PW+:PW]};
      assign pe_next[y*QW+:QW] = qe_reg[y*QW+:QW] + {2'b0, me_s1_reg[y*PW+:PW]};
      assign ph_next[y*QW+:QW] = qh_reg[y*QW+:QW] + {2'b0, mh_s1_reg[y*PW+:PW]};
    end
  endgenerate

  always @(posedge clk) begin
    qe_reg <= qe_next;
    qh_reg <= qh_next;
    pe_reg <= pe_next;
    ph_reg <= ph_next;
  end

  // output stage
  wire [        WINS*RW-1:0] em_ring_next;
  wire [        WINS*RW-1:0] had_ring_next;
  wire [       WINS*HCW-1:0] had_core_next;
  wire [ `BCP_ROI_COL_W-1:0] roi_next_next;
  wire [      WINS*ROIW-1:0] roi_core_next;
  wire [           WINS-1:0] sat_next;
  wire [           WINS-1:0] err_next;
  wire [`BCP_EM_PAIRS_W-1:0] em_pairs_next;

  generate
    for (y = 0; y < WINS; y = y + 1) begin : g_out
      assign em_ring_next[y*RW+:RW] = {1'b0, pe_reg[y*QW+:QW]} + {2'b0, se_s1_reg[y*SW+:SW]};
      assign had_ring_next[y*RW+:RW] = {1'b0, ph_reg[y*QW+:QW]} + {2'b0, sh_s1_reg[y*SW+:SW]};
      assign had_core_next[y*HCW+:HCW] = {1'b0, vh_d1_reg[y*PW+:PW]} + {1'b0, vh_d2_reg[y*PW+:PW]};
      assign sat_next[y] = sat4_s1_reg[y] | sat4_d1_reg[y] | sat4_d2_reg[y] | sat4_d3_reg[y];
      assign err_next[y] = err4_s1_reg[y] | err4_d1_reg[y] | err4_d2_reg[y] | err4_d3_reg[y];
      // pairs 0 and 1 are phi pairs of the two core columns, 2 and 3 the eta
      // pairs of the two core rows
      assign em_pairs_next[y*4*PW+:PW] = ve_d2_reg[y*PW+:PW];
      assign em_pairs_next[y*4*PW+PW+:PW] = ve_d1_reg[y*PW+:PW];
      assign em_pairs_next[y*4*PW+2*PW+:PW] = hp_d1_reg[y*PW+:PW];
      assign em_pairs_next[y*4*PW+3*PW+:PW] = hp_d1_reg[(y+1)*PW+:PW];
      assign roi_core_next[y*ROIW+:ROIW] = {2'b0, w_d1_reg[y*SW+:SW]} + {2'b0, w_d2_reg[y*SW+:SW]};
    end
    for (y = 0; y < PAIR_ROWS; y = y + 1) begin : g_roi
      assign roi_next_next[y*ROIW+:ROIW] = {2'b0, raw_w_s1_reg[y*SW+:SW]}
          + {2'b0, raw_w_d1_reg[y*SW+:SW]};
    end
  endgenerate

  reg [`BCP_EM_PAIRS_W-1:0] em_pairs_reg;
  reg [       WINS*HCW-1:0] had_core_reg;
  reg [        WINS*RW-1:0] em_ring_reg;
  reg [        WINS*RW-1:0] had_ring_reg;
  reg [ `BCP_ROI_COL_W-1:0] roi_prev_reg;
  reg [ `BCP_ROI_COL_W-1:0] roi_cur_reg;
  reg [ `BCP_ROI_COL_W-1:0] roi_next_reg;
  reg [      WINS*ROIW-1:0] roi_core_reg;
  reg [           WINS-1:0] sat_reg;
  reg [           WINS-1:0] err_reg;

  always @(posedge clk) begin
    em_pairs_reg <= em_pairs_next;
    had_core_reg <= had_core_next;
    em_ring_reg  <= em_ring_next;
    had_ring_reg <= had_ring_next;
    roi_next_reg <= roi_next_next;
    roi_cur_reg  <= roi_next_reg;
    roi_prev_reg <= roi_cur_reg;
    roi_core_reg <= roi_core_next;
    sat_reg      <= sat_next;
    err_reg      <= err_next;
  end

  // crossing tags
  reg  [    META_W-1:0] meta_in_reg;
  reg  [    META_W-1:0] meta_out_reg;
  reg                   out_valid_reg;
  reg  [`BCP_COL_W-1:0] out_col_reg;
  wire                  out_valid_next;
  wire [`BCP_COL_W-1:0] out_x_next;

  assign out_valid_next = s1_valid_reg && (s1_x_reg >= FIRST_OUT_COL);
  assign out_x_next = s1_x_reg[`BCP_COL_W-1:0] - FIRST_OUT_COL[`BCP_COL_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_in_reg   <= {META_W{1'b0}};
      meta_out_reg  <= {META_W{1'b0}};
      out_valid_reg <= 1'b0;
      out_col_reg   <= {`BCP_COL_W{1'b0}};
    end else begin
      if (s_image_valid) begin
        meta_in_reg <= {s_image_bunch, s_image_seq, s_image_token, s_image_zeroed};
      end
      if (out_valid_next && (s1_x_reg == FIRST_OUT_COL)) begin
        meta_out_reg <= meta_in_reg;
      end
      out_valid_reg <= out_valid_next;
      out_col_reg   <= out_x_next;
    end
  end

  assign m_valid                             = out_valid_reg;
  assign m_col                               = out_col_reg;
  assign m_em_pairs                          = em_pairs_reg;
  assign m_had_core                          = had_core_reg;
  assign m_em_ring                           = em_ring_reg;
  assign m_had_ring                          = had_ring_reg;
  assign m_roi_prev                          = roi_prev_reg;
  assign m_roi_cur                           = roi_cur_reg;
  assign m_roi_next                          = roi_next_reg;
  assign m_roi_core                          = roi_core_reg;
  assign m_sat                               = sat_reg;
  assign m_link_err                          = err_reg;
  assign {m_bunch, m_seq, m_token, m_zeroed} = meta_out_reg;

endmodule
