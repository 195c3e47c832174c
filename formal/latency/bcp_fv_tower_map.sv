`include "bcp_defines.vh"

module bcp_fv_tower_map (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s_valid,
    input wire [`BCP_WORD_INDEX_W-1:0] s_index,
    input wire [`BCP_LINKS_DATA_W-1:0] s_data,
    input wire [     `BCP_BUNCH_W-1:0] s_bunch,
    input wire [       `BCP_SEQ_W-1:0] s_seq,
    input wire                         s_token,
    input wire [      `BCP_LSTS_W-1:0] s_status,
    input wire [  `BCP_REG_ADDR_W-1:0] s_reg_addr,
    input wire [  `BCP_REG_DATA_W-1:0] s_reg_wdata,
    input wire                         s_reg_write,
    input wire                         s_reg_read,
    input wire                         s_reg_sel
);

  localparam ROW_LATENCY = 10;
  localparam IMAGE_LATENCY = 12;
  localparam HISTORY = IMAGE_LATENCY + `BCP_WORDS_PER_XING;

  wire                          row_valid;
  wire [    `BCP_NUM_LINKS-1:0] row_zeroed;
  wire [    `BCP_NUM_SLOTS-1:0] row_enable;
  wire [`BCP_MAP_VERSION_W-1:0] row_map_version;
  wire                          image_valid;
  wire [      `BCP_IMAGE_W-1:0] image_towers;
  wire [      `BCP_NUM_POS-1:0] image_link_err;
  wire [      `BCP_NUM_POS-1:0] image_live;
  wire [      `BCP_BUNCH_W-1:0] image_bunch;
  wire [        `BCP_SEQ_W-1:0] image_seq;
  wire                          image_token;
  wire [    `BCP_NUM_LINKS-1:0] image_zeroed;
  wire [   `BCP_REG_DATA_W-1:0] reg_rdata;
  wire                          reg_ack;
  wire                          reg_err;

  bcp_tower_map dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_valid          (s_valid),
      .s_index          (s_index),
      .s_data           (s_data),
      .s_bunch          (s_bunch),
      .s_seq            (s_seq),
      .s_token          (s_token),
      .s_status         (s_status),
      .m_row_valid      (row_valid),
      .m_row_zeroed     (row_zeroed),
      .m_row_enable     (row_enable),
      .m_row_map_version(row_map_version),
      .m_image_valid    (image_valid),
      .m_image_towers   (image_towers),
      .m_image_link_err (image_link_err),
      .m_image_live     (image_live),
      .m_image_bunch    (image_bunch),
      .m_image_seq      (image_seq),
      .m_image_token    (image_token),
      .m_image_zeroed   (image_zeroed),
      .s_reg_addr       (s_reg_addr),
      .s_reg_wdata      (s_reg_wdata),
      .s_reg_write      (s_reg_write),
      .s_reg_read       (s_reg_read),
      .s_reg_sel        (s_reg_sel),
      .m_reg_rdata      (reg_rdata),
      .m_reg_ack        (reg_ack),
      .m_reg_err        (reg_err)
  );

  wire started;
  wire word0;

  bcp_fv_aligned_stream stream (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_index(s_index),
      .started(started),
      .word0  (word0)
  );

  // word 0 history, cleared by reset
  reg [HISTORY:1] history_reg;

  always @(posedge clk) begin
    history_reg <= {history_reg[HISTORY-1:1], word0} & {HISTORY{rst_n}};
  end

  always @(*) begin
    if (started) begin
      assert (row_valid == history_reg[ROW_LATENCY]);
      assert (image_valid == history_reg[IMAGE_LATENCY]);
      cover (image_valid && history_reg[HISTORY]);
    end
  end

endmodule
