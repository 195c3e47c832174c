`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

module bcp_pulse_frame (
    input wire clk,
    input wire rst_n,

    input wire                               s_tower_valid,
    input wire [`BCP_PULSE_WORD_INDEX_W-1:0] s_tower_index,
    input wire [     `BCP_PULSE_GROUP_W-1:0] s_tower_data,

    input wire                    frame_start,
    input wire [`BCP_BUNCH_W-1:0] frame_bunch,
    input wire                    frame_marked,

    output wire [`BCP_WORD_W-1:0] m_link_data,
    output wire                   m_link_valid,
    output wire                   m_link_sof
);

  localparam WORD_W = `BCP_WORD_W;
  localparam CRC_W = `BCP_CRC_W;
  localparam GROUP_W = `BCP_PULSE_GROUP_W;
  localparam INDEX_W = `BCP_PULSE_WORD_INDEX_W;
  localparam POS_W = 4;
  localparam [POS_W-1:0] LAST_TOWER_POS = `BCP_PULSE_SAMPLE_WORDS - 1;
  localparam [POS_W-1:0] CRC_POS = `BCP_WORDS_PER_XING - 1;

  // assembly register, one word ahead of the port
  reg               build_active_reg;
  reg               build_active_next;
  reg  [ POS_W-1:0] build_pos_reg;
  reg  [ POS_W-1:0] build_pos_next;
  reg  [WORD_W-1:0] build_word_reg;
  reg  [WORD_W-1:0] build_word_next;
  reg               marked_reg;
  reg               marked_next;
  reg  [ CRC_W-1:0] crc_reg;
  reg  [ CRC_W-1:0] crc_next;

  // port
  reg  [WORD_W-1:0] link_data_reg;
  reg  [WORD_W-1:0] link_data_next;
  reg               link_valid_reg;
  reg               link_valid_next;
  reg               link_sof_reg;
  reg               link_sof_next;

  wire [ CRC_W-1:0] crc_step;
  wire              marked_now;
  wire              tower_taken;

  assign m_link_data = link_data_reg;
  assign m_link_valid = link_valid_reg;
  assign m_link_sof = link_sof_reg;

  // the flag is latched with the header so that word 9 keeps it when the next frame starts
  assign marked_now = (build_pos_reg == 0) ? frame_marked : marked_reg;
  assign tower_taken = s_tower_valid && !marked_now && (build_pos_reg <= LAST_TOWER_POS) &&
      (s_tower_index == build_pos_reg[INDEX_W-1:0]);

  bcp_crc32_d64 u_crc (
      .crc_in (crc_reg),
      .data   (build_word_reg),
      .crc_out(crc_step)
  );

  always @(*) begin
    build_active_next = build_active_reg && (build_pos_reg != CRC_POS);
    build_pos_next    = build_active_reg ? build_pos_reg + 1'b1 : build_pos_reg;
    build_word_next   = {WORD_W{1'b0}};
    marked_next       = marked_now;
    crc_next          = crc_reg;
    link_data_next    = {WORD_W{1'b0}};
    link_valid_next   = 1'b0;
    link_sof_next     = 1'b0;

    // words 0 to 8 go out of the assembly register, word 9 is the crc
    if (build_active_reg) begin
      link_valid_next = 1'b1;
      link_sof_next   = build_pos_reg == 0;
      if (build_pos_reg == CRC_POS) begin
        link_data_next[CRC_W-1:0] = marked_reg ? crc_reg : crc_reg ^ `BCP_CRC_XOROUT;
      end else begin
        link_data_next = build_word_reg;
        crc_next       = crc_step;
      end
      if (build_pos_reg <= LAST_TOWER_POS && tower_taken) begin
        build_word_next[GROUP_W-1:0] = s_tower_data;
      end
    end

    if (frame_start) begin
      build_active_next = 1'b1;
      build_pos_next    = {POS_W{1'b0}};
      build_word_next   = {{(WORD_W - `BCP_BUNCH_W) {1'b0}}, frame_bunch};
      crc_next          = `BCP_CRC_SEED;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      build_active_reg <= 1'b0;
      build_pos_reg    <= {POS_W{1'b0}};
      link_data_reg    <= {WORD_W{1'b0}};
      link_valid_reg   <= 1'b0;
      link_sof_reg     <= 1'b0;
    end else begin
      build_active_reg <= build_active_next;
      build_pos_reg    <= build_pos_next;
      link_data_reg    <= link_data_next;
      link_valid_reg   <= link_valid_next;
      link_sof_reg     <= link_sof_next;
    end
  end

  always @(posedge clk) begin
    build_word_reg <= build_word_next;
    marked_reg     <= marked_next;
    crc_reg        <= crc_next;
  end

endmodule
