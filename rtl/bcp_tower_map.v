`include "bcp_defines.vh"

module bcp_tower_map #(
    parameter NUM_POS = `BCP_NUM_POS
) (
    input wire clk,
    input wire rst_n,

    input wire                         s_valid,
    input wire [`BCP_WORD_INDEX_W-1:0] s_index,
    input wire [`BCP_LINKS_DATA_W-1:0] s_data,
    input wire [     `BCP_BUNCH_W-1:0] s_bunch,
    input wire [       `BCP_SEQ_W-1:0] s_seq,
    input wire                         s_token,
    input wire [      `BCP_LSTS_W-1:0] s_status,

    output wire                          m_row_valid,
    output wire [    `BCP_NUM_LINKS-1:0] m_row_zeroed,
    output wire [    `BCP_NUM_SLOTS-1:0] m_row_enable,
    output wire [`BCP_MAP_VERSION_W-1:0] m_row_map_version,

    output wire                            m_image_valid,
    output wire [`BCP_TOWER_W*NUM_POS-1:0] m_image_towers,
    output wire [             NUM_POS-1:0] m_image_link_err,
    output wire [             NUM_POS-1:0] m_image_live,
    output wire [        `BCP_BUNCH_W-1:0] m_image_bunch,
    output wire [          `BCP_SEQ_W-1:0] m_image_seq,
    output wire                            m_image_token,
    output wire [      `BCP_NUM_LINKS-1:0] m_image_zeroed,

    output wire [`BCP_NUM_STRIP_POS-1:0] m_core_em_mask,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam NUM_LINKS = `BCP_NUM_LINKS;
  localparam TOWER_W = `BCP_TOWER_W;
  localparam TOWERS = `BCP_TOWERS_PER_WORD;

  // selector entry: tower word minus one, then lane (link * 6 + tower); all ones for no source
  localparam SEL_W = 10;
  localparam SEL_WORD_LSB = 7;
  localparam LANE_W = 7;

  // released-word copies, each serving a block of consecutive positions
  localparam POS_PER_COPY = 38;
  localparam COPIES = (NUM_POS + POS_PER_COPY - 1) / POS_PER_COPY;
  localparam LANES = NUM_LINKS * TOWERS;
  localparam LANE_SLOTS = 1 << LANE_W;
  localparam INDEX_NONE = 4'hF;

  localparam [1:0] PROBATION_START = 2'd2;

  integer                                 link;
  integer                                 copy;
  integer                                 copy_lane;
  integer                                 zeroed_index;
  integer                                 pos;
  integer                                 capture_pos;
  integer                                 image_pos;

  // active tables
  wire    [           `BCP_NUM_SLOTS-1:0] active_enable;
  wire    [            SEL_W*NUM_POS-1:0] active_sel;
  wire    [                  NUM_POS-1:0] active_mask;
  wire    [       `BCP_MAP_VERSION_W-1:0] version;
  reg                                     commit_copy_reg;

  // released words
  reg     [                          3:0] index_minus_one;
  reg     [     TOWER_W*LANES*COPIES-1:0] lane_reg;
  wire    [TOWER_W*LANE_SLOTS*COPIES-1:0] lane_read;
  reg     [                          3:0] index_reg          [0:COPIES-1];
  wire                                    last_word;

  // probation and row record
  reg     [              2*NUM_LINKS-1:0] probation_reg;
  reg     [              2*NUM_LINKS-1:0] probation_next;
  reg     [                NUM_LINKS-1:0] zeroed_next;
  reg                                     row_valid_reg;
  reg     [                NUM_LINKS-1:0] row_zeroed_reg;
  reg     [             `BCP_BUNCH_W-1:0] row_bunch_reg;
  reg     [               `BCP_SEQ_W-1:0] row_seq_reg;
  reg                                     row_token_reg;

  // keep stage
  reg                                     keep_valid_reg;
  reg     [             `BCP_BUNCH_W-1:0] keep_bunch_reg;
  reg     [               `BCP_SEQ_W-1:0] keep_seq_reg;
  reg                                     keep_token_reg;
  reg     [                NUM_LINKS-1:0] keep_zeroed_reg;

  // processing image
  reg                                     image_valid_reg;
  reg     [             `BCP_BUNCH_W-1:0] image_bunch_reg;
  reg     [               `BCP_SEQ_W-1:0] image_seq_reg;
  reg                                     image_token_reg;
  reg     [                NUM_LINKS-1:0] image_zeroed_reg;
  reg     [          TOWER_W*NUM_POS-1:0] image_towers_reg;
  reg     [                  NUM_POS-1:0] image_link_err_reg;
  reg     [                  NUM_POS-1:0] image_live_reg;

  // per position
  reg     [               LANE_SLOTS-1:0] zeroed_lane;
  reg     [                   LANE_W-1:0] sel_lane;
  reg     [          TOWER_W*NUM_POS-1:0] pick_next;
  reg     [          TOWER_W*NUM_POS-1:0] pick_reg;
  reg     [                  NUM_POS-1:0] hit_next;
  reg     [                  NUM_POS-1:0] hit_reg;
  reg     [          TOWER_W*NUM_POS-1:0] assembled_reg;
  reg     [                  NUM_POS-1:0] keep_next;
  reg     [                  NUM_POS-1:0] keep_reg;
  reg     [                  NUM_POS-1:0] link_err_next;
  reg     [                  NUM_POS-1:0] link_err_reg;

  // the token at word 0 is registered before the table copy, so the copy enable that reaches
  // every active table bit starts from a flop. the copy still lands before word 1 is selected.
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_copy_reg <= 1'b0;
    end else begin
      commit_copy_reg <= s_valid && s_index == 4'd0 && s_token;
    end
  end

  // tower words 1 to 8 carry their index minus one, everything else never matches
  always @(*) begin
    if (s_valid && s_index >= 4'd1 && s_index <= 4'd8) begin
      index_minus_one = s_index - 4'd1;
    end else begin
      index_minus_one = INDEX_NONE;
    end
  end

  always @(posedge clk) begin
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      for (copy_lane = 0; copy_lane < LANES; copy_lane = copy_lane + 1) begin
        lane_reg[(copy*LANES+copy_lane)*TOWER_W+:TOWER_W] <=
            s_data[(copy_lane/TOWERS)*`BCP_WORD_W+(copy_lane%TOWERS)*TOWER_W+:TOWER_W];
      end
      index_reg[copy] <= index_minus_one;
    end
  end

  // each copy is padded to a power of two so that every lane index is defined
  genvar gcopy;
  generate
    for (gcopy = 0; gcopy < COPIES; gcopy = gcopy + 1) begin : g_copy
      assign lane_read[gcopy*LANE_SLOTS*TOWER_W+:LANE_SLOTS*TOWER_W] = {
        {((LANE_SLOTS - LANES) * TOWER_W) {1'b0}}, lane_reg[gcopy*LANES*TOWER_W+:LANES*TOWER_W]
      };
    end
  endgenerate

  // zeroed flag per lane, clear for lanes past the last link
  always @(*) begin
    zeroed_lane = {LANE_SLOTS{1'b0}};
    for (zeroed_index = 0; zeroed_index < LANES; zeroed_index = zeroed_index + 1) begin
      zeroed_lane[zeroed_index] = row_zeroed_reg[zeroed_index/TOWERS];
    end
  end

  // 72-to-1 select from the position's copy, word match, keep and link-error flags
  always @(*) begin
    for (pos = 0; pos < NUM_POS; pos = pos + 1) begin
      sel_lane = active_sel[pos*SEL_W+:LANE_W];
      if (sel_lane < LANES) begin
        pick_next[pos*TOWER_W+:TOWER_W] =
            lane_read[((pos/POS_PER_COPY)*LANE_SLOTS+{25'd0, sel_lane})*TOWER_W+:TOWER_W];
        keep_next[pos] = !active_mask[pos] && !zeroed_lane[sel_lane];
        link_err_next[pos] = !active_mask[pos] && zeroed_lane[sel_lane];
      end else begin
        pick_next[pos*TOWER_W+:TOWER_W] = {TOWER_W{1'b0}};
        keep_next[pos] = 1'b0;
        link_err_next[pos] = 1'b0;
      end
      hit_next[pos] = index_reg[pos/POS_PER_COPY] == {1'b0, active_sel[pos*SEL_W+SEL_WORD_LSB+:3]};
    end
  end

  // capture when the word matches
  always @(posedge clk) begin
    pick_reg <= pick_next;
    hit_reg  <= hit_next;
    for (capture_pos = 0; capture_pos < NUM_POS; capture_pos = capture_pos + 1) begin
      if (hit_reg[capture_pos]) begin
        assembled_reg[capture_pos*TOWER_W+:TOWER_W] <= pick_reg[capture_pos*TOWER_W+:TOWER_W];
      end
    end
  end

  always @(posedge clk) begin
    if (row_valid_reg) begin
      keep_reg <= keep_next;
      link_err_reg <= link_err_next;
    end
    if (keep_valid_reg) begin
      for (image_pos = 0; image_pos < NUM_POS; image_pos = image_pos + 1) begin
        image_towers_reg[image_pos*TOWER_W+:TOWER_W] <=
            assembled_reg[image_pos*TOWER_W+:TOWER_W] & {TOWER_W{keep_reg[image_pos]}};
      end
      image_link_err_reg <= link_err_reg;
      image_live_reg <= keep_reg;
    end
  end

  // probation
  assign last_word = s_valid && s_index == 4'd9;

  always @(*) begin
    for (link = 0; link < NUM_LINKS; link = link + 1) begin
      probation_next[link*2+:2] = probation_reg[link*2+:2];
      zeroed_next[link] = 1'b1;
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

  // crossing fields
  always @(posedge clk) begin
    if (last_word) begin
      row_zeroed_reg <= zeroed_next;
      row_bunch_reg <= s_bunch;
      row_seq_reg <= s_seq;
      row_token_reg <= s_token;
    end
    if (row_valid_reg) begin
      keep_bunch_reg <= row_bunch_reg;
      keep_seq_reg <= row_seq_reg;
      keep_token_reg <= row_token_reg;
      keep_zeroed_reg <= row_zeroed_reg;
    end
    if (keep_valid_reg) begin
      image_bunch_reg <= keep_bunch_reg;
      image_seq_reg <= keep_seq_reg;
      image_token_reg <= keep_token_reg;
      image_zeroed_reg <= keep_zeroed_reg;
    end
  end

  assign m_row_valid = row_valid_reg;
  assign m_row_zeroed = row_zeroed_reg;
  assign m_row_enable = active_enable;
  assign m_row_map_version = version;

  assign m_image_valid = image_valid_reg;
  assign m_image_towers = image_towers_reg;
  assign m_image_link_err = image_link_err_reg;
  assign m_image_live = image_live_reg;
  assign m_image_bunch = image_bunch_reg;
  assign m_image_seq = image_seq_reg;
  assign m_image_token = image_token_reg;
  assign m_image_zeroed = image_zeroed_reg;

  // tables and register access
  // em masks of the core positions for the strip mapper; a reduced build has
  // fewer positions, and the ones it lacks read as unmasked
  genvar core_phi;
  genvar core_eta;
  generate
    for (core_phi = 0; core_phi < `BCP_STRIP_POS_PHI; core_phi = core_phi + 1) begin : g_core_phi
      for (core_eta = 0; core_eta < `BCP_STRIP_POS_ETA; core_eta = core_eta + 1) begin : g_core_eta
        localparam ENV_POS = (core_phi + 1) * `BCP_ENV_ETA + core_eta + 1;
        if (ENV_POS < NUM_POS) begin : g_mask
          assign m_core_em_mask[core_phi*`BCP_STRIP_POS_ETA+core_eta] = active_mask[ENV_POS];
        end else begin : g_none
          assign m_core_em_mask[core_phi*`BCP_STRIP_POS_ETA+core_eta] = 1'b0;
        end
      end
    end
  endgenerate

  bcp_tower_map_tables #(
      .NUM_POS(NUM_POS)
  ) u_tables (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit_copy  (commit_copy_reg),
      .probation    (probation_reg),
      .active_enable(active_enable),
      .active_sel   (active_sel),
      .active_mask  (active_mask),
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
