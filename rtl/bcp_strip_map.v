`include "bcp_defines.vh"

module bcp_strip_map (
    input wire clk,
    input wire rst_n,

    input wire                               s_valid,
    input wire [      `BCP_WORD_INDEX_W-1:0] s_index,
    input wire [`BCP_STRIP_LINKS_DATA_W-1:0] s_data,
    input wire                               s_token,
    input wire [   `BCP_NUM_STRIP_LINKS-1:0] s_enable,
    input wire [      `BCP_STRIP_LSTS_W-1:0] s_status,
    input wire [     `BCP_NUM_STRIP_POS-1:0] s_em_mask,

    output wire                             m_row_valid,
    output wire [ `BCP_NUM_STRIP_LINKS-1:0] m_row_zeroed,
    output wire [`BCP_NUM_STRIP_GROUPS-1:0] m_row_enable,
    output wire [   `BCP_MAP_VERSION_W-1:0] m_row_map_version,

    output wire                            m_image_valid,
    output wire [  `BCP_STRIP_IMAGE_W-1:0] m_image_strips,
    output wire [  `BCP_NUM_STRIP_POS-1:0] m_image_link_error,
    output wire [`BCP_NUM_STRIP_LINKS-1:0] m_image_zeroed,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam NUM_LINKS = `BCP_NUM_STRIP_LINKS;
  localparam NUM_POS = `BCP_NUM_STRIP_POS;
  localparam NUM_GROUPS = `BCP_NUM_STRIP_GROUPS;
  localparam GROUPS_PER_LINK = `BCP_GROUPS_PER_LINK;
  localparam GROUP_BITS = `BCP_GROUP_BITS;
  localparam SEL_W = `BCP_STRIP_SEL_W;
  localparam LANE_W = `BCP_STRIP_LANE_W;
  localparam LANES = `BCP_STRIP_LANES;
  localparam LANE_SLOTS = 1 << LANE_W;

  localparam [1:0] PROBATION_START = 2'd2;

  integer                          link;
  integer                          lane;
  integer                          group;
  integer                          pos;
  integer                          image_pos;

  // active tables
  wire    [        NUM_GROUPS-1:0] active_enable;
  wire    [     SEL_W*NUM_POS-1:0] active_sel;
  wire    [`BCP_MAP_VERSION_W-1:0] version;
  reg                              commit_copy_reg;

  // link enables of the crossing, from word 0
  reg     [         NUM_LINKS-1:0] enable_reg;

  // assembled image
  wire    [GROUP_BITS*NUM_POS-1:0] assembled;

  // probation and row record
  wire                             last_word;
  reg     [       2*NUM_LINKS-1:0] probation_reg;
  reg     [       2*NUM_LINKS-1:0] probation_next;
  reg     [         NUM_LINKS-1:0] zeroed_next;
  reg                              row_valid_reg;
  reg     [         NUM_LINKS-1:0] row_zeroed_reg;
  reg     [        NUM_GROUPS-1:0] row_enable;

  // keep stage and strip image
  reg                              keep_valid_reg;
  reg     [         NUM_LINKS-1:0] keep_zeroed_reg;
  reg                              image_valid_reg;
  reg     [         NUM_LINKS-1:0] image_zeroed_reg;
  reg     [GROUP_BITS*NUM_POS-1:0] image_strips_reg;
  reg     [           NUM_POS-1:0] image_link_error_reg;

  // per lane and per position
  reg     [        LANE_SLOTS-1:0] lane_enable;
  reg     [        LANE_SLOTS-1:0] lane_zeroed;
  reg     [            LANE_W-1:0] sel_lane;
  reg     [           NUM_POS-1:0] keep_next;
  reg     [           NUM_POS-1:0] keep_reg;
  reg     [           NUM_POS-1:0] link_error_next;
  reg     [           NUM_POS-1:0] link_error_reg;

  // the token at word 0 is registered before the table copy, so the copy enable that reaches
  // every active table bit starts from a flop. the copy still lands before word 1 is selected.
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_copy_reg <= 1'b0;
      enable_reg <= {NUM_LINKS{1'b0}};
    end else begin
      commit_copy_reg <= s_valid && s_index == 4'd0 && s_token;
      if (s_valid && s_index == 4'd0) begin
        enable_reg <= s_enable;
      end
    end
  end

  // released words, group select and assembly
  bcp_strip_map_select u_select (
      .clk        (clk),
      .s_valid    (s_valid),
      .s_index    (s_index),
      .s_data     (s_data),
      .active_sel (active_sel),
      .m_assembled(assembled)
  );

  // probation; a disabled link is never zeroed and waits at the start count
  assign last_word = s_valid && s_index == 4'd9;

  always @(*) begin
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      probation_next[link*2+:2] = probation_reg[link*2+:2];
      zeroed_next[link] = 1'b1;
      if (!enable_reg[link]) begin
        probation_next[link*2+:2] = PROBATION_START;
        zeroed_next[link] = 1'b0;
      end else begin
        if (s_status[link*`BCP_LST_W+`BCP_LST_RESTART]) begin
          probation_next[link*2+:2] = PROBATION_START;
        end
        if (s_status[link*`BCP_LST_W+`BCP_LST_PRESENT] &&
            s_status[link*`BCP_LST_W+`BCP_LST_CRC_OK] &&
            s_status[link*`BCP_LST_W+`BCP_LST_BCN_OK] &&
            !s_status[link*`BCP_LST_W+`BCP_LST_UNDERFLOW]) begin
          if (probation_next[link*2+:2] == 2'd0) begin
            zeroed_next[link] = 1'b0;
          end else begin
            probation_next[link*2+:2] = probation_next[link*2+:2] - 2'd1;
          end
        end
      end
    end
  end

  // valid pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      probation_reg   <= {NUM_LINKS{PROBATION_START}};
      row_valid_reg   <= 1'b0;
      keep_valid_reg  <= 1'b0;
      image_valid_reg <= 1'b0;
    end else begin
      if (last_word) begin
        probation_reg <= probation_next;
      end
      row_valid_reg   <= last_word;
      keep_valid_reg  <= row_valid_reg;
      image_valid_reg <= keep_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (last_word) begin
      row_zeroed_reg <= zeroed_next;
    end
    if (row_valid_reg) begin
      keep_zeroed_reg <= row_zeroed_reg;
    end
    if (keep_valid_reg) begin
      image_zeroed_reg <= keep_zeroed_reg;
    end
  end

  // link flags per lane, clear for lanes past the last link
  always @(*) begin
    lane_enable = {LANE_SLOTS{1'b0}};
    lane_zeroed = {LANE_SLOTS{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_enable[lane] = enable_reg[lane/2];
      lane_zeroed[lane] = row_zeroed_reg[lane/2];
    end
  end

  // keep and link-error flags; the active selector holds enabled groups only
  always @(*) begin
    for (pos = 0; pos < NUM_POS; pos = pos + 1) begin
      sel_lane = active_sel[pos*SEL_W+:LANE_W];
      keep_next[pos] = lane_enable[sel_lane] && !lane_zeroed[sel_lane] && !s_em_mask[pos];
      link_error_next[pos] = lane_enable[sel_lane] && lane_zeroed[sel_lane] && !s_em_mask[pos];
    end
  end

  always @(posedge clk) begin
    if (row_valid_reg) begin
      keep_reg <= keep_next;
      link_error_reg <= link_error_next;
    end
    if (keep_valid_reg) begin
      for (image_pos = 0; image_pos < NUM_POS; image_pos = image_pos + 1) begin
        image_strips_reg[image_pos*GROUP_BITS+:GROUP_BITS] <=
            assembled[image_pos*GROUP_BITS+:GROUP_BITS] & {GROUP_BITS{keep_reg[image_pos]}};
      end
      image_link_error_reg <= link_error_reg;
    end
  end

  // group enables of the row
  always @(*) begin
    for (group = 0; group < NUM_GROUPS; group = group + 1) begin
      row_enable[group] = active_enable[group] && enable_reg[group/GROUPS_PER_LINK];
    end
  end

  assign m_row_valid = row_valid_reg;
  assign m_row_zeroed = row_zeroed_reg;
  assign m_row_enable = row_enable;
  assign m_row_map_version = version;

  assign m_image_valid = image_valid_reg;
  assign m_image_strips = image_strips_reg;
  assign m_image_link_error = image_link_error_reg;
  assign m_image_zeroed = image_zeroed_reg;

  // tables and register access
  bcp_strip_map_tables u_tables (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit_copy  (commit_copy_reg),
      .probation    (probation_reg),
      .active_enable(active_enable),
      .active_sel   (active_sel),
      .version      (version),
      .s_reg_addr   (s_reg_addr),
      .s_reg_wdata  (s_reg_wdata),
      .s_reg_write  (s_reg_write),
      .s_reg_read   (s_reg_read),
      .s_reg_sel    (s_reg_sel),
      .m_reg_rdata  (m_reg_rdata),
      .m_reg_ack    (m_reg_ack),
      .m_reg_err    (m_reg_err)
  );

endmodule
