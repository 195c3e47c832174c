`include "bcp_defines.vh"

module bcp_readout_pipe (
    input wire clk,
    input wire rst_n,

    input wire                    s_xing_valid,
    input wire [`BCP_BUNCH_W-1:0] s_xing_bunch,
    input wire [  `BCP_SEQ_W-1:0] s_xing_seq,
    input wire                    s_xing_accept,
    input wire [`BCP_EVENT_W-1:0] s_xing_event,
    input wire                    s_xing_commit,

    input wire                         s_aligned_valid,
    input wire [`BCP_WORD_INDEX_W-1:0] s_aligned_index,
    input wire [`BCP_LINKS_DATA_W-1:0] s_aligned_data,
    input wire [     `BCP_BUNCH_W-1:0] s_aligned_bunch,
    input wire [       `BCP_SEQ_W-1:0] s_aligned_seq,
    input wire [      `BCP_LSTS_W-1:0] s_aligned_status,

    input wire                          s_row_valid,
    input wire [    `BCP_NUM_LINKS-1:0] s_row_zeroed,
    input wire [    `BCP_NUM_SLOTS-1:0] s_row_enable,
    input wire [`BCP_MAP_VERSION_W-1:0] s_row_map_version,

    input wire [`BCP_WORD_W-1:0] s_result_data,
    input wire                   s_result_valid,
    input wire                   s_result_sof,
    input wire [ `BCP_SEQ_W-1:0] s_result_seq,

    output wire                        m_acc_valid,
    output wire [    `BCP_EVENT_W-1:0] m_acc_event,
    output wire [    `BCP_BUNCH_W-1:0] m_acc_bunch,
    output wire [`BCP_SLICE_CNT_W-1:0] m_acc_ntower,
    output wire [`BCP_SLICE_CNT_W-1:0] m_acc_nresult,
    input  wire                        s_acc_resp_valid,
    input  wire [      `BCP_EVQ_W-1:0] s_acc_resp_slot,
    input  wire                        s_acc_resp_keep,

    output wire                        m_tcopy_valid,
    output wire [      `BCP_EVQ_W-1:0] m_tcopy_slot,
    output wire [`BCP_SLICE_CNT_W-1:0] m_tcopy_index,
    output wire                        m_tcopy_empty,
    output wire [ `BCP_SLICE_BITS-1:0] m_tcopy_data,
    output wire                        m_rcopy_valid,
    output wire [      `BCP_EVQ_W-1:0] m_rcopy_slot,
    output wire [`BCP_SLICE_CNT_W-1:0] m_rcopy_index,
    output wire                        m_rcopy_empty,
    output wire [   `BCP_ROW_BITS-1:0] m_rcopy_data,
    output wire [`BCP_SLICE_CNT_W-1:0] m_cfg_ntower_active,
    output wire [`BCP_SLICE_CNT_W-1:0] m_cfg_nresult_active,
    output wire [`BCP_SLICE_CNT_W-1:0] m_cfg_ntower_shadow,
    output wire [`BCP_SLICE_CNT_W-1:0] m_cfg_nresult_shadow,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam TOWER_BITS = `BCP_TOWERS_PER_WORD * `BCP_TOWER_W;
  localparam TOWER_WORDS = 8;
  localparam STAGE_LINK_W = `BCP_HEADER_W + TOWER_WORDS * TOWER_BITS + `BCP_CRC_W + `BCP_LST_W;
  localparam ROWS_W = `BCP_NUM_LINKS * `BCP_ROW_BITS;

  // readout settings
  reg     [            `BCP_OFFSET_W-1:0] tower_offset_reg;
  reg     [            `BCP_OFFSET_W-1:0] result_offset_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] tower_slices_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] result_slices_reg;
  reg     [            `BCP_OFFSET_W-1:0] tower_offset_active_reg;
  reg     [            `BCP_OFFSET_W-1:0] result_offset_active_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] tower_slices_active_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] result_slices_active_reg;

  // register bus
  reg                                     reg_ack_reg;
  reg                                     reg_err_reg;
  reg     [          `BCP_REG_DATA_W-1:0] reg_rdata_reg;
  reg                                     reg_err_next;
  reg     [          `BCP_REG_DATA_W-1:0] reg_rdata_next;
  wire                                    reg_request;
  wire                                    slices_value_ok;

  // accepts
  reg                                     record_accept_reg;
  reg     [               `BCP_SEQ_W-1:0] record_seq_reg;
  reg     [             `BCP_BUNCH_W-1:0] record_bunch_reg;
  reg     [             `BCP_EVENT_W-1:0] record_event_reg;
  reg                                     acc_valid_reg;
  reg     [             `BCP_EVENT_W-1:0] acc_event_reg;
  reg     [             `BCP_BUNCH_W-1:0] acc_bunch_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] acc_ntower_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] acc_nresult_reg;
  reg     [               `BCP_SEQ_W-1:0] acc_tower_first_reg;
  reg     [               `BCP_SEQ_W-1:0] acc_result_first_reg;
  wire                                    acc_kept;

  // tower staging
  reg     [             STAGE_LINK_W-1:0] stage_link_reg           [0:`BCP_NUM_LINKS-1];
  reg     [               `BCP_SEQ_W-1:0] stage_seq_reg;
  reg     [             `BCP_BUNCH_W-1:0] stage_bunch_reg;
  reg     [                   ROWS_W-1:0] tower_row;

  // result staging
  reg     [`BCP_ROW_BITS-`BCP_WORD_W-1:0] result_stage_reg;
  reg     [        `BCP_WORD_INDEX_W-1:0] result_index_reg;
  wire                                    result_last;

  integer                                 link;
  integer                                 word;

  // register access
  assign reg_request     = s_reg_sel && (s_reg_write || s_reg_read);
  assign slices_value_ok = (s_reg_wdata >= 1) && (s_reg_wdata <= `BCP_MAX_SLICES);

  always @(*) begin
    reg_err_next   = 1'b0;
    reg_rdata_next = {`BCP_REG_DATA_W{1'b0}};
    case ({
      s_reg_addr, 2'b00
    })
      `BCP_ADDR_RO_TOWER_OFFSET:  reg_rdata_next[`BCP_OFFSET_W-1:0] = tower_offset_reg;
      `BCP_ADDR_RO_RESULT_OFFSET: reg_rdata_next[`BCP_OFFSET_W-1:0] = result_offset_reg;
      `BCP_ADDR_RO_TOWER_SLICES: begin
        reg_rdata_next[`BCP_SLICE_CNT_W-1:0] = tower_slices_reg;
        reg_err_next = s_reg_write && !slices_value_ok;
      end
      `BCP_ADDR_RO_RESULT_SLICES: begin
        reg_rdata_next[`BCP_SLICE_CNT_W-1:0] = result_slices_reg;
        reg_err_next = s_reg_write && !slices_value_ok;
      end
      `BCP_ADDR_RO_PIPE_STATUS: begin
        reg_rdata_next[7:0]   = tower_offset_active_reg;
        reg_rdata_next[15:8]  = result_offset_active_reg;
        reg_rdata_next[18:16] = tower_slices_active_reg;
        reg_rdata_next[22:20] = result_slices_active_reg;
        reg_err_next          = s_reg_write;
      end
      default:                    reg_err_next = 1'b1;
    endcase
    if (s_reg_write || reg_err_next) begin
      reg_rdata_next = {`BCP_REG_DATA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg              <= 1'b0;
      reg_err_reg              <= 1'b0;
      reg_rdata_reg            <= {`BCP_REG_DATA_W{1'b0}};
      tower_offset_reg         <= {`BCP_OFFSET_W{1'b0}};
      result_offset_reg        <= {`BCP_OFFSET_W{1'b0}};
      tower_slices_reg         <= 3'd1;
      result_slices_reg        <= 3'd1;
      tower_offset_active_reg  <= {`BCP_OFFSET_W{1'b0}};
      result_offset_active_reg <= {`BCP_OFFSET_W{1'b0}};
      tower_slices_active_reg  <= 3'd1;
      result_slices_active_reg <= 3'd1;
    end else begin
      reg_ack_reg   <= reg_request;
      reg_err_reg   <= reg_request && reg_err_next;
      reg_rdata_reg <= reg_request ? reg_rdata_next : {`BCP_REG_DATA_W{1'b0}};
      if (reg_request && s_reg_write && !reg_err_next) begin
        case ({
          s_reg_addr, 2'b00
        })
          `BCP_ADDR_RO_TOWER_OFFSET: tower_offset_reg <= s_reg_wdata[`BCP_OFFSET_W-1:0];
          `BCP_ADDR_RO_RESULT_OFFSET: result_offset_reg <= s_reg_wdata[`BCP_OFFSET_W-1:0];
          `BCP_ADDR_RO_TOWER_SLICES: tower_slices_reg <= s_reg_wdata[`BCP_SLICE_CNT_W-1:0];
          `BCP_ADDR_RO_RESULT_SLICES: result_slices_reg <= s_reg_wdata[`BCP_SLICE_CNT_W-1:0];
          default: ;
        endcase
      end

      // commit from the target record on
      if (s_xing_valid && s_xing_commit) begin
        tower_offset_active_reg  <= tower_offset_reg;
        result_offset_active_reg <= result_offset_reg;
        tower_slices_active_reg  <= tower_slices_reg;
        result_slices_active_reg <= result_slices_reg;
      end
    end
  end

  assign m_reg_ack = reg_ack_reg;
  assign m_reg_err = reg_err_reg;
  assign m_reg_rdata = reg_rdata_reg;

  assign m_cfg_ntower_active = tower_slices_active_reg;
  assign m_cfg_nresult_active = result_slices_active_reg;
  assign m_cfg_ntower_shadow = tower_slices_reg;
  assign m_cfg_nresult_shadow = result_slices_reg;

  // accept decided two cycles after its record, with the settings the record left active
  always @(posedge clk) begin
    if (!rst_n) begin
      record_accept_reg <= 1'b0;
      acc_valid_reg     <= 1'b0;
    end else begin
      record_accept_reg <= s_xing_valid && s_xing_accept;
      acc_valid_reg     <= record_accept_reg;
    end
  end

  always @(posedge clk) begin
    if (s_xing_valid) begin
      record_seq_reg   <= s_xing_seq;
      record_bunch_reg <= s_xing_bunch;
      record_event_reg <= s_xing_event;
    end
    if (record_accept_reg) begin
      acc_event_reg <= record_event_reg;
      acc_bunch_reg <= record_bunch_reg;
      acc_ntower_reg <= tower_slices_active_reg;
      acc_nresult_reg <= result_slices_active_reg;
      acc_tower_first_reg  <= record_seq_reg - {{(`BCP_SEQ_W - `BCP_OFFSET_W) {1'b0}}, tower_offset_active_reg};
      acc_result_first_reg <= record_seq_reg - {{(`BCP_SEQ_W - `BCP_OFFSET_W) {1'b0}}, result_offset_active_reg};
    end
  end

  assign m_acc_valid   = acc_valid_reg;
  assign m_acc_event   = acc_event_reg;
  assign m_acc_bunch   = acc_bunch_reg;
  assign m_acc_ntower  = acc_ntower_reg;
  assign m_acc_nresult = acc_nresult_reg;
  assign acc_kept      = s_acc_resp_valid && s_acc_resp_keep;

  // tower staging from the aligned words
  always @(posedge clk) begin
    if (s_aligned_valid) begin
      for (link = 0; link < `BCP_NUM_LINKS; link = link + 1) begin
        if (s_aligned_index == 0) begin
          stage_link_reg[link][0+:`BCP_HEADER_W] <= s_aligned_data[link*`BCP_WORD_W+:`BCP_HEADER_W];
        end
        for (word = 1; word <= TOWER_WORDS; word = word + 1) begin
          if (s_aligned_index == word[`BCP_WORD_INDEX_W-1:0]) begin
            stage_link_reg[link][`BCP_HEADER_W+(word-1)*TOWER_BITS+:TOWER_BITS] <=
                s_aligned_data[link*`BCP_WORD_W+:TOWER_BITS];
          end
        end
        if (s_aligned_index == `BCP_WORDS_PER_XING - 1) begin
          stage_link_reg[link][`BCP_HEADER_W+TOWER_WORDS*TOWER_BITS+:`BCP_CRC_W+`BCP_LST_W] <= {
            s_aligned_status[link*`BCP_LST_W+:`BCP_LST_W],
            s_aligned_data[link*`BCP_WORD_W+:`BCP_CRC_W]
          };
        end
      end
      if (s_aligned_index == `BCP_WORDS_PER_XING - 1) begin
        stage_seq_reg   <= s_aligned_seq;
        stage_bunch_reg <= s_aligned_bunch;
      end
    end
  end

  // tower rows, completed by the mapper's row record
  always @(*) begin
    tower_row = {ROWS_W{1'b0}};
    for (link = 0; link < `BCP_NUM_LINKS; link = link + 1) begin
      tower_row[link*`BCP_ROW_BITS+:`BCP_WORD_W] = {
        s_row_enable[link*`BCP_SLOTS_PER_LINK+:`BCP_SLOTS_PER_LINK],
        stage_link_reg[link][0+:`BCP_HEADER_W]
      };
      for (word = 1; word <= TOWER_WORDS; word = word + 1) begin
        tower_row[link*`BCP_ROW_BITS+word*`BCP_WORD_W+:TOWER_BITS] =
            stage_link_reg[link][`BCP_HEADER_W+(word-1)*TOWER_BITS+:TOWER_BITS];
      end
      tower_row[link*`BCP_ROW_BITS+9*`BCP_WORD_W+:`BCP_CRC_W] =
          stage_link_reg[link][`BCP_HEADER_W+TOWER_WORDS*TOWER_BITS+:`BCP_CRC_W];
      tower_row[link*`BCP_ROW_BITS+9*`BCP_WORD_W+32+:`BCP_LST_W] = {
        s_row_zeroed[link],
        stage_link_reg[link][`BCP_HEADER_W+TOWER_WORDS*TOWER_BITS+`BCP_CRC_W+:`BCP_LST_W-1]
      };
      tower_row[link*`BCP_ROW_BITS+9*`BCP_WORD_W+40+:`BCP_BUNCH_W] = stage_bunch_reg;
      tower_row[link*`BCP_ROW_BITS+9*`BCP_WORD_W+52+:`BCP_MAP_VERSION_W] = s_row_map_version;
    end
  end

  // result staging from the result frame
  always @(posedge clk) begin
    if (!rst_n) begin
      result_index_reg <= {`BCP_WORD_INDEX_W{1'b0}};
    end else if (s_result_valid) begin
      result_index_reg <= s_result_sof ? 4'd1 : result_index_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s_result_valid) begin
      if (s_result_sof) begin
        result_stage_reg[0+:`BCP_WORD_W] <= s_result_data;
      end else begin
        for (word = 1; word < `BCP_WORDS_PER_XING - 1; word = word + 1) begin
          if (result_index_reg == word[`BCP_WORD_INDEX_W-1:0]) begin
            result_stage_reg[word*`BCP_WORD_W+:`BCP_WORD_W] <= s_result_data;
          end
        end
      end
    end
  end

  assign result_last = s_result_valid && !s_result_sof &&
                       (result_index_reg == `BCP_WORDS_PER_XING - 1);

  bcp_readout_pipe_copy #(
      .MEMS(`BCP_NUM_LINKS)
  ) u_tower_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (s_row_valid),
      .wr_seq      (stage_seq_reg),
      .wr_data     (tower_row),
      .acc_valid   (acc_kept),
      .acc_slot    (s_acc_resp_slot),
      .acc_first   (acc_tower_first_reg),
      .acc_count   (acc_ntower_reg),
      .m_copy_valid(m_tcopy_valid),
      .m_copy_slot (m_tcopy_slot),
      .m_copy_index(m_tcopy_index),
      .m_copy_empty(m_tcopy_empty),
      .m_copy_data (m_tcopy_data)
  );

  bcp_readout_pipe_copy #(
      .MEMS(1)
  ) u_result_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (result_last),
      .wr_seq      (s_result_seq),
      .wr_data     ({s_result_data, result_stage_reg}),
      .acc_valid   (acc_kept),
      .acc_slot    (s_acc_resp_slot),
      .acc_first   (acc_result_first_reg),
      .acc_count   (acc_nresult_reg),
      .m_copy_valid(m_rcopy_valid),
      .m_copy_slot (m_rcopy_slot),
      .m_copy_index(m_rcopy_index),
      .m_copy_empty(m_rcopy_empty),
      .m_copy_data (m_rcopy_data)
  );

endmodule
