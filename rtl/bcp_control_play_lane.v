`include "bcp_defines.vh"

module bcp_control_play_lane #(
    parameter PENDING_W = 6
) (
    input wire clk,
    input wire rst_n,

    input wire                          slot_due,
    input wire                          slot_enable,
    input wire                          slot_raw,
    input wire [      `BCP_BUNCH_W-1:0] slot_bunch,
    input wire                          slot_resync,
    input wire [         PENDING_W-1:0] slot_dropped,
    input wire                          record_enable,
    input wire                          discard,
    input wire [`BCP_PLAY_FRAMES_W-1:0] length,

    input  wire                        reg_en,
    input  wire                        reg_we,
    input  wire [`BCP_PLAY_ADDR_W-1:0] reg_addr,
    input  wire [     `BCP_WORD_W-1:0] reg_wdata,
    output wire [     `BCP_WORD_W-1:0] reg_rdata,

    output wire                   active,
    output wire                   m_select,
    output wire                   m_valid,
    output wire                   m_sof,
    output wire [`BCP_WORD_W-1:0] m_data,
    output wire                   m_resync
);

  localparam SINCE_W = 4;
  localparam PEND_W = PENDING_W;
  localparam [SINCE_W-1:0] SPACING = `BCP_WORDS_PER_XING;
  localparam [`BCP_WORD_INDEX_W-1:0] LAST_WORD = `BCP_WORDS_PER_XING - 1;
  localparam [`BCP_PLAY_FRAMES_W-1:0] FRAME_SECOND = 1;
  localparam [`BCP_PLAY_ADDR_W-1:0] FRAME_WORDS = `BCP_WORDS_PER_XING;

  // slot state
  reg  [           SINCE_W-1:0] since_reg;
  reg                           source_reg;
  reg                           resync_pending_reg;
  reg  [`BCP_PLAY_FRAMES_W-1:0] frame_reg;
  reg  [  `BCP_PLAY_ADDR_W-1:0] base_reg;
  reg  [            PEND_W-1:0] pending_reg;
  reg                           sampled_reg;
  reg                           leave_d1_reg;
  reg                           leave_d2_reg;
  reg                           select_reg;
  reg                           resync_d1_reg;
  reg                           resync_d2_reg;
  reg                           resync_reg;

  // buffer reads of the frame in flight
  reg                           read_busy_reg;
  reg  [ `BCP_WORD_INDEX_W-1:0] read_word_reg;
  reg  [  `BCP_PLAY_ADDR_W-1:0] read_addr_reg;
  reg                           frame_raw_reg;
  reg  [      `BCP_BUNCH_W-1:0] frame_bunch_reg;
  reg                           word_valid_reg;
  reg  [ `BCP_WORD_INDEX_W-1:0] word_index_reg;
  reg  [        `BCP_CRC_W-1:0] crc_reg;

  // played words
  reg                           out_valid_reg;
  reg                           out_sof_reg;
  reg  [       `BCP_WORD_W-1:0] out_data_reg;

  // buffer and written flags
  reg  [   `BCP_PLAY_DEPTH-1:0] written_reg;
  reg                           written_d_reg;
  wire [       `BCP_WORD_W-1:0] ram_rdata;
  wire [       `BCP_WORD_W-1:0] stored_word;

  // slot decision
  wire                          kept;
  wire                          switch_now;
  wire                          frame_start;
  wire                          resync_now;
  wire [  `BCP_PLAY_ADDR_W-1:0] frame_base;
  wire                          frame_last;
  wire                          play_read;
  wire [  `BCP_PLAY_ADDR_W-1:0] play_addr;

  assign kept        = slot_due && (since_reg >= SPACING);
  assign switch_now  = kept && (slot_enable != source_reg);
  assign frame_start = kept && slot_enable;
  assign resync_now  = switch_now || (frame_start && (resync_pending_reg || slot_resync));
  assign frame_base  = source_reg ? base_reg : {`BCP_PLAY_ADDR_W{1'b0}};
  assign frame_last  = source_reg ? (frame_reg == length - 1'b1) : (length == 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reg          <= SPACING;
      source_reg         <= 1'b0;
      resync_pending_reg <= 1'b0;
      frame_reg          <= {`BCP_PLAY_FRAMES_W{1'b0}};
      base_reg           <= {`BCP_PLAY_ADDR_W{1'b0}};
      pending_reg        <= {PEND_W{1'b0}};
      sampled_reg        <= 1'b0;
      leave_d1_reg       <= 1'b0;
      leave_d2_reg       <= 1'b0;
      select_reg         <= 1'b0;
      resync_d1_reg      <= 1'b0;
      resync_d2_reg      <= 1'b0;
      resync_reg         <= 1'b0;
    end else begin
      // after a delay change only slots of the new delay count for the spacing
      if (discard) since_reg <= SPACING;
      else if (kept) since_reg <= 1;
      else if (since_reg != SPACING) since_reg <= since_reg + 1'b1;

      // records whose sample has the bit set and whose slot is still ahead
      pending_reg <= pending_reg + (record_enable && !discard) - (slot_due && slot_enable)
          - slot_dropped;

      // at delay 0 a dropped slot is decided in its own sample cycle and never counts as
      // pending, but the sample still sets PLAY_ACTIVE for one cycle
      sampled_reg <= record_enable;

      if (kept) source_reg <= slot_enable;

      if (resync_now) resync_pending_reg <= 1'b0;
      else if (slot_due && !kept && source_reg) resync_pending_reg <= 1'b1;

      if (frame_start) begin
        frame_reg <= frame_last ? {`BCP_PLAY_FRAMES_W{1'b0}} : (source_reg ? frame_reg + 1'b1 : FRAME_SECOND);
        base_reg <= frame_last ? {`BCP_PLAY_ADDR_W{1'b0}} : frame_base + FRAME_WORDS;
      end

      leave_d1_reg  <= switch_now && !slot_enable;
      leave_d2_reg  <= leave_d1_reg;
      select_reg    <= source_reg;
      resync_d1_reg <= resync_now;
      resync_d2_reg <= resync_d1_reg;
      resync_reg    <= resync_d2_reg;
    end
  end

  // word w is read in cycle slot - 2 + w and played in slot + w
  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg  <= 1'b0;
      read_word_reg  <= {`BCP_WORD_INDEX_W{1'b0}};
      word_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
      out_sof_reg    <= 1'b0;
    end else begin
      if (frame_start) begin
        read_busy_reg <= 1'b1;
        read_word_reg <= 1;
      end else if (read_busy_reg) begin
        read_busy_reg <= (read_word_reg != LAST_WORD);
        read_word_reg <= read_word_reg + 1'b1;
      end
      word_valid_reg <= play_read;
      out_valid_reg  <= word_valid_reg;
      out_sof_reg    <= word_valid_reg && (word_index_reg == 0);
    end
  end

  always @(posedge clk) begin
    if (frame_start) begin
      read_addr_reg   <= frame_base + 1'b1;
      frame_raw_reg   <= slot_raw;
      frame_bunch_reg <= slot_bunch;
    end else if (read_busy_reg) begin
      read_addr_reg <= read_addr_reg + 1'b1;
    end
    word_index_reg <= frame_start ? {`BCP_WORD_INDEX_W{1'b0}} : read_word_reg;
  end

  assign play_read = frame_start || read_busy_reg;
  assign play_addr = frame_start ? frame_base : read_addr_reg;

  // bunch number and crc of the played words
  reg  [`BCP_WORD_W-1:0] played;
  wire [ `BCP_CRC_W-1:0] crc_step;

  always @(*) begin
    played = stored_word;
    if (!frame_raw_reg && word_index_reg == 0) begin
      played[`BCP_BUNCH_W-1:0] = frame_bunch_reg;
    end
    if (!frame_raw_reg && word_index_reg == LAST_WORD) begin
      played[`BCP_CRC_W-1:0] = crc_reg ^ `BCP_CRC_XOROUT;
    end
  end

  bcp_crc32_d64 u_crc (
      .crc_in ((word_index_reg == 0) ? `BCP_CRC_SEED : crc_reg),
      .data   (played),
      .crc_out(crc_step)
  );

  always @(posedge clk) begin
    if (word_valid_reg) begin
      crc_reg      <= crc_step;
      out_data_reg <= played;
    end
  end

  // buffer, shared with the register bus, which is refused while the link plays
  wire ram_en;
  wire ram_we;
  wire [`BCP_PLAY_ADDR_W-1:0] ram_addr;

  assign ram_en   = play_read || reg_en;
  assign ram_we   = reg_en && reg_we && !play_read;
  assign ram_addr = play_read ? play_addr : reg_addr;

  bcp_ram_1p #(
      .WIDTH (`BCP_WORD_W),
      .DEPTH (`BCP_PLAY_DEPTH),
      .ADDR_W(`BCP_PLAY_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(reg_wdata),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {`BCP_PLAY_DEPTH{1'b0}};
    end else if (ram_we) begin
      written_reg[ram_addr] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ram_en && !ram_we) written_d_reg <= written_reg[ram_addr];
  end

  assign stored_word = ram_rdata & {`BCP_WORD_W{written_d_reg}};

  assign reg_rdata = stored_word;
  assign active = (pending_reg != {PEND_W{1'b0}}) || sampled_reg || source_reg || leave_d1_reg
      || leave_d2_reg;
  assign m_select = select_reg;
  assign m_valid = out_valid_reg;
  assign m_sof = out_sof_reg;
  assign m_data = out_data_reg;
  assign m_resync = resync_reg;

endmodule
