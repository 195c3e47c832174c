`include "bcp_defines.vh"

module bcp_decision_tables (
    input wire clk,
    input wire rst_n,

    input wire commit_pending,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err,

    output wire [       `BCP_NUM_COLS*`BCP_THR_ROW_W-1:0] m_pending_rows,
    output wire                                           m_load_done,
    output wire [`BCP_NUM_SETS-`BCP_NUM_EM_ONLY_SETS-1:0] m_mode_shadow,
    output wire [               `BCP_SHAPE_ENABLES_W-1:0] m_shape_enable_shadow,
    output wire [                    `BCP_COL_BINS_W-1:0] m_col_bin_shadow
);

  localparam SETS = `BCP_NUM_SETS;
  localparam COLS = `BCP_NUM_COLS;
  localparam BINS = `BCP_NUM_ETA_BINS;
  localparam BW = `BCP_ETA_BIN_W;
  localparam CW = `BCP_CLUSTER_THR_W;
  localparam IW = `BCP_ISO_THR_W;
  localparam DW = `BCP_REG_DATA_W;
  localparam TESTS = `BCP_NUM_SHAPE_TESTS;
  localparam SHAPE_W = `BCP_SHAPE_THR_W;
  localparam ENABLES_W = `BCP_SHAPE_ENABLES_W;
  localparam TAU_SETS = SETS - `BCP_NUM_EM_ONLY_SETS;

  // threshold set fields
  localparam SET_W = `BCP_THR_SET_W;
  localparam ROW_W = `BCP_THR_ROW_W;
  localparam EM_ISO_LSB = CW;
  localparam HAD_ISO_LSB = CW + IW;
  localparam HAD_CORE_LSB = CW + 2 * IW;
  localparam SHAPE_LSB = CW + 3 * IW;
  localparam [SET_W-1:0] RESET_SET = {`BCP_SHAPE_THR_RESET, {SHAPE_LSB{1'b1}}};
  localparam [ROW_W-1:0] RESET_ROW = {SETS{RESET_SET}};

  // shadow table, one row per eta bin
  localparam RAM_DEPTH = 64;
  localparam RAM_AW = 6;

  // register map, word addresses
  localparam [5:0] THR_AB_REGION = 6'h08;
  localparam [15:0] SET_MODE_ADDR = 16'h2400;
  localparam [15:0] COL_BIN_ADDR = 16'h2404;
  localparam [17:0] SHAPE_ENABLE_BYTE = `BCP_ADDR_SHAPE_ENABLE_BASE;
  localparam [17:0] THR_C_BYTE = `BCP_ADDR_THR_C_BASE;
  localparam [15:0] SHAPE_ENABLE_ADDR = SHAPE_ENABLE_BYTE[17:2];
  localparam [15:0] THR_C_ADDR = THR_C_BYTE[17:2];
  localparam [15:0] THR_C_SPAN = 16'h0200;

  localparam [1:0] FIELD_A = 2'd0;
  localparam [1:0] FIELD_B = 2'd1;
  localparam [1:0] FIELD_C = 2'd2;

  genvar p;

  // address decode
  wire          reg_request;
  wire [  15:0] col_bin_offset;
  wire          col_bin_addr;
  wire [   2:0] col_bin_index;
  wire [  15:0] shape_enable_offset;
  wire          shape_enable_addr;
  wire [   3:0] shape_enable_set;
  wire [  15:0] thr_c_offset;
  wire          thr_ab_addr;
  wire          thr_c_addr;
  wire          thr_addr;
  wire [   3:0] thr_set;
  wire [BW-1:0] thr_bin;
  wire [   1:0] thr_field;

  assign reg_request = s_reg_sel && (s_reg_write || s_reg_read);

  assign col_bin_offset = s_reg_addr - COL_BIN_ADDR;
  assign col_bin_addr = (col_bin_offset < COLS);
  assign col_bin_index = col_bin_offset[2:0];

  assign shape_enable_offset = s_reg_addr - SHAPE_ENABLE_ADDR;
  assign shape_enable_addr = (shape_enable_offset < SETS);
  assign shape_enable_set = shape_enable_offset[3:0];

  assign thr_c_offset = s_reg_addr - THR_C_ADDR;
  assign thr_ab_addr = (s_reg_addr[15:10] == THR_AB_REGION) && (s_reg_addr[5:1] < BINS);
  assign thr_c_addr = (thr_c_offset < THR_C_SPAN) && (thr_c_offset[4:0] < BINS);
  assign thr_addr = thr_ab_addr || thr_c_addr;
  assign thr_set = thr_c_addr ? thr_c_offset[8:5] : s_reg_addr[9:6];
  assign thr_bin = thr_c_addr ? thr_c_offset[4:0] : s_reg_addr[5:1];
  assign thr_field = thr_c_addr ? FIELD_C : (s_reg_addr[0] ? FIELD_B : FIELD_A);

  // register access

  localparam [1:0] REG_IDLE = 2'd0;
  localparam [1:0] REG_THR = 2'd1;

  reg  [          1:0] reg_state_reg;
  reg  [          1:0] reg_state_next;
  reg                  reg_write_op_reg;
  reg                  reg_write_op_next;
  reg                  ack_reg;
  reg                  ack_next;
  reg                  err_reg;
  reg                  err_next;
  reg  [       DW-1:0] rdata_reg;
  reg  [       DW-1:0] rdata_next;
  reg  [ TAU_SETS-1:0] mode_shadow_reg;
  reg  [ TAU_SETS-1:0] mode_shadow_next;
  reg  [ENABLES_W-1:0] shape_enable_reg;
  reg  [ENABLES_W-1:0] shape_enable_next;
  reg  [  COLS*BW-1:0] col_bin_reg;
  reg  [  COLS*BW-1:0] col_bin_next;
  reg  [     BINS-1:0] written_reg;
  reg  [     BINS-1:0] written_next;

  // shadow table
  wire                 ram_en;
  wire                 ram_we;
  wire [   RAM_AW-1:0] ram_addr;
  wire [    ROW_W-1:0] ram_rdata;
  wire                 reg_ram_read;
  wire                 reg_ram_write;
  wire [    ROW_W-1:0] reg_row;
  reg  [    ROW_W-1:0] merged_row;
  reg  [    SET_W-1:0] reg_set;

  assign reg_ram_read = (reg_state_reg == REG_IDLE) && reg_request && thr_addr
      && !(s_reg_write && commit_pending);
  assign reg_ram_write = (reg_state_reg == REG_THR) && reg_write_op_reg;

  // padded to the full bin index range so no read falls off the end
  wire [(1<<BW)-1:0] written_wide;

  assign written_wide = {{((1 << BW) - BINS) {1'b0}}, written_reg};

  // a row never written since reset reads as the reset thresholds
  assign reg_row = written_wide[thr_bin] ? ram_rdata : RESET_ROW;

  // set select and merge, one fixed slice per set
  integer set_index;

  always @(*) begin
    reg_set    = {SET_W{1'b0}};
    merged_row = reg_row;
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
      if ({28'd0, thr_set} == set_index) begin
        reg_set = reg_row[set_index*SET_W+:SET_W];
        case (thr_field)
          FIELD_A: begin
            merged_row[set_index*SET_W+:CW]            = s_reg_wdata[CW-1:0];
            merged_row[set_index*SET_W+EM_ISO_LSB+:IW] = s_reg_wdata[16+:IW];
          end
          FIELD_B: begin
            merged_row[set_index*SET_W+HAD_ISO_LSB+:IW]  = s_reg_wdata[IW-1:0];
            merged_row[set_index*SET_W+HAD_CORE_LSB+:IW] = s_reg_wdata[16+:IW];
          end
          default: begin
            merged_row[set_index*SET_W+SHAPE_LSB+:SHAPE_W] = s_reg_wdata[SHAPE_W-1:0];
          end
        endcase
      end
    end
  end

  always @(*) begin
    reg_state_next    = reg_state_reg;
    reg_write_op_next = reg_write_op_reg;
    ack_next          = 1'b0;
    err_next          = 1'b0;
    rdata_next        = {DW{1'b0}};
    mode_shadow_next  = mode_shadow_reg;
    shape_enable_next = shape_enable_reg;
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
          end else if (shape_enable_addr) begin
            ack_next = 1'b1;
            if (s_reg_write) begin
              shape_enable_next[shape_enable_set*TESTS+:TESTS] = s_reg_wdata[TESTS-1:0];
            end else begin
              rdata_next[TESTS-1:0] = shape_enable_reg[shape_enable_set*TESTS+:TESTS];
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
        end else begin
          case (thr_field)
            FIELD_A: begin
              rdata_next[CW-1:0] = reg_set[CW-1:0];
              rdata_next[16+:IW] = reg_set[EM_ISO_LSB+:IW];
            end
            FIELD_B: begin
              rdata_next[IW-1:0] = reg_set[HAD_ISO_LSB+:IW];
              rdata_next[16+:IW] = reg_set[HAD_CORE_LSB+:IW];
            end
            default: begin
              rdata_next[SHAPE_W-1:0] = reg_set[SHAPE_LSB+:SHAPE_W];
            end
          endcase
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
      shape_enable_reg <= {ENABLES_W{1'b0}};
      col_bin_reg      <= {5'd7, 5'd6, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1, 5'd0};
      written_reg      <= {BINS{1'b0}};
    end else begin
      reg_state_reg    <= reg_state_next;
      reg_write_op_reg <= reg_write_op_next;
      ack_reg          <= ack_next;
      err_reg          <= err_next;
      rdata_reg        <= rdata_next;
      mode_shadow_reg  <= mode_shadow_next;
      shape_enable_reg <= shape_enable_next;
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

  assign capture_row = written_wide[capture_bin] ? ram_rdata : RESET_ROW;

  generate
    for (p = 0; p < COLS; p = p + 1) begin : g_pending
      always @(posedge clk) begin
        if (capture_reg && capture_row_reg == p) begin
          pending_rows_reg[p*ROW_W+:ROW_W] <= capture_row;
        end
      end
    end
  endgenerate

  assign ram_en   = reg_ram_read || reg_ram_write || load_issue;
  assign ram_we   = reg_ram_write;
  assign ram_addr = {{(RAM_AW - BW) {1'b0}}, (reg_ram_read || reg_ram_write) ? thr_bin : load_bin};

  bcp_ram_1p #(
      .WIDTH (ROW_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_AW)
  ) u_shadow (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(merged_row),
      .rdata(ram_rdata)
  );

  assign m_pending_rows        = pending_rows_reg;
  assign m_load_done           = load_done_reg;
  assign m_mode_shadow         = mode_shadow_reg;
  assign m_shape_enable_shadow = shape_enable_reg;
  assign m_col_bin_shadow      = col_bin_reg;

endmodule
