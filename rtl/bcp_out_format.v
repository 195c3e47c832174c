`include "bcp_defines.vh"

module bcp_out_format (
    input wire clk,
    input wire rst_n,

    input wire                      s_valid,
    input wire [`BCP_OBJECTS_W-1:0] s_objects,
    input wire [  `BCP_MULTS_W-1:0] s_mults,
    input wire                      s_overflow,
    input wire [  `BCP_BUNCH_W-1:0] s_bunch,
    input wire [    `BCP_SEQ_W-1:0] s_seq,
    input wire                      s_token,
    input wire [`BCP_NUM_LINKS-1:0] s_zeroed,

    output wire [`BCP_WORD_W-1:0] m_result_data,
    output wire                   m_result_valid,
    output wire                   m_result_sof,
    output wire [ `BCP_SEQ_W-1:0] m_result_seq,
    output wire                   commit_done
);

  localparam WORD_W = `BCP_WORD_W;
  localparam INDEX_W = `BCP_WORD_INDEX_W;
  localparam [INDEX_W-1:0] LAST_OBJECT_WORD = `BCP_NUM_OBJECTS;
  localparam [INDEX_W-1:0] CRC_WORD = `BCP_WORDS_PER_XING - 1;
  localparam HEADER_W = `BCP_RES_MULT_LSB + `BCP_MULTS_W;
  localparam TRAILER_W = `BCP_RES_ZEROED_LSB + `BCP_NUM_LINKS;

  // frame held while its words leave
  reg [`BCP_OBJECTS_W-1:0] objects_reg;
  reg                      overflow_reg;
  reg                      token_reg;
  reg [`BCP_NUM_LINKS-1:0] zeroed_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      objects_reg  <= s_objects;
      overflow_reg <= s_overflow;
      token_reg    <= s_token;
      zeroed_reg   <= s_zeroed;
    end
  end

  // word sequencer
  reg  [    WORD_W-1:0] data_reg;
  reg  [    WORD_W-1:0] data_next;
  reg                   valid_reg;
  reg                   valid_next;
  reg                   sof_reg;
  reg                   sof_next;
  reg  [   INDEX_W-1:0] index_reg;
  reg  [   INDEX_W-1:0] index_next;
  reg  [`BCP_SEQ_W-1:0] seq_reg;
  reg  [`BCP_SEQ_W-1:0] seq_next;
  reg                   done_reg;
  reg                   done_next;
  reg  [`BCP_CRC_W-1:0] crc_reg;
  reg  [`BCP_CRC_W-1:0] crc_next;
  wire [`BCP_CRC_W-1:0] crc_step;

  wire [  HEADER_W-1:0] header = {s_mults, s_bunch};
  wire [ TRAILER_W-1:0] trailer = {zeroed_reg, overflow_reg, crc_step ^ `BCP_CRC_XOROUT};

  // the crc runs over the words already on the port
  bcp_crc32_d64 u_crc (
      .crc_in (crc_reg),
      .data   (data_reg),
      .crc_out(crc_step)
  );

  always @(*) begin
    data_next  = {WORD_W{1'b0}};
    valid_next = 1'b0;
    sof_next   = 1'b0;
    index_next = index_reg;
    seq_next   = seq_reg;
    done_next  = 1'b0;
    crc_next   = crc_reg;

    if (valid_reg && index_reg <= LAST_OBJECT_WORD) crc_next = crc_step;

    // an early s_valid cuts off the frame in progress to keep the port framed
    if (s_valid) begin
      data_next  = {{(WORD_W - HEADER_W) {1'b0}}, header};
      valid_next = 1'b1;
      sof_next   = 1'b1;
      index_next = {INDEX_W{1'b0}};
      seq_next   = s_seq;
      crc_next   = `BCP_CRC_SEED;
    end else if (valid_reg && index_reg != CRC_WORD) begin
      valid_next = 1'b1;
      index_next = index_reg + 1'b1;
      if (index_reg == LAST_OBJECT_WORD) begin
        data_next = {{(WORD_W - TRAILER_W) {1'b0}}, trailer};
        done_next = token_reg;
      end else begin
        data_next = objects_reg[index_reg[INDEX_W-2:0]*WORD_W+:WORD_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      data_reg  <= {WORD_W{1'b0}};
      valid_reg <= 1'b0;
      sof_reg   <= 1'b0;
      index_reg <= {INDEX_W{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      data_reg  <= data_next;
      valid_reg <= valid_next;
      sof_reg   <= sof_next;
      index_reg <= index_next;
      done_reg  <= done_next;
    end
  end

  always @(posedge clk) begin
    seq_reg <= seq_next;
    crc_reg <= crc_next;
  end

  assign m_result_data  = data_reg;
  assign m_result_valid = valid_reg;
  assign m_result_sof   = sof_reg;
  assign m_result_seq   = seq_reg;
  assign commit_done    = done_reg;

endmodule
