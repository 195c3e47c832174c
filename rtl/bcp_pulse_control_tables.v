`include "bcp_pulse_defines.vh"

module bcp_pulse_control_tables (
    input wire clk,
    input wire rst_n,

    input  wire                            table_write,
    input  wire [`BCP_PULSE_CHANNEL_W-1:0] table_channel,
    input  wire [                     2:0] table_field,
    input  wire [                    31:0] table_wdata,
    output reg  [                    31:0] table_rdata,
    input  wire                            table_copy,
    output wire                            coefs_differ,

    // one bit per bus: filter, peak, gain, noise cut, enable
    input wire [4:0] bus_start,
    input wire [4:0] bus_new,

    output wire [    `BCP_PULSE_LANES*`BCP_PULSE_COEFS_W-1:0] filter_coefs,
    output wire [                    `BCP_PULSE_LANES*39-1:0] peak_tables,
    output wire [     `BCP_PULSE_LANES*`BCP_PULSE_GAIN_W-1:0] calib_gain,
    output wire [`BCP_PULSE_LANES*`BCP_PULSE_NOISE_CUT_W-1:0] calib_noise_cut,
    output wire [                       `BCP_PULSE_LANES-1:0] calib_enable
);

  localparam ROW_W = `BCP_PULSE_ROW_W;
  localparam CHANNELS = `BCP_PULSE_CHANNELS;
  localparam LANES = `BCP_PULSE_LANES;
  localparam GROUP_W = LANES * ROW_W;
  localparam TABLE_W = CHANNELS * ROW_W;
  localparam COEF_LSB = `BCP_PULSE_ROW_COEFS_LSB;
  localparam PED_LSB = `BCP_PULSE_ROW_PEDESTAL_LSB;
  localparam GAIN_LSB = `BCP_PULSE_ROW_GAIN_LSB;
  localparam CUT_LSB = `BCP_PULSE_ROW_NOISE_CUT_LSB;
  localparam LOW_LSB = `BCP_PULSE_ROW_SAT_LOW_LSB;
  localparam HIGH_LSB = `BCP_PULSE_ROW_SAT_HIGH_LSB;
  localparam ENABLE_BIT = `BCP_PULSE_ROW_ENABLE;

  localparam [ROW_W-1:0] ROW_RESET = {
    `BCP_PULSE_ENABLE_RESET,
    `BCP_PULSE_SAT_HIGH_RESET,
    `BCP_PULSE_SAT_LOW_RESET,
    `BCP_PULSE_NOISE_CUT_RESET,
    `BCP_PULSE_GAIN_RESET,
    `BCP_PULSE_PEDESTAL_RESET,
    `BCP_PULSE_COEFS_RESET
  };

  localparam [2:0] FIELD_COEF = 3'd0;
  localparam [2:0] FIELD_PEDESTAL = 3'd1;
  localparam [2:0] FIELD_CALIB = 3'd2;
  localparam [2:0] FIELD_SAT = 3'd3;

  reg [TABLE_W-1:0] shadow_reg;
  reg [TABLE_W-1:0] shadow_next;
  reg [TABLE_W-1:0] active_reg;
  reg [TABLE_W-1:0] active_next;

  // shadow writes
  localparam ROWS_SPAN = 1 << `BCP_PULSE_CHANNEL_W;

  wire [ROWS_SPAN*ROW_W-1:0] shadow_rows;
  reg  [          ROW_W-1:0] row_old;
  reg  [          ROW_W-1:0] row_new;

  // channel numbers past the last row read zero
  assign shadow_rows = {{((ROWS_SPAN - CHANNELS) * ROW_W) {1'b0}}, shadow_reg};

  always @(*) begin
    row_old = shadow_rows[table_channel*ROW_W+:ROW_W];
    row_new = row_old;
    case (table_field)
      FIELD_COEF: row_new[COEF_LSB+:30] = table_wdata[29:0];
      FIELD_PEDESTAL: row_new[PED_LSB+:19] = table_wdata[18:0];
      FIELD_CALIB: begin
        row_new[GAIN_LSB+:12] = table_wdata[11:0];
        row_new[CUT_LSB+:10]  = table_wdata[25:16];
      end
      FIELD_SAT: begin
        row_new[LOW_LSB+:10]  = table_wdata[9:0];
        row_new[HIGH_LSB+:10] = table_wdata[25:16];
      end
      default: row_new[ENABLE_BIT] = table_wdata[0];
    endcase

    case (table_field)
      FIELD_COEF: table_rdata = {2'd0, row_old[COEF_LSB+:30]};
      FIELD_PEDESTAL: table_rdata = {13'd0, row_old[PED_LSB+:19]};
      FIELD_CALIB: table_rdata = {6'd0, row_old[CUT_LSB+:10], 4'd0, row_old[GAIN_LSB+:12]};
      FIELD_SAT: table_rdata = {6'd0, row_old[HIGH_LSB+:10], 6'd0, row_old[LOW_LSB+:10]};
      default: table_rdata = {31'd0, row_old[ENABLE_BIT]};
    endcase
  end

  always @(*) begin
    shadow_next = shadow_reg;
    active_next = active_reg;
    if (table_write) begin
      shadow_next[table_channel*ROW_W+:ROW_W] = row_new;
    end
    if (table_copy) begin
      active_next = shadow_reg;
    end
  end

  // coefficient comparison, two stages
  reg     [CHANNELS-1:0] channel_differ_reg;
  reg     [CHANNELS-1:0] channel_differ_next;
  reg                    coefs_differ_reg;
  integer                channel;

  always @(*) begin
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      channel_differ_next[channel] = |(shadow_reg[channel*ROW_W+COEF_LSB+:30]
          ^ active_reg[channel*ROW_W+COEF_LSB+:30]);
    end
  end

  // row buses
  reg     [        2:0] group_reg       [0:4];
  reg     [        2:0] group_next      [0:4];
  reg     [        4:0] busy_reg;
  reg     [        4:0] busy_next;
  reg     [        4:0] use_shadow_reg;
  reg     [        4:0] use_shadow_next;
  reg     [GROUP_W-1:0] rows            [0:4];
  integer               bus;

  always @(*) begin
    for (bus = 0; bus < 5; bus = bus + 1) begin
      group_next[bus]      = group_reg[bus];
      busy_next[bus]       = busy_reg[bus];
      use_shadow_next[bus] = use_shadow_reg[bus];
      if (bus_start[bus]) begin
        group_next[bus]      = 3'd0;
        busy_next[bus]       = 1'b1;
        use_shadow_next[bus] = bus_new[bus];
      end else if (busy_reg[bus]) begin
        group_next[bus] = group_reg[bus] + 1'b1;
        busy_next[bus]  = (group_reg[bus] != 3'd7);
      end

      // The active table holds the new set only from the cycle after the copy, so the copy
      // cycle itself still reads the shadow.
      rows[bus] = use_shadow_next[bus] ? shadow_reg[group_next[bus]*GROUP_W+:GROUP_W]
          : active_reg[group_next[bus]*GROUP_W+:GROUP_W];
      if (table_copy) use_shadow_next[bus] = 1'b0;
    end
  end

  reg     [LANES*30-1:0] filter_reg;
  reg     [LANES*30-1:0] filter_next;
  reg     [LANES*39-1:0] peak_reg;
  reg     [LANES*39-1:0] peak_next;
  reg     [LANES*12-1:0] gain_reg;
  reg     [LANES*12-1:0] gain_next;
  reg     [LANES*10-1:0] cut_reg;
  reg     [LANES*10-1:0] cut_next;
  reg     [   LANES-1:0] enable_reg;
  reg     [   LANES-1:0] enable_next;
  integer                lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      filter_next[lane*30+:30] = rows[0][lane*ROW_W+COEF_LSB+:30];
      peak_next[lane*39+:39] = {
        rows[1][lane*ROW_W+HIGH_LSB+:10],
        rows[1][lane*ROW_W+LOW_LSB+:10],
        rows[1][lane*ROW_W+PED_LSB+:19]
      };
      gain_next[lane*12+:12] = rows[2][lane*ROW_W+GAIN_LSB+:12];
      cut_next[lane*10+:10] = rows[3][lane*ROW_W+CUT_LSB+:10];
      enable_next[lane] = rows[4][lane*ROW_W+ENABLE_BIT];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg         <= {CHANNELS{ROW_RESET}};
      active_reg         <= {CHANNELS{ROW_RESET}};
      channel_differ_reg <= {CHANNELS{1'b0}};
      coefs_differ_reg   <= 1'b0;
      busy_reg           <= 5'd0;
      use_shadow_reg     <= 5'd0;
      filter_reg         <= {(LANES * 30) {1'b0}};
      peak_reg           <= {(LANES * 39) {1'b0}};
      gain_reg           <= {(LANES * 12) {1'b0}};
      cut_reg            <= {(LANES * 10) {1'b0}};
      enable_reg         <= {LANES{1'b0}};
      for (bus = 0; bus < 5; bus = bus + 1) group_reg[bus] <= 3'd0;
    end else begin
      shadow_reg         <= shadow_next;
      active_reg         <= active_next;
      channel_differ_reg <= channel_differ_next;
      coefs_differ_reg   <= |channel_differ_reg;
      busy_reg           <= busy_next;
      use_shadow_reg     <= use_shadow_next;
      filter_reg         <= filter_next;
      peak_reg           <= peak_next;
      gain_reg           <= gain_next;
      cut_reg            <= cut_next;
      enable_reg         <= enable_next;
      for (bus = 0; bus < 5; bus = bus + 1) group_reg[bus] <= group_next[bus];
    end
  end

  assign coefs_differ    = coefs_differ_reg;
  assign filter_coefs    = filter_reg;
  assign peak_tables     = peak_reg;
  assign calib_gain      = gain_reg;
  assign calib_noise_cut = cut_reg;
  assign calib_enable    = enable_reg;

  // no field reaches bits 31:30
  wire unused_bits;

  assign unused_bits = &{1'b0, table_wdata[31:30]};

endmodule
