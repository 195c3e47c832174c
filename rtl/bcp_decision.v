`include "bcp_defines.vh"

module bcp_decision (
    input wire clk,
    input wire rst_n,

    input wire                        s_valid,
    input wire [      `BCP_COL_W-1:0] s_col,
    input wire [ `BCP_EM_PAIRS_W-1:0] s_em_pairs,
    input wire [`BCP_HAD_CORES_W-1:0] s_had_core,
    input wire [    `BCP_RINGS_W-1:0] s_em_ring,
    input wire [    `BCP_RINGS_W-1:0] s_had_ring,
    input wire [  `BCP_ROI_COL_W-1:0] s_roi_prev,
    input wire [  `BCP_ROI_COL_W-1:0] s_roi_cur,
    input wire [  `BCP_ROI_COL_W-1:0] s_roi_next,
    input wire [`BCP_WIN_PER_COL-1:0] s_sat,
    input wire [`BCP_WIN_PER_COL-1:0] s_link_err,
    input wire [    `BCP_BUNCH_W-1:0] s_bunch,
    input wire [      `BCP_SEQ_W-1:0] s_seq,
    input wire                        s_token,
    input wire [  `BCP_NUM_LINKS-1:0] s_zeroed,
    input wire                        commit_pending,

    output wire                                   m_valid,
    output wire [                 `BCP_COL_W-1:0] m_col,
    output wire [                `BCP_HITS_W-1:0] m_hits,
    output wire [           `BCP_WIN_PER_COL-1:0] m_tau,
    output wire [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] m_em_et,
    output wire [ `BCP_WIN_PER_COL*`BCP_ET_W-1:0] m_tau_et,
    output wire [`BCP_WIN_PER_COL*`BCP_ROI_W-1:0] m_roi,
    output wire [           `BCP_WIN_PER_COL-1:0] m_local_max,
    output wire [           `BCP_WIN_PER_COL-1:0] m_sat,
    output wire [           `BCP_WIN_PER_COL-1:0] m_link_err,
    output wire [               `BCP_BUNCH_W-1:0] m_bunch,
    output wire [                 `BCP_SEQ_W-1:0] m_seq,
    output wire                                   m_token,
    output wire [             `BCP_NUM_LINKS-1:0] m_zeroed,
    output wire [            `BCP_COL_BINS_W-1:0] m_col_bin_shadow,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam WINS = `BCP_WIN_PER_COL;
  localparam SETS = `BCP_NUM_SETS;
  localparam COLS = `BCP_NUM_COLS;
  localparam BINS = `BCP_NUM_ETA_BINS;
  localparam BW = `BCP_ETA_BIN_W;
  localparam PW = `BCP_PAIR_W;
  localparam HCW = `BCP_CORE2_W;
  localparam RW = `BCP_RING_W;
  localparam ROIW = `BCP_ROI_W;
  localparam ETW = `BCP_ET_W;
  localparam CW = `BCP_CLUSTER_THR_W;
  localparam IW = `BCP_ISO_THR_W;
  localparam DW = `BCP_REG_DATA_W;
  localparam META_W = `BCP_BUNCH_W + `BCP_SEQ_W + 1 + `BCP_NUM_LINKS;

  // threshold set fields
  localparam SET_W = CW + 3 * IW;
  localparam ROW_W = SETS * SET_W;
  localparam EM_ISO_LSB = CW;
  localparam HAD_ISO_LSB = CW + IW;
  localparam HAD_CORE_LSB = CW + 2 * IW;
  localparam TAU_SETS = SETS - `BCP_NUM_EM_ONLY_SETS;

  // shadow table, one row per eta bin
  localparam RAM_DEPTH = 64;
  localparam RAM_AW = 6;

  // register map, word addresses
  localparam [5:0] THR_REGION = 6'h08;
  localparam [15:0] SET_MODE_ADDR = 16'h2400;
  localparam [15:0] COL_BIN_ADDR = 16'h2404;

  genvar p;
  genvar k;

  // register access

  localparam [1:0] REG_IDLE = 2'd0;
  localparam [1:0] REG_THR = 2'd1;

  reg  [         1:0] reg_state_reg;
  reg  [         1:0] reg_state_next;
  reg                 reg_write_op_reg;
  reg                 reg_write_op_next;
  reg                 ack_reg;
  reg                 ack_next;
  reg                 err_reg;
  reg                 err_next;
  reg  [      DW-1:0] rdata_reg;
  reg  [      DW-1:0] rdata_next;
  reg  [TAU_SETS-1:0] mode_shadow_reg;
  reg  [TAU_SETS-1:0] mode_shadow_next;
  reg  [ COLS*BW-1:0] col_bin_reg;
  reg  [ COLS*BW-1:0] col_bin_next;
  reg  [    BINS-1:0] written_reg;
  reg  [    BINS-1:0] written_next;

  wire                reg_request;
  wire                thr_addr;
  wire [         3:0] thr_set;
  wire [      BW-1:0] thr_bin;
  wire                thr_b_half;
  wire                col_bin_addr;
  wire [        15:0] col_bin_offset;
  wire [         2:0] col_bin_index;

  assign reg_request = s_reg_sel && (s_reg_write || s_reg_read);
  assign thr_set = s_reg_addr[9:6];
  assign thr_bin = s_reg_addr[5:1];
  assign thr_b_half = s_reg_addr[0];
  assign thr_addr = (s_reg_addr[15:10] == THR_REGION) && (thr_bin < BINS);
  assign col_bin_offset = s_reg_addr - COL_BIN_ADDR;
  assign col_bin_addr = (col_bin_offset < COLS);
  assign col_bin_index = col_bin_offset[2:0];

  // shadow table
  wire              ram_en;
  wire              ram_we;
  wire [RAM_AW-1:0] ram_addr;
  wire [ ROW_W-1:0] ram_wdata;
  wire [ ROW_W-1:0] ram_rdata;
  wire              reg_ram_read;
  wire              reg_ram_write;
  wire [ ROW_W-1:0] reg_row;
  wire [ SET_W-1:0] reg_set;
  reg  [ ROW_W-1:0] merged_row;

  assign reg_ram_read = (reg_state_reg == REG_IDLE) && reg_request && thr_addr
      && !(s_reg_write && commit_pending);
  assign reg_ram_write = (reg_state_reg == REG_THR) && reg_write_op_reg;

  // padded to the full bin index range so no read falls off the end
  wire [(1<<BW)-1:0] written_wide;

  assign written_wide = {{((1 << BW) - BINS) {1'b0}}, written_reg};

  // a row never written since reset reads as the reset thresholds, all ones
  assign reg_row = written_wide[thr_bin] ? ram_rdata : {ROW_W{1'b1}};

  // set select and merge, one fixed slice per set
  reg     [SET_W-1:0] reg_set_sel;
  integer             set_index;

  always @(*) begin
    reg_set_sel = {SET_W{1'b0}};
    merged_row  = reg_row;
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
      if ({28'd0, thr_set} == set_index) begin
        reg_set_sel = reg_row[set_index*SET_W+:SET_W];
        if (thr_b_half) begin
          merged_row[set_index*SET_W+HAD_ISO_LSB+:IW]  = s_reg_wdata[IW-1:0];
          merged_row[set_index*SET_W+HAD_CORE_LSB+:IW] = s_reg_wdata[16+:IW];
        end else begin
          merged_row[set_index*SET_W+:CW]            = s_reg_wdata[CW-1:0];
          merged_row[set_index*SET_W+EM_ISO_LSB+:IW] = s_reg_wdata[16+:IW];
        end
      end
    end
  end

  assign reg_set = reg_set_sel;

  always @(*) begin
    reg_state_next    = reg_state_reg;
    reg_write_op_next = reg_write_op_reg;
    ack_next          = 1'b0;
    err_next          = 1'b0;
    rdata_next        = {DW{1'b0}};
    mode_shadow_next  = mode_shadow_reg;
    col_bin_next      = col_bin_reg;
    written_next      = written_reg;

    case (reg_state_reg)
      REG_IDLE: begin
        if (reg_request) begin
          if (s_reg_write && commit_pending) begin
            ack_next = 1'b1;
            err_next = 1'b1;
          end else if (thr_addr) begin
            reg_state_next    = REG_THR;
            reg_write_op_next = s_reg_write;
          end else if (s_reg_addr == SET_MODE_ADDR) begin
            ack_next = 1'b1;
            if (s_reg_write) begin
              mode_shadow_next = s_reg_wdata[`BCP_NUM_EM_ONLY_SETS+:TAU_SETS];
            end else begin
              rdata_next[`BCP_NUM_EM_ONLY_SETS+:TAU_SETS] = mode_shadow_reg;
            end
          end else if (col_bin_addr) begin
            ack_next = 1'b1;
            if (s_reg_write) begin
              if (s_reg_wdata < BINS) begin
                col_bin_next[col_bin_index*BW+:BW] = s_reg_wdata[BW-1:0];
              end else begin
                err_next = 1'b1;
              end
            end else begin
              rdata_next[BW-1:0] = col_bin_reg[col_bin_index*BW+:BW];
            end
          end else begin
            ack_next = 1'b1;
            err_next = 1'b1;
          end
        end
      end

      default: begin
        reg_state_next = REG_IDLE;
        ack_next       = 1'b1;
        if (reg_write_op_reg) begin
          written_next[thr_bin] = 1'b1;
        end else if (thr_b_half) begin
          rdata_next[IW-1:0] = reg_set[HAD_ISO_LSB+:IW];
          rdata_next[16+:IW] = reg_set[HAD_CORE_LSB+:IW];
        end else begin
          rdata_next[CW-1:0] = reg_set[CW-1:0];
          rdata_next[16+:IW] = reg_set[EM_ISO_LSB+:IW];
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_state_reg    <= REG_IDLE;
      reg_write_op_reg <= 1'b0;
      ack_reg          <= 1'b0;
      err_reg          <= 1'b0;
      rdata_reg        <= {DW{1'b0}};
      mode_shadow_reg  <= {TAU_SETS{1'b0}};
      col_bin_reg      <= {5'd7, 5'd6, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1, 5'd0};
      written_reg      <= {BINS{1'b0}};
    end else begin
      reg_state_reg    <= reg_state_next;
      reg_write_op_reg <= reg_write_op_next;
      ack_reg          <= ack_next;
      err_reg          <= err_next;
      rdata_reg        <= rdata_next;
      mode_shadow_reg  <= mode_shadow_next;
      col_bin_reg      <= col_bin_next;
      written_reg      <= written_next;
    end
  end

  assign m_reg_ack   = ack_reg;
  assign m_reg_err   = err_reg;
  assign m_reg_rdata = rdata_reg;

  // pending copy, one column row a cycle while the commit is pending
  // register accesses take the table first, because the load has far more
  // than its eight cycles before the token can reach this unit

  reg  [           3:0] load_row_reg;
  reg                   load_done_reg;
  reg                   capture_reg;
  reg  [           2:0] capture_row_reg;
  reg  [COLS*ROW_W-1:0] pending_rows_reg;
  wire                  load_issue;
  wire [        BW-1:0] load_bin;
  wire [        BW-1:0] capture_bin;

  assign load_bin = col_bin_reg[load_row_reg[2:0]*BW+:BW];
  assign capture_bin = col_bin_reg[capture_row_reg*BW+:BW];
  assign load_issue = commit_pending && !load_row_reg[3] && !reg_ram_read && !reg_ram_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_row_reg    <= 4'd0;
      load_done_reg   <= 1'b0;
      capture_reg     <= 1'b0;
      capture_row_reg <= 3'd0;
    end else begin
      capture_reg     <= load_issue;
      capture_row_reg <= load_row_reg[2:0];
      if (!commit_pending) begin
        load_row_reg  <= 4'd0;
        load_done_reg <= 1'b0;
      end else begin
        if (load_issue) begin
          load_row_reg <= load_row_reg + 4'd1;
        end
        if (capture_reg && (&capture_row_reg)) begin
          load_done_reg <= 1'b1;
        end
      end
    end
  end

  wire [ROW_W-1:0] capture_row;

  assign capture_row = written_wide[capture_bin] ? ram_rdata : {ROW_W{1'b1}};

  generate
    for (p = 0; p < COLS; p = p + 1) begin : g_pending
      always @(posedge clk) begin
        if (capture_reg && capture_row_reg == p) begin
          pending_rows_reg[p*ROW_W+:ROW_W] <= capture_row;
        end
      end
    end
  endgenerate

  assign ram_en = reg_ram_read || reg_ram_write || load_issue;
  assign ram_we = reg_ram_write;
  assign ram_addr = {{(RAM_AW - BW) {1'b0}}, (reg_ram_read || reg_ram_write) ? thr_bin : load_bin};
  assign ram_wdata = merged_row;

  bcp_ram_1p #(
      .WIDTH (ROW_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_AW)
  ) u_shadow (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // active thresholds
  // row 0 always holds the column in the compare stage. the rows rotate by
  // one per column, so eight columns bring them back for the next crossing.

  reg  [COLS*ROW_W-1:0] active_rows_reg;
  reg  [  TAU_SETS-1:0] active_mode_reg;
  wire                  token_start;
  reg                   s2_valid_reg;

  assign token_start = s_valid && (s_col == 3'd0) && s_token && load_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_rows_reg <= {COLS * ROW_W{1'b1}};
      active_mode_reg <= {TAU_SETS{1'b0}};
    end else if (token_start) begin
      active_rows_reg <= pending_rows_reg;
      active_mode_reg <= mode_shadow_reg;
    end else if (s2_valid_reg) begin
      active_rows_reg <= {active_rows_reg[ROW_W-1:0], active_rows_reg[COLS*ROW_W-1:ROW_W]};
    end
  end

  // stage 1, pair maxima and declustering

  wire [  WINS*PW-1:0] max01_next;
  wire [  WINS*PW-1:0] max23_next;
  wire [  WINS*IW-1:0] em_iso_next;
  wire [  WINS*IW-1:0] had_iso_next;
  wire [  WINS*IW-1:0] core_iso_next;
  wire [     WINS-1:0] local_max_next;
  wire [WINS*ROIW-1:0] roi_next;

  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_s1
      wire [  PW-1:0] pair0 = s_em_pairs[(4*p)*PW+:PW];
      wire [  PW-1:0] pair1 = s_em_pairs[(4*p+1)*PW+:PW];
      wire [  PW-1:0] pair2 = s_em_pairs[(4*p+2)*PW+:PW];
      wire [  PW-1:0] pair3 = s_em_pairs[(4*p+3)*PW+:PW];
      wire [  RW-1:0] em_ring = s_em_ring[p*RW+:RW];
      wire [  RW-1:0] had_ring = s_had_ring[p*RW+:RW];
      wire [ HCW-1:0] had_core = s_had_core[p*HCW+:HCW];
      wire [ROIW-1:0] centre = s_roi_cur[(p+1)*ROIW+:ROIW];

      assign max01_next[p*PW+:PW] = (pair0 >= pair1) ? pair0 : pair1;
      assign max23_next[p*PW+:PW] = (pair2 >= pair3) ? pair2 : pair3;
      assign em_iso_next[p*IW+:IW] = (|em_ring[RW-1:IW]) ? {IW{1'b1}} : em_ring[IW-1:0];
      assign had_iso_next[p*IW+:IW] = (|had_ring[RW-1:IW]) ? {IW{1'b1}} : had_ring[IW-1:0];
      assign core_iso_next[p*IW+:IW] = (|had_core[HCW-1:IW]) ? {IW{1'b1}} : had_core[IW-1:0];

      // strict towards +phi and +eta, at least equal towards -phi and -eta
      assign local_max_next[p] =
          (centre >  s_roi_prev[(p+2)*ROIW+:ROIW]) &&
          (centre >  s_roi_cur[(p+2)*ROIW+:ROIW]) &&
          (centre >  s_roi_next[(p+2)*ROIW+:ROIW]) &&
          (centre >  s_roi_next[(p+1)*ROIW+:ROIW]) &&
          (centre >= s_roi_prev[p*ROIW+:ROIW]) &&
          (centre >= s_roi_cur[p*ROIW+:ROIW]) &&
          (centre >= s_roi_next[p*ROIW+:ROIW]) &&
          (centre >= s_roi_prev[(p+1)*ROIW+:ROIW]);
      assign roi_next[p*ROIW+:ROIW] = centre;
    end
  endgenerate

  reg [   WINS*PW-1:0] max01_s1_reg;
  reg [   WINS*PW-1:0] max23_s1_reg;
  reg [  WINS*HCW-1:0] had_core_s1_reg;
  reg [   WINS*IW-1:0] em_iso_s1_reg;
  reg [   WINS*IW-1:0] had_iso_s1_reg;
  reg [   WINS*IW-1:0] core_iso_s1_reg;
  reg [      WINS-1:0] local_max_s1_reg;
  reg [ WINS*ROIW-1:0] roi_s1_reg;
  reg [      WINS-1:0] sat_s1_reg;
  reg [      WINS-1:0] err_s1_reg;
  reg [    META_W-1:0] meta_s1_reg;
  reg [`BCP_COL_W-1:0] col_s1_reg;
  reg                  s1_valid_reg;

  always @(posedge clk) begin
    max01_s1_reg     <= max01_next;
    max23_s1_reg     <= max23_next;
    had_core_s1_reg  <= s_had_core;
    em_iso_s1_reg    <= em_iso_next;
    had_iso_s1_reg   <= had_iso_next;
    core_iso_s1_reg  <= core_iso_next;
    local_max_s1_reg <= local_max_next;
    roi_s1_reg       <= roi_next;
    sat_s1_reg       <= s_sat;
    err_s1_reg       <= s_link_err;
    meta_s1_reg      <= {s_bunch, s_seq, s_token, s_zeroed};
    col_s1_reg       <= s_col;
  end

  // stage 2, cluster sums

  wire [WINS*ETW-1:0] em_et_next;
  wire [WINS*ETW-1:0] tau_et_next;

  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_s2
      wire [ PW-1:0] max01 = max01_s1_reg[p*PW+:PW];
      wire [ PW-1:0] max23 = max23_s1_reg[p*PW+:PW];
      wire [HCW-1:0] had_core = had_core_s1_reg[p*HCW+:HCW];
      wire           first = (max01 >= max23);
      wire [  HCW:0] tau01 = {2'b0, max01} + {1'b0, had_core};
      wire [  HCW:0] tau23 = {2'b0, max23} + {1'b0, had_core};
      wire [  HCW:0] tau_sum = first ? tau01 : tau23;

      assign em_et_next[p*ETW+:ETW]  = {1'b0, first ? max01 : max23};
      assign tau_et_next[p*ETW+:ETW] = tau_sum[HCW] ? `BCP_CLUSTER_SAT : tau_sum[ETW-1:0];
    end
  endgenerate

  reg [  WINS*ETW-1:0] em_et_s2_reg;
  reg [  WINS*ETW-1:0] tau_et_s2_reg;
  reg [   WINS*IW-1:0] em_iso_s2_reg;
  reg [   WINS*IW-1:0] had_iso_s2_reg;
  reg [   WINS*IW-1:0] core_iso_s2_reg;
  reg [      WINS-1:0] local_max_s2_reg;
  reg [ WINS*ROIW-1:0] roi_s2_reg;
  reg [      WINS-1:0] sat_s2_reg;
  reg [      WINS-1:0] err_s2_reg;
  reg [    META_W-1:0] meta_s2_reg;
  reg [`BCP_COL_W-1:0] col_s2_reg;

  always @(posedge clk) begin
    em_et_s2_reg     <= em_et_next;
    tau_et_s2_reg    <= tau_et_next;
    em_iso_s2_reg    <= em_iso_s1_reg;
    had_iso_s2_reg   <= had_iso_s1_reg;
    core_iso_s2_reg  <= core_iso_s1_reg;
    local_max_s2_reg <= local_max_s1_reg;
    roi_s2_reg       <= roi_s1_reg;
    sat_s2_reg       <= sat_s1_reg;
    err_s2_reg       <= err_s1_reg;
    meta_s2_reg      <= meta_s1_reg;
    col_s2_reg       <= col_s1_reg;
  end

  // stage 3, threshold tests

  wire [    ROW_W-1:0] head_row;
  wire [     SETS-1:0] tau_mode;
  wire [WINS*SETS-1:0] hits_next;
  wire [     WINS-1:0] tau_next;

  assign head_row = active_rows_reg[ROW_W-1:0];
  assign tau_mode = {active_mode_reg, {`BCP_NUM_EM_ONLY_SETS{1'b0}}};

  generate
    for (p = 0; p < WINS; p = p + 1) begin : g_win
      wire [ETW-1:0] em_et = em_et_s2_reg[p*ETW+:ETW];
      wire [ETW-1:0] tau_et = tau_et_s2_reg[p*ETW+:ETW];
      wire [ IW-1:0] em_iso = em_iso_s2_reg[p*IW+:IW];
      wire [ IW-1:0] had_iso = had_iso_s2_reg[p*IW+:IW];
      wire [ IW-1:0] core_iso = core_iso_s2_reg[p*IW+:IW];

      for (k = 0; k < SETS; k = k + 1) begin : g_set
        wire [SET_W-1:0] thr = head_row[k*SET_W+:SET_W];
        wire iso_ok = (em_iso < thr[EM_ISO_LSB+:IW]) && (had_iso < thr[HAD_ISO_LSB+:IW]);
        wire em_pass = (em_et > thr[CW-1:0]) && iso_ok && (core_iso < thr[HAD_CORE_LSB+:IW]);
        wire tau_pass = (tau_et > thr[CW-1:0]) && iso_ok;
        wire pass = tau_mode[k] ? tau_pass : em_pass;

        assign hits_next[p*SETS+k] = local_max_s2_reg[p] && (pass || sat_s2_reg[p]);
      end

      assign tau_next[p] = |(hits_next[p*SETS+:SETS] & tau_mode);
    end
  endgenerate

  reg [ WINS*SETS-1:0] hits_reg;
  reg [      WINS-1:0] tau_reg;
  reg [  WINS*ETW-1:0] em_et_reg;
  reg [  WINS*ETW-1:0] tau_et_reg;
  reg [ WINS*ROIW-1:0] roi_reg;
  reg [      WINS-1:0] local_max_reg;
  reg [      WINS-1:0] sat_reg;
  reg [      WINS-1:0] err_reg_out;
  reg [    META_W-1:0] meta_reg;
  reg [`BCP_COL_W-1:0] col_reg;
  reg                  out_valid_reg;

  always @(posedge clk) begin
    hits_reg      <= hits_next;
    tau_reg       <= tau_next;
    em_et_reg     <= em_et_s2_reg;
    tau_et_reg    <= tau_et_s2_reg;
    roi_reg       <= roi_s2_reg;
    local_max_reg <= local_max_s2_reg;
    sat_reg       <= sat_s2_reg;
    err_reg_out   <= err_s2_reg;
    meta_reg      <= meta_s2_reg;
    col_reg       <= col_s2_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg  <= 1'b0;
      s2_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg  <= s_valid;
      s2_valid_reg  <= s1_valid_reg;
      out_valid_reg <= s2_valid_reg;
    end
  end

  assign m_valid                             = out_valid_reg;
  assign m_col                               = col_reg;
  assign m_hits                              = hits_reg;
  assign m_tau                               = tau_reg;
  assign m_em_et                             = em_et_reg;
  assign m_tau_et                            = tau_et_reg;
  assign m_roi                               = roi_reg;
  assign m_local_max                         = local_max_reg;
  assign m_sat                               = sat_reg;
  assign m_link_err                          = err_reg_out;
  assign {m_bunch, m_seq, m_token, m_zeroed} = meta_reg;

  assign m_col_bin_shadow                    = col_bin_reg;

endmodule
