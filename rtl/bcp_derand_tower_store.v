`include "bcp_defines.vh"

module bcp_derand_tower_store #(
    parameter TSTORE_DEPTH  = `BCP_TSTORE_DEPTH,
    parameter TSTORE_ADDR_W = 6,
    parameter EVQ_ADDR_W    = `BCP_EVQ_W
) (
    input wire clk,
    input wire rst_n,

    input wire                             s_tower_valid,
    input wire [           EVQ_ADDR_W-1:0] s_tower_slot,
    input wire [        TSTORE_ADDR_W-1:0] s_tower_addr,
    input wire                             s_tower_empty,
    input wire [      `BCP_SLICE_BITS-1:0] s_tower_data,
    input wire                             s_strip_valid,
    input wire [           EVQ_ADDR_W-1:0] s_strip_slot,
    input wire [        TSTORE_ADDR_W-1:0] s_strip_addr,
    input wire                             s_strip_empty,
    input wire [`BCP_STRIP_SLICE_BITS-1:0] s_strip_data,

    output wire                  m_header_valid,
    output wire [EVQ_ADDR_W-1:0] m_header_slot,
    output wire                  m_header_empty,
    output wire                  m_header_strip,

    input  wire                                    meta_read,
    input  wire                                    tile_read,
    input  wire [                             4:0] issue_tile,
    input  wire [               TSTORE_ADDR_W-1:0] read_addr,
    output wire [8*`BCP_NUM_LINKS*`BCP_WORD_W-1:0] tile_rdata,
    output wire [4*`BCP_WORD_W+`BCP_NUM_SLOTS-1:0] info_rdata,
    output wire [                 `BCP_WORD_W-1:0] header_rdata
);

  localparam WORD = `BCP_WORD_W;
  localparam TOWER_BITS = `BCP_TOWERS_PER_WORD * `BCP_TOWER_W;
  localparam TILE_BITS = 4 * WORD;
  localparam TILES = 2 * `BCP_NUM_LINKS;
  localparam STATUS_BITS = 4 * WORD;
  localparam INFO_BITS = STATUS_BITS + `BCP_NUM_SLOTS;
  localparam STRIP_ROW = `BCP_ROW_BITS;
  localparam GROUPS = `BCP_GROUPS_PER_LINK;

  localparam [7:0] TOWER_MARK = 8'hC5;
  localparam [7:0] STRIP_MARK = `BCP_STRIP_SLICE_MARKER;

  integer                          i;

  // copy in
  wire                             copy_valid;
  wire                             copy_strip;
  wire    [     TSTORE_ADDR_W-1:0] copy_addr;
  reg     [   TILES*TILE_BITS-1:0] copy_tiles;
  reg     [         INFO_BITS-1:0] copy_info;
  reg     [    `BCP_NUM_SLOTS-1:0] count_source;
  reg     [  6*`BCP_NUM_LINKS-1:0] copy_link_counts;

  // slice header, two stages behind
  reg                              tc1_valid_reg;
  reg     [        EVQ_ADDR_W-1:0] tc1_slot_reg;
  reg     [     TSTORE_ADDR_W-1:0] tc1_addr_reg;
  reg                              tc1_empty_reg;
  reg                              tc1_strip_reg;
  reg     [      `BCP_BUNCH_W-1:0] tc1_bunch_reg;
  reg     [`BCP_MAP_VERSION_W-1:0] tc1_version_reg;
  reg     [  6*`BCP_NUM_LINKS-1:0] tc1_counts_reg;
  reg     [                   9:0] tc1_units;
  reg                              tc2_valid_reg;
  reg     [        EVQ_ADDR_W-1:0] tc2_slot_reg;
  reg     [     TSTORE_ADDR_W-1:0] tc2_addr_reg;
  reg                              tc2_empty_reg;
  reg                              tc2_strip_reg;
  reg     [      `BCP_BUNCH_W-1:0] tc2_bunch_reg;
  reg     [`BCP_MAP_VERSION_W-1:0] tc2_version_reg;
  reg     [                   9:0] tc2_units_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [                  19:0] tc2_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [                   6:0] tc2_words;
  reg     [              WORD-1:0] tc2_header;

  // copy data into the memory layout
  assign copy_valid = s_tower_valid || s_strip_valid;
  assign copy_strip = s_strip_valid;
  assign copy_addr  = s_strip_valid ? s_strip_addr : s_tower_addr;

  always @(*) begin
    copy_tiles       = {(TILES * TILE_BITS) {1'b0}};
    copy_info        = {INFO_BITS{1'b0}};
    count_source     = {`BCP_NUM_SLOTS{1'b0}};
    copy_link_counts = {(6 * `BCP_NUM_LINKS) {1'b0}};
    if (copy_strip) begin
      // strip words keep all 64 bits, four of one link to a tile
      for (i = 0; i < 8 * `BCP_NUM_STRIP_LINKS; i = i + 1) begin
        copy_tiles[i*WORD+:WORD] = s_strip_data[(i/8)*STRIP_ROW+(1+i%8)*WORD+:WORD];
      end
      if (!s_strip_empty) begin
        for (i = 0; i < `BCP_NUM_STRIP_LINKS; i = i + 1) begin
          copy_info[(i/3)*WORD+20*(i%3)+:20] = {
            s_strip_data[i*STRIP_ROW+9*WORD+32+:`BCP_LST_W], s_strip_data[i*STRIP_ROW+:`BCP_BUNCH_W]
          };
          copy_info[STATUS_BITS+i*GROUPS+:GROUPS] = s_strip_data[i*STRIP_ROW+16+:GROUPS];
        end
      end
      for (i = 0; i < `BCP_NUM_STRIP_LINKS; i = i + 1) begin
        count_source[i*`BCP_SLOTS_PER_LINK+:GROUPS] = copy_info[STATUS_BITS+i*GROUPS+:GROUPS];
      end
    end else begin
      for (i = 0; i < 4 * TILES; i = i + 1) begin
        copy_tiles[(i/4)*TILE_BITS+(i%4)*TOWER_BITS+:TOWER_BITS] =
            s_tower_data[(i/8)*`BCP_ROW_BITS+(1+i%8)*WORD+:TOWER_BITS];
      end
      if (!s_tower_empty) begin
        for (i = 0; i < `BCP_NUM_LINKS; i = i + 1) begin
          copy_info[(i/3)*WORD+20*(i%3)+:20] = {
            s_tower_data[i*`BCP_ROW_BITS+9*WORD+32+:`BCP_LST_W],
            s_tower_data[i*`BCP_ROW_BITS+:`BCP_BUNCH_W]
          };
          copy_info[STATUS_BITS+i*`BCP_SLOTS_PER_LINK+:`BCP_SLOTS_PER_LINK] =
              s_tower_data[i*`BCP_ROW_BITS+16+:`BCP_SLOTS_PER_LINK];
        end
      end
      count_source = copy_info[STATUS_BITS+:`BCP_NUM_SLOTS];
    end
    for (i = 0; i < `BCP_NUM_LINKS; i = i + 1) begin
      copy_link_counts[6*i+:6] =
          count_ones48(count_source[i*`BCP_SLOTS_PER_LINK+:`BCP_SLOTS_PER_LINK]);
    end
  end

  // word count of the slice header: ceil(towers / 6) or ceil(groups / 2)
  always @(*) begin
    tc1_units = tc1_strip_reg ? 10'd1 : 10'd5;
    for (i = 0; i < `BCP_NUM_LINKS; i = i + 1) begin
      tc1_units = tc1_units + {4'd0, tc1_counts_reg[6*i+:6]};
    end
    // ceil(n / 6) as (n + 5) * 683 / 4096, exact below 2048
    tc2_scaled = {10'd0, tc2_units_reg} * 20'd683;
    tc2_words = tc2_strip_reg ? tc2_units_reg[7:1] : tc2_scaled[18:12];
    tc2_header = {
      tc2_strip_reg ? STRIP_MARK : TOWER_MARK,
      17'd0,
      tc2_empty_reg ? 7'd0 : tc2_words,
      11'd0,
      tc2_empty_reg,
      tc2_empty_reg ? {(`BCP_MAP_VERSION_W + `BCP_BUNCH_W) {1'b0}} : {tc2_version_reg, tc2_bunch_reg}
    };
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tc1_valid_reg <= 1'b0;
      tc2_valid_reg <= 1'b0;
    end else begin
      tc1_valid_reg <= copy_valid;
      tc2_valid_reg <= tc1_valid_reg;
    end
  end

  always @(posedge clk) begin
    tc1_slot_reg <= s_strip_valid ? s_strip_slot : s_tower_slot;
    tc1_addr_reg <= copy_addr;
    tc1_empty_reg <= s_strip_valid ? s_strip_empty : s_tower_empty;
    tc1_strip_reg <= copy_strip;
    tc1_bunch_reg   <= s_strip_valid ? s_strip_data[9*WORD+40+:`BCP_BUNCH_W] :
        s_tower_data[9*WORD+40+:`BCP_BUNCH_W];
    tc1_version_reg <= s_strip_valid ? s_strip_data[9*WORD+52+:`BCP_MAP_VERSION_W] :
        s_tower_data[9*WORD+52+:`BCP_MAP_VERSION_W];
    tc1_counts_reg <= copy_link_counts;
    tc2_slot_reg <= tc1_slot_reg;
    tc2_addr_reg <= tc1_addr_reg;
    tc2_empty_reg <= tc1_empty_reg;
    tc2_strip_reg <= tc1_strip_reg;
    tc2_bunch_reg <= tc1_bunch_reg;
    tc2_version_reg <= tc1_version_reg;
    tc2_units_reg <= tc1_units;
  end

  assign m_header_valid = tc2_valid_reg;
  assign m_header_slot  = tc2_slot_reg;
  assign m_header_empty = tc2_empty_reg;
  assign m_header_strip = tc2_strip_reg;

  function [5:0] count_ones48(input [47:0] bits);
    integer b;
    begin
      count_ones48 = 6'd0;
      for (b = 0; b < 48; b = b + 1) begin
        count_ones48 = count_ones48 + {5'd0, bits[b]};
      end
    end
  endfunction

  // tiles of four words of a half link, slice information and slice headers
  genvar tile;
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      bcp_ram_1p #(
          .WIDTH (TILE_BITS),
          .DEPTH (TSTORE_DEPTH),
          .ADDR_W(TSTORE_ADDR_W)
      ) u_tile_ram (
          .clk  (clk),
          .en   (copy_valid || (tile_read && issue_tile == tile)),
          .we   (copy_valid),
          .addr (copy_valid ? copy_addr : read_addr),
          .wdata(copy_tiles[tile*TILE_BITS+:TILE_BITS]),
          .rdata(tile_rdata[tile*TILE_BITS+:TILE_BITS])
      );
    end
  endgenerate

  bcp_ram_1p #(
      .WIDTH (INFO_BITS),
      .DEPTH (TSTORE_DEPTH),
      .ADDR_W(TSTORE_ADDR_W)
  ) u_info_ram (
      .clk  (clk),
      .en   (copy_valid || meta_read),
      .we   (copy_valid),
      .addr (copy_valid ? copy_addr : read_addr),
      .wdata(copy_info),
      .rdata(info_rdata)
  );

  bcp_ram_1p #(
      .WIDTH (WORD),
      .DEPTH (TSTORE_DEPTH),
      .ADDR_W(TSTORE_ADDR_W)
  ) u_header_ram (
      .clk  (clk),
      .en   (tc2_valid_reg || meta_read),
      .we   (tc2_valid_reg),
      .addr (tc2_valid_reg ? tc2_addr_reg : read_addr),
      .wdata(tc2_header),
      .rdata(header_rdata)
  );

endmodule
