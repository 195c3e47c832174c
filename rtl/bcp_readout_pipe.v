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

    input wire [`BCP_STRIP_LINKS_DATA_W-1:0] s_aligned_strip_data,
    input wire [      `BCP_STRIP_LSTS_W-1:0] s_aligned_strip_status,

    input wire                          s_row_valid,
    input wire [    `BCP_NUM_LINKS-1:0] s_row_zeroed,
    input wire [    `BCP_NUM_SLOTS-1:0] s_row_enable,
    input wire [`BCP_MAP_VERSION_W-1:0] s_row_map_version,

    input wire                             s_strip_row_valid,
    input wire [ `BCP_NUM_STRIP_LINKS-1:0] s_strip_row_zeroed,
    input wire [`BCP_NUM_STRIP_GROUPS-1:0] s_strip_row_enable,
    input wire [   `BCP_MAP_VERSION_W-1:0] s_strip_row_map_version,

    input wire [`BCP_WORD_W-1:0] s_result_data,
    input wire                   s_result_valid,
    input wire                   s_result_sof,
    input wire [ `BCP_SEQ_W-1:0] s_result_seq,

    input wire [`BCP_WORD_W-1:0] s_jet_data,
    input wire                   s_jet_valid,
    input wire                   s_jet_sof,

    input wire [`BCP_WORD_W-1:0] s_side_data,
    input wire                   s_side_valid,
    input wire                   s_side_sof,
    input wire [ `BCP_SEQ_W-1:0] s_side_seq,

    output wire                        m_acc_valid,
    output wire [    `BCP_EVENT_W-1:0] m_acc_event,
    output wire [    `BCP_BUNCH_W-1:0] m_acc_bunch,
    output wire [`BCP_SLICE_CNT_W-1:0] m_acc_ntower,
    output wire [`BCP_SLICE_CNT_W-1:0] m_acc_nstrip,
    output wire [`BCP_SLICE_CNT_W-1:0] m_acc_nresult,
    output wire [`BCP_SLICE_CNT_W-1:0] m_acc_njet,
    output wire [`BCP_SLICE_CNT_W-1:0] m_acc_nside,
    input  wire                        s_acc_resp_valid,
    input  wire [      `BCP_EVQ_W-1:0] s_acc_resp_slot,
    input  wire                        s_acc_resp_keep,

    output wire                             m_tcopy_valid,
    output wire [           `BCP_EVQ_W-1:0] m_tcopy_slot,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_tcopy_index,
    output wire                             m_tcopy_empty,
    output wire [      `BCP_SLICE_BITS-1:0] m_tcopy_data,
    output wire                             m_scopy_valid,
    output wire [           `BCP_EVQ_W-1:0] m_scopy_slot,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_scopy_index,
    output wire                             m_scopy_empty,
    output wire [`BCP_STRIP_SLICE_BITS-1:0] m_scopy_data,
    output wire                             m_rcopy_valid,
    output wire [           `BCP_EVQ_W-1:0] m_rcopy_slot,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_rcopy_index,
    output wire                             m_rcopy_empty,
    output wire [        `BCP_ROW_BITS-1:0] m_rcopy_data,
    output wire                             m_jcopy_valid,
    output wire [           `BCP_EVQ_W-1:0] m_jcopy_slot,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_jcopy_index,
    output wire                             m_jcopy_empty,
    output wire [  `BCP_JET_SLICE_BITS-1:0] m_jcopy_data,
    output wire                             m_xcopy_valid,
    output wire [           `BCP_EVQ_W-1:0] m_xcopy_slot,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_xcopy_index,
    output wire                             m_xcopy_empty,
    output wire [   `BCP_SIDE_ROW_BITS-1:0] m_xcopy_data,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_cfg_ntower_active,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_cfg_nresult_active,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_cfg_ntower_shadow,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_cfg_nresult_shadow,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_cfg_njet_active,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_cfg_njet_shadow,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_cfg_nstrip_active,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_cfg_nstrip_shadow,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_cfg_nside_active,
    output wire [     `BCP_SLICE_CNT_W-1:0] m_cfg_nside_shadow,
    output wire                             m_cfg_side_too_many,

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
  localparam STRIP_WORDS = 8;
  localparam STRIP_BITS = STRIP_WORDS * `BCP_WORD_W;
  localparam GROUPS_PER_LINK = `BCP_NUM_STRIP_GROUPS / `BCP_NUM_STRIP_LINKS;
  localparam STRIP_STAGE_W = `BCP_HEADER_W + STRIP_BITS + `BCP_CRC_W + `BCP_LST_W - 1;
  localparam ROWS = 1 << `BCP_ROW_W;

  // readout settings
  reg     [            `BCP_OFFSET_W-1:0] tower_offset_reg;
  reg     [            `BCP_OFFSET_W-1:0] result_offset_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] tower_slices_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] result_slices_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] jet_slices_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] fine_slices_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] side_slices_reg;
  reg     [            `BCP_OFFSET_W-1:0] tower_offset_active_reg;
  reg     [            `BCP_OFFSET_W-1:0] result_offset_active_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] tower_slices_active_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] result_slices_active_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] jet_slices_active_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] fine_slices_active_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] side_slices_active_reg;

  // register bus
  reg                                     reg_ack_reg;
  reg                                     reg_err_reg;
  reg     [          `BCP_REG_DATA_W-1:0] reg_rdata_reg;
  reg                                     reg_err_next;
  reg     [          `BCP_REG_DATA_W-1:0] reg_rdata_next;
  wire                                    reg_request;
  wire                                    slices_value_ok;
  wire                                    optional_slices_value_ok;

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
  reg     [         `BCP_SLICE_CNT_W-1:0] acc_njet_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] acc_nstrip_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] acc_nside_reg;
  reg     [               `BCP_SEQ_W-1:0] acc_tower_first_reg;
  reg     [               `BCP_SEQ_W-1:0] acc_result_first_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] acc_tower_void_reg;
  reg     [         `BCP_SLICE_CNT_W-1:0] acc_result_void_reg;
  reg                                     first_seen_reg;
  reg                                     early_reg;
  reg     [               `BCP_SEQ_W-1:0] first_seq_reg;
  reg     [               `BCP_SEQ_W-1:0] first_distance;
  reg     [               `BCP_SEQ_W-1:0] tower_lead;
  reg     [               `BCP_SEQ_W-1:0] result_lead;
  reg     [         `BCP_SLICE_CNT_W-1:0] tower_void;
  reg     [         `BCP_SLICE_CNT_W-1:0] result_void;
  wire                                    acc_kept;

  // tower staging
  reg     [             STAGE_LINK_W-1:0] stage_link_reg           [      0:`BCP_NUM_LINKS-1];
  reg     [               `BCP_SEQ_W-1:0] stage_seq_reg;
  reg     [             `BCP_BUNCH_W-1:0] stage_bunch_reg;
  reg     [                   ROWS_W-1:0] tower_row;

  // strip staging, the status byte without ZEROED
  reg     [            STRIP_STAGE_W-1:0] stage_strip_reg          [0:`BCP_NUM_STRIP_LINKS-1];
  reg     [    `BCP_STRIP_SLICE_BITS-1:0] strip_row;

  // result staging
  reg     [`BCP_ROW_BITS-`BCP_WORD_W-1:0] result_stage_reg;
  reg     [        `BCP_WORD_INDEX_W-1:0] result_index_reg;
  wire                                    result_last;

  // jet staging, words 0 to 5 of the jet frame
  reg     [      `BCP_JET_SLICE_BITS-1:0] jet_stage_reg;
  reg     [        `BCP_WORD_INDEX_W-1:0] jet_index_reg;

  // side staging, words 0 to 8 of the side frame
  wire    [       `BCP_SIDE_ROW_BITS-1:0] side_stage;
  wire                                    side_last;

  // pipeline memory ports
  wire    [                          1:0] tower_ram_en;
  wire    [               `BCP_ROW_W-1:0] tower_ram_addr;
  wire    [                          1:0] tower_copy_valid;
  wire    [                          1:0] result_ram_en;
  wire    [               `BCP_ROW_W-1:0] result_ram_addr;
  wire    [                          1:0] result_copy_valid;
  wire                                    side_ram_en;
  wire    [               `BCP_ROW_W-1:0] side_ram_addr;

  integer                                 link;
  integer                                 word;

  // register access
  assign reg_request              = s_reg_sel && (s_reg_write || s_reg_read);
  assign slices_value_ok          = (s_reg_wdata >= 1) && (s_reg_wdata <= `BCP_MAX_SLICES);
  assign optional_slices_value_ok = s_reg_wdata <= `BCP_MAX_SLICES;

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
        reg_rdata_next[26:24] = jet_slices_active_reg;
        reg_rdata_next[30:28] = fine_slices_active_reg;
        reg_err_next          = s_reg_write;
      end
      `BCP_ADDR_RO_JET_SLICES: begin
        reg_rdata_next[`BCP_SLICE_CNT_W-1:0] = jet_slices_reg;
        reg_err_next = s_reg_write && !optional_slices_value_ok;
      end
      `BCP_ADDR_RO_FINE_SLICES: begin
        reg_rdata_next[`BCP_SLICE_CNT_W-1:0] = fine_slices_reg;
        reg_err_next = s_reg_write && !optional_slices_value_ok;
      end
      `BCP_ADDR_RO_SIDE_SLICES: begin
        reg_rdata_next[`BCP_SLICE_CNT_W-1:0] = side_slices_reg;
        reg_err_next = s_reg_write && !optional_slices_value_ok;
      end
      `BCP_ADDR_RO_SIDE_PIPE_STATUS: begin
        reg_rdata_next[`BCP_SLICE_CNT_W-1:0] = side_slices_active_reg;
        reg_err_next = s_reg_write;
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
      jet_slices_reg           <= 3'd0;
      fine_slices_reg          <= 3'd0;
      side_slices_reg          <= 3'd0;
      tower_offset_active_reg  <= {`BCP_OFFSET_W{1'b0}};
      result_offset_active_reg <= {`BCP_OFFSET_W{1'b0}};
      tower_slices_active_reg  <= 3'd1;
      result_slices_active_reg <= 3'd1;
      jet_slices_active_reg    <= 3'd0;
      fine_slices_active_reg   <= 3'd0;
      side_slices_active_reg   <= 3'd0;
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
          `BCP_ADDR_RO_JET_SLICES: jet_slices_reg <= s_reg_wdata[`BCP_SLICE_CNT_W-1:0];
          `BCP_ADDR_RO_FINE_SLICES: fine_slices_reg <= s_reg_wdata[`BCP_SLICE_CNT_W-1:0];
          `BCP_ADDR_RO_SIDE_SLICES: side_slices_reg <= s_reg_wdata[`BCP_SLICE_CNT_W-1:0];
          default: ;
        endcase
      end

      // commit from the target record on
      if (s_xing_valid && s_xing_commit) begin
        tower_offset_active_reg  <= tower_offset_reg;
        result_offset_active_reg <= result_offset_reg;
        tower_slices_active_reg  <= tower_slices_reg;
        result_slices_active_reg <= result_slices_reg;
        jet_slices_active_reg    <= jet_slices_reg;
        fine_slices_active_reg   <= fine_slices_reg;
        side_slices_active_reg   <= side_slices_reg;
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
  assign m_cfg_njet_active = jet_slices_active_reg;
  assign m_cfg_njet_shadow = jet_slices_reg;
  assign m_cfg_nstrip_active = fine_slices_active_reg;
  assign m_cfg_nstrip_shadow = fine_slices_reg;
  assign m_cfg_nside_active = side_slices_active_reg;
  assign m_cfg_nside_shadow = side_slices_reg;
  assign m_cfg_side_too_many = side_slices_reg > result_slices_reg;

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

  // first local crossing since reset
  always @(*) begin
    first_distance = s_xing_seq - first_seq_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_seen_reg <= 1'b0;
      early_reg      <= 1'b1;
    end else if (s_xing_valid) begin
      first_seen_reg <= 1'b1;
      if (first_seen_reg && first_distance >= ROWS) begin
        early_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_xing_valid && !first_seen_reg) begin
      first_seq_reg <= s_xing_seq;
    end
  end

  // slices of crossings before the first local crossing are empty and go out
  // without a read. They cannot wait for the first row write like unsettled
  // slices, because their rows are reused by the crossings just after reset.
  always @(*) begin
    tower_lead = first_seq_reg - record_seq_reg +
        {{(`BCP_SEQ_W - `BCP_OFFSET_W) {1'b0}}, tower_offset_active_reg};
    result_lead = first_seq_reg - record_seq_reg +
        {{(`BCP_SEQ_W - `BCP_OFFSET_W) {1'b0}}, result_offset_active_reg};
    tower_void = {`BCP_SLICE_CNT_W{1'b0}};
    result_void = {`BCP_SLICE_CNT_W{1'b0}};
    if (early_reg && tower_lead < ROWS) begin
      tower_void = (tower_lead > `BCP_MAX_SLICES) ? `BCP_MAX_SLICES : tower_lead[`BCP_SLICE_CNT_W-1:0];
    end
    if (early_reg && result_lead < ROWS) begin
      result_void = (result_lead > `BCP_MAX_SLICES) ? `BCP_MAX_SLICES :
          result_lead[`BCP_SLICE_CNT_W-1:0];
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
      acc_njet_reg <= jet_slices_active_reg;
      acc_nstrip_reg <= fine_slices_active_reg;
      acc_nside_reg <= side_slices_active_reg;
      acc_tower_first_reg  <= record_seq_reg - {{(`BCP_SEQ_W - `BCP_OFFSET_W) {1'b0}}, tower_offset_active_reg};
      acc_result_first_reg <= record_seq_reg - {{(`BCP_SEQ_W - `BCP_OFFSET_W) {1'b0}}, result_offset_active_reg};
      acc_tower_void_reg <= tower_void;
      acc_result_void_reg <= result_void;
    end
  end

  assign m_acc_valid   = acc_valid_reg;
  assign m_acc_event   = acc_event_reg;
  assign m_acc_bunch   = acc_bunch_reg;
  assign m_acc_ntower  = acc_ntower_reg;
  assign m_acc_nresult = acc_nresult_reg;
  assign m_acc_njet    = acc_njet_reg;
  assign m_acc_nstrip  = acc_nstrip_reg;
  assign m_acc_nside   = acc_nside_reg;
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

  // strip staging from the aligned strip words
  always @(posedge clk) begin
    if (s_aligned_valid) begin
      for (link = 0; link < `BCP_NUM_STRIP_LINKS; link = link + 1) begin
        if (s_aligned_index == 0) begin
          stage_strip_reg[link][0+:`BCP_HEADER_W] <=
              s_aligned_strip_data[link*`BCP_WORD_W+:`BCP_HEADER_W];
        end
        for (word = 1; word <= STRIP_WORDS; word = word + 1) begin
          if (s_aligned_index == word[`BCP_WORD_INDEX_W-1:0]) begin
            stage_strip_reg[link][`BCP_HEADER_W+(word-1)*`BCP_WORD_W+:`BCP_WORD_W] <=
                s_aligned_strip_data[link*`BCP_WORD_W+:`BCP_WORD_W];
          end
        end
        if (s_aligned_index == `BCP_WORDS_PER_XING - 1) begin
          stage_strip_reg[link][`BCP_HEADER_W+STRIP_BITS+:`BCP_CRC_W+`BCP_LST_W-1] <= {
            s_aligned_strip_status[link*`BCP_LST_W+:`BCP_LST_W-1],
            s_aligned_strip_data[link*`BCP_WORD_W+:`BCP_CRC_W]
          };
        end
      end
    end
  end

  // strip rows, completed by the strip mapper's row record
  always @(*) begin
    strip_row = {`BCP_STRIP_SLICE_BITS{1'b0}};
    for (link = 0; link < `BCP_NUM_STRIP_LINKS; link = link + 1) begin
      strip_row[link*`BCP_ROW_BITS+:`BCP_HEADER_W+GROUPS_PER_LINK] = {
        s_strip_row_enable[link*GROUPS_PER_LINK+:GROUPS_PER_LINK],
        stage_strip_reg[link][0+:`BCP_HEADER_W]
      };
      strip_row[link*`BCP_ROW_BITS+`BCP_WORD_W+:STRIP_BITS] =
          stage_strip_reg[link][`BCP_HEADER_W+:STRIP_BITS];
      strip_row[link*`BCP_ROW_BITS+9*`BCP_WORD_W+:`BCP_CRC_W] =
          stage_strip_reg[link][`BCP_HEADER_W+STRIP_BITS+:`BCP_CRC_W];
      strip_row[link*`BCP_ROW_BITS+9*`BCP_WORD_W+32+:`BCP_LST_W] = {
        s_strip_row_zeroed[link],
        stage_strip_reg[link][`BCP_HEADER_W+STRIP_BITS+`BCP_CRC_W+:`BCP_LST_W-1]
      };
      strip_row[link*`BCP_ROW_BITS+9*`BCP_WORD_W+40+:`BCP_BUNCH_W] = stage_bunch_reg;
      strip_row[link*`BCP_ROW_BITS+9*`BCP_WORD_W+52+:`BCP_MAP_VERSION_W] = s_strip_row_map_version;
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

  // jet staging from the formatter's jet port; the jet row is written with the result row
  always @(posedge clk) begin
    if (!rst_n) begin
      jet_index_reg <= {`BCP_WORD_INDEX_W{1'b0}};
    end else if (s_jet_valid) begin
      jet_index_reg <= s_jet_sof ? 4'd1 : jet_index_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s_jet_valid) begin
      if (s_jet_sof) begin
        jet_stage_reg[0+:`BCP_WORD_W] <= s_jet_data;
      end else begin
        for (word = 1; word < `BCP_JET_SLICE_WORDS; word = word + 1) begin
          if (jet_index_reg == word[`BCP_WORD_INDEX_W-1:0]) begin
            jet_stage_reg[word*`BCP_WORD_W+:`BCP_WORD_W] <= s_jet_data;
          end
        end
      end
    end
  end

  // side staging from the side frame; the side row is written with word 9
  bcp_readout_pipe_side u_side (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_side_valid),
      .s_sof  (s_side_sof),
      .s_data (s_side_data),
      .m_row  (side_stage),
      .m_last (side_last)
  );

  // tower slice k and then strip slice k, one copy cycle each
  bcp_readout_pipe_copy #(
      .LANES (2),
      .SERIAL(1)
  ) u_tower_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (s_row_valid),
      .wr_seq      (stage_seq_reg),
      .acc_valid   (acc_kept),
      .acc_slot    (s_acc_resp_slot),
      .acc_first   (acc_tower_first_reg),
      .acc_count   ({acc_nstrip_reg, acc_ntower_reg}),
      .acc_void    (acc_tower_void_reg),
      .ram_en      (tower_ram_en),
      .ram_addr    (tower_ram_addr),
      .m_copy_valid(tower_copy_valid),
      .m_copy_slot (m_tcopy_slot),
      .m_copy_index(m_tcopy_index),
      .m_copy_empty(m_tcopy_empty)
  );

  assign m_tcopy_valid = tower_copy_valid[0];
  assign m_scopy_valid = tower_copy_valid[1];
  assign m_scopy_slot  = m_tcopy_slot;
  assign m_scopy_index = m_tcopy_index;
  assign m_scopy_empty = m_tcopy_empty;

  // result slice k and jet slice k are read in the same cycle
  bcp_readout_pipe_copy #(
      .LANES(2)
  ) u_result_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (result_last),
      .wr_seq      (s_result_seq),
      .acc_valid   (acc_kept),
      .acc_slot    (s_acc_resp_slot),
      .acc_first   (acc_result_first_reg),
      .acc_count   ({acc_njet_reg, acc_nresult_reg}),
      .acc_void    (acc_result_void_reg),
      .ram_en      (result_ram_en),
      .ram_addr    (result_ram_addr),
      .m_copy_valid(result_copy_valid),
      .m_copy_slot (m_rcopy_slot),
      .m_copy_index(m_rcopy_index),
      .m_copy_empty(m_rcopy_empty)
  );

  assign m_rcopy_valid = result_copy_valid[0];
  assign m_jcopy_valid = result_copy_valid[1];
  assign m_jcopy_slot  = m_rcopy_slot;
  assign m_jcopy_index = m_rcopy_index;
  assign m_jcopy_empty = m_rcopy_empty;

  // Side slice k belongs to the crossing of result slice k, but its row is
  // written up to 526 cycles later, so a third engine keeps the side rows'
  // own written flags and a deferred queue of its own.
  bcp_readout_pipe_copy #(
      .LANES(1)
  ) u_side_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_valid    (side_last),
      .wr_seq      (s_side_seq),
      .acc_valid   (acc_kept),
      .acc_slot    (s_acc_resp_slot),
      .acc_first   (acc_result_first_reg),
      .acc_count   (acc_nside_reg),
      .acc_void    (acc_result_void_reg),
      .ram_en      (side_ram_en),
      .ram_addr    (side_ram_addr),
      .m_copy_valid(m_xcopy_valid),
      .m_copy_slot (m_xcopy_slot),
      .m_copy_index(m_xcopy_index),
      .m_copy_empty(m_xcopy_empty)
  );

  // pipeline memories: one per tower and strip link, the results, the jets and the side frames
  genvar link_mem;
  generate
    for (link_mem = 0; link_mem < `BCP_NUM_LINKS; link_mem = link_mem + 1) begin : g_tower_mem
      bcp_ram_1p #(
          .WIDTH (`BCP_ROW_BITS),
          .DEPTH (ROWS),
          .ADDR_W(`BCP_ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (tower_ram_en[0]),
          .we   (s_row_valid),
          .addr (tower_ram_addr),
          .wdata(tower_row[link_mem*`BCP_ROW_BITS+:`BCP_ROW_BITS]),
          .rdata(m_tcopy_data[link_mem*`BCP_ROW_BITS+:`BCP_ROW_BITS])
      );
    end

    for (link_mem = 0; link_mem < `BCP_NUM_STRIP_LINKS; link_mem = link_mem + 1) begin : g_strip_mem
      bcp_ram_1p #(
          .WIDTH (`BCP_ROW_BITS),
          .DEPTH (ROWS),
          .ADDR_W(`BCP_ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (tower_ram_en[1]),
          .we   (s_strip_row_valid),
          .addr (tower_ram_addr),
          .wdata(strip_row[link_mem*`BCP_ROW_BITS+:`BCP_ROW_BITS]),
          .rdata(m_scopy_data[link_mem*`BCP_ROW_BITS+:`BCP_ROW_BITS])
      );
    end
  endgenerate

  bcp_ram_1p #(
      .WIDTH (`BCP_ROW_BITS),
      .DEPTH (ROWS),
      .ADDR_W(`BCP_ROW_W)
  ) u_result_ram (
      .clk  (clk),
      .en   (result_ram_en[0]),
      .we   (result_last),
      .addr (result_ram_addr),
      .wdata({s_result_data, result_stage_reg}),
      .rdata(m_rcopy_data)
  );

  bcp_ram_1p #(
      .WIDTH (`BCP_JET_SLICE_BITS),
      .DEPTH (ROWS),
      .ADDR_W(`BCP_ROW_W)
  ) u_jet_ram (
      .clk  (clk),
      .en   (result_ram_en[1]),
      .we   (result_last),
      .addr (result_ram_addr),
      .wdata(jet_stage_reg),
      .rdata(m_jcopy_data)
  );

  bcp_ram_1p #(
      .WIDTH (`BCP_SIDE_ROW_BITS),
      .DEPTH (ROWS),
      .ADDR_W(`BCP_ROW_W)
  ) u_side_ram (
      .clk  (clk),
      .en   (side_ram_en),
      .we   (side_last),
      .addr (side_ram_addr),
      .wdata(side_stage),
      .rdata(m_xcopy_data)
  );

endmodule
