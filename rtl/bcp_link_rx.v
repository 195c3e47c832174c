`include "bcp_defines.vh"

module bcp_link_rx #(
    parameter LINK = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [`BCP_WORD_W-1:0] s_link_data,
    input wire                   s_link_valid,
    input wire                   s_link_sof,
    input wire                   resync,

    output wire                    m_valid,
    output wire [ `BCP_WORD_W-1:0] m_data,
    output wire                    m_first,
    output wire                    m_last,
    output wire [`BCP_BUNCH_W-1:0] m_tag,
    output wire                    m_crc_ok,
    output wire                    m_bcn_ok,
    output wire                    m_abort,
    output wire                    locked,
    output wire                    lock_lost,
    output wire                    error,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam [`BCP_WORD_INDEX_W-1:0] FIRST_WORD = 0;
  localparam [`BCP_WORD_INDEX_W-1:0] LAST_WORD = `BCP_WORDS_PER_XING - 1;
  localparam [`BCP_WORD_INDEX_W-1:0] LOCK_DISTANCE = `BCP_WORDS_PER_XING;
  localparam COUNT_W = 16;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [5:0] LINK_FIELD = LINK;

  // input stage
  reg                          in_valid_reg;
  reg                          in_sof_reg;
  reg  [      `BCP_WORD_W-1:0] in_data_reg;

  // framing and frame state
  reg                          locked_reg;
  reg                          locked_next;
  reg  [`BCP_WORD_INDEX_W-1:0] word_reg;
  reg  [`BCP_WORD_INDEX_W-1:0] word_next;
  reg                          hunt_valid_reg;
  reg                          hunt_valid_next;
  reg  [`BCP_WORD_INDEX_W-1:0] hunt_count_reg;
  reg  [`BCP_WORD_INDEX_W-1:0] hunt_count_next;
  reg  [       `BCP_CRC_W-1:0] crc_reg;
  reg  [       `BCP_CRC_W-1:0] crc_next;
  reg  [     `BCP_BUNCH_W-1:0] header_reg;
  reg  [     `BCP_BUNCH_W-1:0] header_next;
  reg  [     `BCP_BUNCH_W-1:0] header_inc_reg;
  reg  [     `BCP_BUNCH_W-1:0] header_inc_next;
  reg  [     `BCP_BUNCH_W-1:0] tag_reg;
  reg  [     `BCP_BUNCH_W-1:0] tag_next;
  reg  [     `BCP_BUNCH_W-1:0] tag_inc_reg;
  reg  [     `BCP_BUNCH_W-1:0] tag_inc_next;

  // expected bunch number
  reg                          expect_valid_reg;
  reg                          expect_valid_next;
  reg  [     `BCP_BUNCH_W-1:0] expect_reg;
  reg  [     `BCP_BUNCH_W-1:0] expect_next;
  reg                          mismatch_reg;
  reg                          mismatch_next;

  // per-word events
  reg                          pass;
  reg  [`BCP_WORD_INDEX_W-1:0] pass_word;
  reg                          frame_error;
  reg                          drop_lock;
  reg                          abort_frame;
  reg                          crc_good;
  reg                          crc_error;
  reg                          bcn_error;

  // outputs
  reg                          out_valid_reg;
  reg  [      `BCP_WORD_W-1:0] out_data_reg;
  reg                          out_first_reg;
  reg                          out_last_reg;
  reg                          out_crc_ok_reg;
  reg                          out_bcn_ok_reg;
  reg                          out_abort_reg;
  reg                          out_lock_lost_reg;
  reg                          out_error_reg;

  // counters and register bus
  reg  [          COUNT_W-1:0] crc_errors_reg;
  reg  [          COUNT_W-1:0] bcn_errors_reg;
  reg  [          COUNT_W-1:0] lock_losses_reg;
  reg                          reg_ack_reg;
  reg                          reg_err_reg;
  reg  [  `BCP_REG_DATA_W-1:0] reg_rdata_reg;
  reg                          reg_ack_next;
  reg                          reg_err_next;
  reg  [  `BCP_REG_DATA_W-1:0] reg_rdata_next;
  reg                          counters_clear;

  wire [       `BCP_CRC_W-1:0] crc_step;
  wire                         reg_hit;
  wire                         unused_inputs;

  assign unused_inputs = &{1'b0, s_reg_wdata, s_reg_addr[`BCP_REG_ADDR_W-1:10]};

  function [`BCP_BUNCH_W-1:0] bunch_inc;
    input [`BCP_BUNCH_W-1:0] bunch;
    begin
      if (bunch >= `BCP_BUNCH_LAST) bunch_inc = {`BCP_BUNCH_W{1'b0}};
      else bunch_inc = bunch + 1'b1;
    end
  endfunction

  function [COUNT_W-1:0] count_next;
    input [COUNT_W-1:0] count;
    input event_now;
    input clear;
    begin
      if (clear) count_next = {{(COUNT_W - 1) {1'b0}}, event_now};
      else if (event_now && count != COUNT_MAX) count_next = count + 1'b1;
      else count_next = count;
    end
  endfunction

  // input stage
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_sof_reg   <= 1'b0;
    end else begin
      in_valid_reg <= s_link_valid;
      in_sof_reg   <= s_link_valid & s_link_sof;
    end
  end

  always @(posedge clk) begin
    in_data_reg <= s_link_data;
  end

  bcp_crc32_d64 u_crc (
      .crc_in ((pass_word == FIRST_WORD) ? `BCP_CRC_SEED : crc_reg),
      .data   (in_data_reg),
      .crc_out(crc_step)
  );

  // framing
  always @(*) begin
    locked_next     = locked_reg;
    word_next       = word_reg;
    hunt_valid_next = hunt_valid_reg & ~resync;
    hunt_count_next = hunt_count_reg;
    pass            = 1'b0;
    pass_word       = word_reg;
    frame_error     = 1'b0;
    drop_lock       = 1'b0;
    abort_frame     = 1'b0;

    if (resync && locked_reg) begin
      drop_lock   = 1'b1;
      abort_frame = (word_reg != FIRST_WORD);
      locked_next = 1'b0;
    end

    if (in_valid_reg) begin
      if (locked_reg && !resync) begin
        if (in_sof_reg == (word_reg == FIRST_WORD)) begin
          pass      = 1'b1;
          word_next = (word_reg == LAST_WORD) ? FIRST_WORD : word_reg + 1'b1;
        end else begin
          frame_error     = 1'b1;
          drop_lock       = 1'b1;
          abort_frame     = (word_reg != FIRST_WORD);
          locked_next     = 1'b0;
          hunt_valid_next = in_sof_reg;
          hunt_count_next = 1;
        end
      end else if (in_sof_reg) begin
        if (hunt_valid_next && hunt_count_reg == LOCK_DISTANCE) begin
          pass            = 1'b1;
          pass_word       = FIRST_WORD;
          locked_next     = 1'b1;
          word_next       = FIRST_WORD + 1'b1;
          hunt_valid_next = 1'b0;
        end else begin
          hunt_valid_next = 1'b1;
          hunt_count_next = 1;
        end
      end else if (hunt_valid_next) begin
        if (hunt_count_reg == LOCK_DISTANCE) hunt_valid_next = 1'b0;
        else hunt_count_next = hunt_count_reg + 1'b1;
      end
    end
  end

  // crc, tag and expected bunch number
  always @(*) begin
    crc_next          = crc_reg;
    header_next       = header_reg;
    header_inc_next   = header_inc_reg;
    tag_next          = tag_reg;
    tag_inc_next      = tag_inc_reg;
    expect_valid_next = expect_valid_reg;
    expect_next       = expect_reg;
    mismatch_next     = mismatch_reg;
    crc_good          = ((crc_reg ^ `BCP_CRC_XOROUT) == in_data_reg[`BCP_CRC_W-1:0]);
    crc_error         = 1'b0;
    bcn_error         = 1'b0;

    if (pass && pass_word != LAST_WORD) begin
      crc_next = crc_step;
    end

    if (pass && pass_word == FIRST_WORD) begin
      header_next     = in_data_reg[`BCP_BUNCH_W-1:0];
      header_inc_next = bunch_inc(in_data_reg[`BCP_BUNCH_W-1:0]);
      if (expect_valid_reg && locked_reg) begin
        tag_next     = expect_reg;
        tag_inc_next = bunch_inc(expect_reg);
      end else begin
        tag_next     = in_data_reg[`BCP_BUNCH_W-1:0];
        tag_inc_next = bunch_inc(in_data_reg[`BCP_BUNCH_W-1:0]);
      end
    end

    if (pass && pass_word == LAST_WORD) begin
      if (!crc_good) begin
        crc_error     = 1'b1;
        expect_next   = tag_inc_reg;
        mismatch_next = 1'b0;
      end else if (!expect_valid_reg || header_reg == tag_reg) begin
        expect_valid_next = 1'b1;
        expect_next       = tag_inc_reg;
        mismatch_next     = 1'b0;
      end else begin
        bcn_error = 1'b1;
        if (mismatch_reg) begin
          expect_next   = header_inc_reg;
          mismatch_next = 1'b0;
        end else begin
          expect_next   = tag_inc_reg;
          mismatch_next = 1'b1;
        end
      end
    end

    // a new lock starts without an expected number
    if (drop_lock || (pass && !locked_reg)) begin
      expect_valid_next = 1'b0;
      mismatch_next     = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_reg       <= 1'b0;
      word_reg         <= FIRST_WORD;
      hunt_valid_reg   <= 1'b0;
      hunt_count_reg   <= 1;
      expect_valid_reg <= 1'b0;
      expect_reg       <= {`BCP_BUNCH_W{1'b0}};
      mismatch_reg     <= 1'b0;
      tag_reg          <= {`BCP_BUNCH_W{1'b0}};
    end else begin
      locked_reg       <= locked_next;
      word_reg         <= word_next;
      hunt_valid_reg   <= hunt_valid_next;
      hunt_count_reg   <= hunt_count_next;
      expect_valid_reg <= expect_valid_next;
      expect_reg       <= expect_next;
      mismatch_reg     <= mismatch_next;
      tag_reg          <= tag_next;
    end
  end

  always @(posedge clk) begin
    crc_reg        <= crc_next;
    header_reg     <= header_next;
    header_inc_reg <= header_inc_next;
    tag_inc_reg    <= tag_inc_next;
  end

  // output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg     <= 1'b0;
      out_first_reg     <= 1'b0;
      out_last_reg      <= 1'b0;
      out_crc_ok_reg    <= 1'b0;
      out_bcn_ok_reg    <= 1'b0;
      out_abort_reg     <= 1'b0;
      out_lock_lost_reg <= 1'b0;
      out_error_reg     <= 1'b0;
    end else begin
      out_valid_reg     <= pass;
      out_first_reg     <= pass && pass_word == FIRST_WORD;
      out_last_reg      <= pass && pass_word == LAST_WORD;
      out_crc_ok_reg    <= pass && pass_word == LAST_WORD && crc_good;
      out_bcn_ok_reg    <= pass && pass_word == LAST_WORD && header_reg == tag_reg;
      out_abort_reg     <= abort_frame;
      out_lock_lost_reg <= drop_lock;
      out_error_reg     <= crc_error | bcn_error | frame_error;
    end
  end

  always @(posedge clk) begin
    out_data_reg <= in_data_reg;
  end

  assign m_valid   = out_valid_reg;
  assign m_data    = out_data_reg;
  assign m_first   = out_first_reg;
  assign m_last    = out_last_reg;
  assign m_tag     = tag_reg;
  assign m_crc_ok  = out_crc_ok_reg;
  assign m_bcn_ok  = out_bcn_ok_reg;
  assign m_abort   = out_abort_reg;
  assign locked    = locked_reg;
  assign lock_lost = out_lock_lost_reg;
  assign error     = out_error_reg;

  // register bus
  assign reg_hit   = s_reg_sel && (s_reg_read || s_reg_write) && s_reg_addr[9:4] == LINK_FIELD;

  always @(*) begin
    reg_ack_next   = reg_hit;
    reg_err_next   = 1'b0;
    reg_rdata_next = {`BCP_REG_DATA_W{1'b0}};
    counters_clear = 1'b0;
    if (reg_hit) begin
      case (s_reg_addr[3:0])
        `BCP_RX_STATUS: begin
          reg_err_next = s_reg_write;
          reg_rdata_next = {
            4'b0,
            expect_valid_reg ? expect_reg : {`BCP_BUNCH_W{1'b0}},
            14'b0,
            expect_valid_reg,
            locked_reg
          };
        end
        `BCP_RX_CRC_ERRORS: begin
          reg_err_next   = s_reg_write;
          reg_rdata_next = {16'b0, crc_errors_reg};
        end
        `BCP_RX_BCN_ERRORS: begin
          reg_err_next   = s_reg_write;
          reg_rdata_next = {16'b0, bcn_errors_reg};
        end
        `BCP_RX_LOCK_LOSSES: begin
          reg_err_next   = s_reg_write;
          reg_rdata_next = {16'b0, lock_losses_reg};
        end
        `BCP_RX_CLEAR: begin
          counters_clear = s_reg_write;
        end
        default: begin
          reg_err_next = 1'b1;
        end
      endcase
      if (reg_err_next) reg_rdata_next = {`BCP_REG_DATA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg     <= 1'b0;
      reg_err_reg     <= 1'b0;
      reg_rdata_reg   <= {`BCP_REG_DATA_W{1'b0}};
      crc_errors_reg  <= {COUNT_W{1'b0}};
      bcn_errors_reg  <= {COUNT_W{1'b0}};
      lock_losses_reg <= {COUNT_W{1'b0}};
    end else begin
      reg_ack_reg     <= reg_ack_next;
      reg_err_reg     <= reg_err_next;
      reg_rdata_reg   <= reg_rdata_next;
      crc_errors_reg  <= count_next(crc_errors_reg, crc_error, counters_clear);
      bcn_errors_reg  <= count_next(bcn_errors_reg, bcn_error, counters_clear);
      lock_losses_reg <= count_next(lock_losses_reg, frame_error, counters_clear);
    end
  end

  assign m_reg_ack   = reg_ack_reg;
  assign m_reg_err   = reg_err_reg;
  assign m_reg_rdata = reg_rdata_reg;

endmodule
