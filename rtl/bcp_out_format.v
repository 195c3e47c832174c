`include "bcp_defines.vh"

module bcp_out_format (
    input wire clk,
    input wire rst_n,

    input wire                         s_valid,
    input wire [   `BCP_OBJECTS_W-1:0] s_objects,
    input wire [     `BCP_MULTS_W-1:0] s_mults,
    input wire                         s_overflow,
    input wire [     `BCP_BUNCH_W-1:0] s_bunch,
    input wire [       `BCP_SEQ_W-1:0] s_seq,
    input wire                         s_token,
    input wire [`BCP_ZEROED_ALL_W-1:0] s_zeroed,

    input wire                        s_jet_valid,
    input wire [     `BCP_JETS_W-1:0] s_jets,
    input wire [`BCP_JET_MULTS_W-1:0] s_jet_mults,
    input wire                        s_jet_overflow,
    input wire                        s_energy_valid,
    input wire [`BCP_ENERGY_ET_W-1:0] s_energy_et,
    input wire [`BCP_ENERGY_XY_W-1:0] s_energy_ex,
    input wire [`BCP_ENERGY_XY_W-1:0] s_energy_ey,
    input wire                        s_energy_sat,

    output wire [`BCP_WORD_W-1:0] m_result_data,
    output wire                   m_result_valid,
    output wire                   m_result_sof,
    output wire [ `BCP_SEQ_W-1:0] m_result_seq,
    output wire                   commit_done,

    output wire [`BCP_WORD_W-1:0] m_jet_data,
    output wire                   m_jet_valid,
    output wire                   m_jet_sof
);

  localparam WORD_W = `BCP_WORD_W;
  localparam INDEX_W = `BCP_WORD_INDEX_W;
  localparam [INDEX_W-1:0] LAST_OBJECT_WORD = `BCP_NUM_OBJECTS;
  localparam [INDEX_W-1:0] CRC_WORD = `BCP_WORDS_PER_XING - 1;
  localparam HEADER_W = `BCP_RES_MULT_LSB + `BCP_MULTS_W;
  localparam TRAILER_W = `BCP_RES_STRIP_ZEROED_LSB + `BCP_NUM_STRIP_LINKS;
  localparam TOWER_LINKS = `BCP_NUM_LINKS;
  localparam [INDEX_W-1:0] LAST_CRC_WORD = CRC_WORD - 1'b1;
  localparam [INDEX_W-1:0] LAST_JET_WORD = `BCP_JET_SLICE_WORDS - 1;
  localparam JET_HEADER_W = `BCP_JF_MARKER_LSB + 8;
  localparam JET_GAP_W = `BCP_JF_MARKER_LSB - `BCP_JF_ZEROED_LSB - `BCP_NUM_LINKS;
  localparam ENERGY_W = `BCP_JF_ENERGY_SAT + 1;

  // frame held while its words leave
  reg [   `BCP_OBJECTS_W-1:0] objects_reg;
  reg                         overflow_reg;
  reg                         token_reg;
  reg [`BCP_ZEROED_ALL_W-1:0] zeroed_reg;
  reg [      `BCP_JETS_W-1:0] jets_reg;
  reg [         ENERGY_W-1:0] energy_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      objects_reg  <= s_objects;
      overflow_reg <= s_overflow;
      token_reg    <= s_token;
      zeroed_reg   <= s_zeroed;
    end
    if (s_jet_valid) begin
      jets_reg <= s_jets;
    end
    if (s_energy_valid) begin
      energy_reg <= {s_energy_sat, s_energy_ey, s_energy_ex, s_energy_et};
    end
  end

  // word sequencer
  reg [WORD_W-1:0] data_reg;
  reg [WORD_W-1:0] data_next;
  reg valid_reg;
  reg valid_next;
  reg sof_reg;
  reg sof_next;
  reg [INDEX_W-1:0] index_reg;
  reg [INDEX_W-1:0] index_next;
  reg [`BCP_SEQ_W-1:0] seq_reg;
  reg [`BCP_SEQ_W-1:0] seq_next;
  reg done_reg;
  reg done_next;
  reg [`BCP_CRC_W-1:0] crc_reg;
  reg [`BCP_CRC_W-1:0] crc_next;
  wire [`BCP_CRC_W-1:0] crc_step;

  // jet frame, in the cycles of the result frame
  reg [WORD_W-1:0] jet_data_reg;
  reg [WORD_W-1:0] jet_data_next;
  reg [`BCP_CRC_W-1:0] jet_crc_reg;
  reg [`BCP_CRC_W-1:0] jet_crc_next;
  wire [`BCP_CRC_W-1:0] jet_crc_step;
  wire [1:0] jet_word;

  wire [HEADER_W-1:0] header = {s_mults, s_bunch};
  // strip links follow the tower links in the result frame, the jet frame keeps the tower links
  wire [TRAILER_W-1:0] trailer = {zeroed_reg, overflow_reg, crc_step ^ `BCP_CRC_XOROUT};
  wire [JET_HEADER_W-1:0] jet_header = {
    `BCP_JF_MARKER,
    {JET_GAP_W{1'b0}},
    s_zeroed[TOWER_LINKS-1:0],
    s_jet_overflow,
    s_jet_mults,
    s_bunch
  };

  // words 2 to 5 follow index 1 to 4 on the port
  assign jet_word = index_reg[1:0] - 1'b1;

  // the crc runs over the words already on the port
  bcp_crc32_d64 u_crc (
      .crc_in (crc_reg),
      .data   (data_reg),
      .crc_out(crc_step)
  );

  bcp_crc32_d64 u_jet_crc (
      .crc_in (jet_crc_reg),
      .data   (jet_data_reg),
      .crc_out(jet_crc_step)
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

  always @(*) begin
    jet_data_next = {WORD_W{1'b0}};
    jet_crc_next  = jet_crc_reg;

    if (valid_reg && index_reg <= LAST_CRC_WORD) jet_crc_next = jet_crc_step;

    if (s_valid) begin
      jet_data_next = {{(WORD_W - JET_HEADER_W) {1'b0}}, jet_header};
      jet_crc_next  = `BCP_CRC_SEED;
    end else if (valid_reg && index_reg != CRC_WORD) begin
      if (index_reg == LAST_CRC_WORD) begin
        jet_data_next = {{(WORD_W - `BCP_CRC_W) {1'b0}}, jet_crc_step ^ `BCP_CRC_XOROUT};
      end else if (index_reg == 0) begin
        jet_data_next = {{(WORD_W - ENERGY_W) {1'b0}}, energy_reg};
      end else if (index_reg < LAST_JET_WORD) begin
        jet_data_next = jets_reg[jet_word*WORD_W+:WORD_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      data_reg     <= {WORD_W{1'b0}};
      jet_data_reg <= {WORD_W{1'b0}};
      valid_reg    <= 1'b0;
      sof_reg      <= 1'b0;
      index_reg    <= {INDEX_W{1'b0}};
      done_reg     <= 1'b0;
    end else begin
      data_reg     <= data_next;
      jet_data_reg <= jet_data_next;
      valid_reg    <= valid_next;
      sof_reg      <= sof_next;
      index_reg    <= index_next;
      done_reg     <= done_next;
    end
  end

  always @(posedge clk) begin
    seq_reg     <= seq_next;
    crc_reg     <= crc_next;
    jet_crc_reg <= jet_crc_next;
  end

  assign m_result_data  = data_reg;
  assign m_result_valid = valid_reg;
  assign m_result_sof   = sof_reg;
  assign m_result_seq   = seq_reg;
  assign commit_done    = done_reg;

  // one valid and sof register serves both ports
  assign m_jet_data     = jet_data_reg;
  assign m_jet_valid    = valid_reg;
  assign m_jet_sof      = sof_reg;

endmodule
