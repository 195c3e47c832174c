`include "bcp_defines.vh"

module bcp_pileup_tables (
    input wire clk,
    input wire rst_n,

    input  wire                                      load_active,
    input  wire [               `BCP_COL_BINS_W-1:0] s_col_bin_shadow,
    output wire [`BCP_NUM_RINGS*`BCP_PU_ENTRY_W-1:0] selected_entries,
    output wire [`BCP_NUM_RINGS*`BCP_PU_ENTRY_W-1:0] active_entries,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam RINGS = `BCP_NUM_RINGS;
  localparam ENV_COLS = `BCP_ENV_ETA;
  localparam CORE_COLS = `BCP_CORE_ETA;
  localparam BINS = `BCP_NUM_ETA_BINS;
  localparam BIN_W = `BCP_ETA_BIN_W;
  localparam ENTRY_W = `BCP_PU_ENTRY_W;
  localparam LAYERS = 2;
  localparam DATA_W = `BCP_REG_DATA_W;
  localparam ADDR_W = `BCP_REG_ADDR_W;

  // a layer spans 32 words, so the low word offset bits are the table index {layer, bin}
  localparam INDEX_W = 1 + BIN_W;
  localparam SLOTS = 1 << INDEX_W;

  localparam [`BCP_AXIL_ADDR_W-1:0] BYTE_BASE = `BCP_ADDR_PU_TABLE_BASE;
  localparam [`BCP_AXIL_ADDR_W-1:0] BYTE_STRIDE = `BCP_ADDR_PU_LAYER_STRIDE;
  localparam [ADDR_W-1:0] ADDR_BASE = BYTE_BASE[`BCP_AXIL_ADDR_W-1:2];
  localparam [ADDR_W-1:0] LAYER_WORDS = BYTE_STRIDE[`BCP_AXIL_ADDR_W-1:2];

  genvar layer;
  genvar bin;
  genvar ring;

  // register access
  wire                     request;
  wire [       ADDR_W-1:0] offset;
  wire [      INDEX_W-1:0] index;
  wire                     table_hit;
  wire [SLOTS*ENTRY_W-1:0] shadow_wide;
  reg  [      ENTRY_W-1:0] read_entry;
  reg                      ack_reg;
  reg                      err_reg;
  reg  [       DATA_W-1:0] rdata_reg;

  assign request = s_reg_sel && (s_reg_write || s_reg_read);
  assign offset = s_reg_addr - ADDR_BASE;
  assign index = offset[INDEX_W-1:0];
  assign table_hit = (offset < LAYERS * LAYER_WORDS) && (index[BIN_W-1:0] < BINS);

  // shadow PU_TABLE
  generate
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer
      for (bin = 0; bin < (1 << BIN_W); bin = bin + 1) begin : g_bin
        localparam [INDEX_W-1:0] SLOT = layer * (1 << BIN_W) + bin;

        if (bin < BINS) begin : g_entry
          reg [ENTRY_W-1:0] shadow_reg;

          always @(posedge clk) begin
            if (!rst_n) begin
              shadow_reg <= {ENTRY_W{1'b0}};
            end else if (request && s_reg_write && table_hit && index == SLOT) begin
              shadow_reg <= s_reg_wdata[ENTRY_W-1:0];
            end
          end

          assign shadow_wide[SLOT*ENTRY_W+:ENTRY_W] = shadow_reg;
        end else begin : g_none
          assign shadow_wide[SLOT*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
        end
      end
    end
  endgenerate

  integer read_slot;

  always @(*) begin
    read_entry = {ENTRY_W{1'b0}};
    for (read_slot = 0; read_slot < SLOTS; read_slot = read_slot + 1) begin
      if ({{(32 - INDEX_W) {1'b0}}, index} == read_slot) begin
        read_entry = shadow_wide[read_slot*ENTRY_W+:ENTRY_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg   <= 1'b0;
      err_reg   <= 1'b0;
      rdata_reg <= {DATA_W{1'b0}};
    end else begin
      ack_reg   <= request;
      err_reg   <= request && !table_hit;
      rdata_reg <= {DATA_W{1'b0}};
      if (request && s_reg_read && table_hit) begin
        rdata_reg[ENTRY_W-1:0] <= read_entry;
      end
    end
  end

  assign m_reg_ack   = ack_reg;
  assign m_reg_err   = err_reg;
  assign m_reg_rdata = rdata_reg;

  // ring entries
  // environment columns 0, 9 and 10 take the bin of the nearest core column
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
      localparam RING_LAYER = ring / ENV_COLS;
      localparam ENV_COL = ring % ENV_COLS;
      localparam CORE_COL = (ENV_COL == 0) ? 0 : (ENV_COL > CORE_COLS) ? CORE_COLS - 1 : ENV_COL - 1;

      wire    [  BIN_W-1:0] ring_bin = s_col_bin_shadow[CORE_COL*BIN_W+:BIN_W];
      reg     [ENTRY_W-1:0] ring_entry;
      reg     [ENTRY_W-1:0] selected_reg;
      reg     [ENTRY_W-1:0] active_reg;
      integer               ring_slot;

      always @(*) begin
        ring_entry = {ENTRY_W{1'b0}};
        for (ring_slot = 0; ring_slot < (1 << BIN_W); ring_slot = ring_slot + 1) begin
          if ({{(32 - BIN_W) {1'b0}}, ring_bin} == ring_slot) begin
            ring_entry = shadow_wide[(RING_LAYER*(1<<BIN_W)+ring_slot)*ENTRY_W+:ENTRY_W];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          selected_reg <= {ENTRY_W{1'b0}};
        end else begin
          selected_reg <= ring_entry;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          active_reg <= {ENTRY_W{1'b0}};
        end else if (load_active) begin
          active_reg <= selected_reg;
        end
      end

      assign selected_entries[ring*ENTRY_W+:ENTRY_W] = selected_reg;
      assign active_entries[ring*ENTRY_W+:ENTRY_W]   = active_reg;
    end
  endgenerate

  wire unused_bits = &{1'b0, s_reg_wdata[DATA_W-1:ENTRY_W]};

endmodule
