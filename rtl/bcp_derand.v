`include "bcp_defines.vh"

module bcp_derand #(
    parameter EVQ_DEPTH     = `BCP_EVQ_DEPTH,
    parameter EVQ_ADDR_W    = `BCP_EVQ_W,
    parameter TSTORE_DEPTH  = `BCP_TSTORE_DEPTH,
    parameter TSTORE_ADDR_W = 6,
    parameter RSTORE_DEPTH  = `BCP_RSTORE_DEPTH,
    parameter RSTORE_ADDR_W = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire                        s_acc_valid,
    input  wire [    `BCP_EVENT_W-1:0] s_acc_event,
    input  wire [    `BCP_BUNCH_W-1:0] s_acc_bunch,
    input  wire [`BCP_SLICE_CNT_W-1:0] s_acc_ntower,
    input  wire [`BCP_SLICE_CNT_W-1:0] s_acc_nresult,
    output wire                        m_acc_resp_valid,
    output wire [      `BCP_EVQ_W-1:0] m_acc_resp_slot,
    output wire                        m_acc_resp_keep,

    input wire                        s_tcopy_valid,
    input wire [      `BCP_EVQ_W-1:0] s_tcopy_slot,
    input wire [`BCP_SLICE_CNT_W-1:0] s_tcopy_index,
    input wire                        s_tcopy_empty,
    input wire [ `BCP_SLICE_BITS-1:0] s_tcopy_data,
    input wire                        s_rcopy_valid,
    input wire [      `BCP_EVQ_W-1:0] s_rcopy_slot,
    input wire [`BCP_SLICE_CNT_W-1:0] s_rcopy_index,
    input wire                        s_rcopy_empty,
    input wire [   `BCP_ROW_BITS-1:0] s_rcopy_data,
    input wire [`BCP_SLICE_CNT_W-1:0] s_cfg_ntower_active,
    input wire [`BCP_SLICE_CNT_W-1:0] s_cfg_nresult_active,
    input wire [`BCP_SLICE_CNT_W-1:0] s_cfg_ntower_shadow,
    input wire [`BCP_SLICE_CNT_W-1:0] s_cfg_nresult_shadow,
    input wire                        commit_armed,

    output wire [`BCP_WORD_W-1:0] m_axis_tdata,
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire                   m_axis_tlast,
    output wire                   busy,
    output wire [            1:0] error,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);


  localparam CNT = `BCP_SLICE_CNT_W;
  localparam WORD = `BCP_WORD_W;
  localparam TOWER_BITS = `BCP_TOWERS_PER_WORD * `BCP_TOWER_W;
  localparam PAIR_BITS = 2 * TOWER_BITS;
  localparam TILE_BITS = 4 * TOWER_BITS;
  localparam TILES = 2 * `BCP_NUM_LINKS;
  localparam PAIRS = 2 * TILES;
  localparam PAIR_IDX_W = 6;
  localparam STATUS_BITS = 4 * WORD;
  localparam INFO_BITS = STATUS_BITS + `BCP_NUM_SLOTS;
  localparam ACC_TOWERS = 18;
  localparam ACC_BITS = ACC_TOWERS * `BCP_TOWER_W;
  localparam DESC_W = 2 + 2 * CNT + `BCP_BUNCH_W + `BCP_EVENT_W + TSTORE_ADDR_W + RSTORE_ADDR_W;
  localparam ITEM_W = 2 + 1 + 2 * CNT + 4 + PAIR_BITS;
  localparam OUT_W = WORD + 1 + 2 * CNT;
  localparam ITEM_DEPTH = 8;
  localparam OUT_DEPTH = 8;

  localparam [1:0] ITEM_WORD = 2'd0;
  localparam [1:0] ITEM_PAIR = 2'd1;
  localparam [1:0] ITEM_FLUSH = 2'd2;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DESC = 4'd1;
  localparam [3:0] ST_WAIT = 4'd2;
  localparam [3:0] ST_META = 4'd3;
  localparam [3:0] ST_META_WAIT = 4'd4;
  localparam [3:0] ST_HEADER = 4'd5;
  localparam [3:0] ST_SLICE_WORDS = 4'd6;
  localparam [3:0] ST_PACK = 4'd7;
  localparam [3:0] ST_FLUSH = 4'd8;
  localparam [3:0] ST_RESULT = 4'd9;
  localparam [3:0] ST_TRAILER = 4'd10;

  localparam [7:0] HEADER_MARK = 8'hB1;
  localparam [7:0] SLICE_MARK = 8'hC5;
  localparam [7:0] TRAILER_MARK = 8'hE0;

  integer                                i;

  // registers
  reg     [                         3:0] busy_events_reg;
  reg     [                        31:0] events_count_reg;
  reg     [                        31:0] truncated_count_reg;
  reg     [                        31:0] lost_count_reg;
  reg     [                        31:0] busy_cycles_reg;
  reg                                    reg_ack_reg;
  reg                                    reg_err_reg;
  reg     [         `BCP_REG_DATA_W-1:0] reg_rdata_reg;
  reg                                    reg_err_next;
  reg     [         `BCP_REG_DATA_W-1:0] reg_rdata_next;
  wire                                   reg_request;
  wire                                   counters_clear;

  // queue and stores
  reg     [                EVQ_ADDR_W:0] queued_reg;
  reg     [                EVQ_ADDR_W:0] queued_next;
  reg     [                EVQ_ADDR_W:0] unstarted_reg;
  reg     [              EVQ_ADDR_W-1:0] alloc_slot_reg;
  reg     [              EVQ_ADDR_W-1:0] start_slot_reg;
  reg     [             TSTORE_ADDR_W:0] tower_free_reg;
  reg     [             TSTORE_ADDR_W:0] tower_free_next;
  reg     [             RSTORE_ADDR_W:0] result_free_reg;
  reg     [             RSTORE_ADDR_W:0] result_free_next;
  reg     [           TSTORE_ADDR_W-1:0] tower_alloc_reg;
  reg     [           RSTORE_ADDR_W-1:0] result_alloc_reg;
  reg                                    lost_pending_reg;
  reg                                    busy_reg;
  reg                                    busy_next;

  reg                                    acc_lost;
  reg                                    acc_truncated;
  reg                                    acc_alloc;
  reg     [                     CNT-1:0] acc_ntower;
  reg     [                     CNT-1:0] acc_nresult;

  reg                                    resp_valid_reg;
  reg     [              EVQ_ADDR_W-1:0] resp_slot_reg;
  reg                                    resp_keep_reg;
  reg     [                         1:0] error_reg;

  reg     [           TSTORE_ADDR_W-1:0] slot_tower_base_reg [0:EVQ_DEPTH-1];
  reg     [           RSTORE_ADDR_W-1:0] slot_result_base_reg[0:EVQ_DEPTH-1];
  reg     [                     CNT-1:0] slot_towers_due_reg [0:EVQ_DEPTH-1];
  reg     [                     CNT-1:0] slot_results_due_reg[0:EVQ_DEPTH-1];
  reg     [               EVQ_DEPTH-1:0] slot_empty_reg;

  // busy thresholds
  reg     [                     CNT-1:0] busy_ntower;
  reg     [                     CNT-1:0] busy_nresult;
  reg     [                         7:0] busy_tower_need;
  reg     [                         7:0] busy_result_need;
  wire    [                         4:0] busy_events_plus;
  reg     [                         9:0] tower_free_wide;
  reg     [                         9:0] result_free_wide;
  reg     [                         9:0] queue_free_wide;

  // freeing at the port
  wire                                   port_fire;
  wire                                   port_free;
  wire    [                     CNT-1:0] port_free_ntower;
  wire    [                     CNT-1:0] port_free_nresult;

  // tower copy
  wire    [              EVQ_ADDR_W-1:0] tcopy_slot;
  wire    [           TSTORE_ADDR_W-1:0] tcopy_addr;
  reg     [         TILES*TILE_BITS-1:0] tcopy_tiles;
  reg     [               INFO_BITS-1:0] tcopy_info;
  reg     [        6*`BCP_NUM_LINKS-1:0] tcopy_link_counts;
  reg                                    tc1_valid_reg;
  reg     [              EVQ_ADDR_W-1:0] tc1_slot_reg;
  reg     [           TSTORE_ADDR_W-1:0] tc1_addr_reg;
  reg                                    tc1_empty_reg;
  reg     [            `BCP_BUNCH_W-1:0] tc1_bunch_reg;
  reg     [      `BCP_MAP_VERSION_W-1:0] tc1_version_reg;
  reg     [        6*`BCP_NUM_LINKS-1:0] tc1_counts_reg;
  reg                                    tc2_valid_reg;
  reg     [              EVQ_ADDR_W-1:0] tc2_slot_reg;
  reg     [           TSTORE_ADDR_W-1:0] tc2_addr_reg;
  reg                                    tc2_empty_reg;
  reg     [            `BCP_BUNCH_W-1:0] tc2_bunch_reg;
  reg     [      `BCP_MAP_VERSION_W-1:0] tc2_version_reg;
  reg     [                         9:0] tc2_towers_reg;
  reg     [                         9:0] tc1_towers;
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [                        19:0] tc2_scaled;
  wire    [                         3:0] out_stored;
  wire                                   item_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [                         6:0] tc2_words;
  reg     [                    WORD-1:0] tc2_header;

  // result copy
  wire    [              EVQ_ADDR_W-1:0] rcopy_slot;
  wire    [           RSTORE_ADDR_W-1:0] rcopy_addr;

  // formatter state
  reg     [                         3:0] state_reg;
  reg     [                         3:0] state_next;
  reg     [                     CNT-1:0] slice_reg;
  reg     [                     CNT-1:0] slice_next;
  reg     [                         3:0] word_reg;
  reg     [                         3:0] word_next;
  reg     [                        15:0] count_reg;
  reg     [                        15:0] count_next;
  reg     [                   PAIRS-1:0] pairs_left_reg;
  reg     [                   PAIRS-1:0] pairs_left_next;
  reg     [                  DESC_W-1:0] desc_reg;
  reg                                    desc_read;

  wire    [                  DESC_W-1:0] desc_rdata;
  wire    [            `BCP_EVENT_W-1:0] desc_event;
  wire    [            `BCP_BUNCH_W-1:0] desc_bunch;
  wire    [                     CNT-1:0] desc_ntower;
  wire    [                     CNT-1:0] desc_nresult;
  wire                                   desc_truncated;
  wire                                   desc_lost;
  wire    [           TSTORE_ADDR_W-1:0] desc_tower_base;
  wire    [           RSTORE_ADDR_W-1:0] desc_result_base;
  wire    [                  DESC_W-1:0] alloc_desc;

  reg     [                    WORD-1:0] meta_header_reg;
  reg     [             STATUS_BITS-1:0] meta_status_reg;
  reg     [          `BCP_NUM_SLOTS-1:0] meta_enable_reg;
  wire    [                         6:0] meta_words;
  wire                                   meta_empty;
  reg     [                   PAIRS-1:0] meta_pairs;

  wire                                   credit;
  wire    [                         1:0] status_pick;
  reg     [              PAIR_IDX_W-1:0] pair_pick;
  reg     [                   PAIRS-1:0] pair_pick_onehot;

  // issue into s1
  reg                                    issue;
  reg                                    issue_meta;
  reg                                    issue_result;
  reg     [                         1:0] issue_type;
  reg     [                    WORD-1:0] issue_word;
  reg                                    issue_last;
  reg     [                        11:0] issue_mask;
  reg                                    issue_pair_half;
  reg     [                         4:0] issue_tile;
  reg     [                         3:0] issue_result_word;
  reg                                    meta_read;
  reg                                    tile_read;
  reg                                    result_read;
  wire    [           TSTORE_ADDR_W-1:0] slice_tower_addr;
  wire    [           RSTORE_ADDR_W-1:0] slice_result_addr;

  reg                                    s1_valid_reg;
  reg                                    s1_meta_reg;
  reg                                    s1_result_reg;
  reg     [                         1:0] s1_type_reg;
  reg     [                    WORD-1:0] s1_word_reg;
  reg                                    s1_last_reg;
  reg     [                   2*CNT-1:0] s1_free_reg;
  reg     [                        11:0] s1_mask_reg;
  reg                                    s1_pair_half_reg;
  reg     [                         4:0] s1_tile_reg;
  reg     [                         3:0] s1_result_word_reg;
  reg     [               PAIR_BITS-1:0] s1_towers;
  reg     [               PAIR_BITS-1:0] s1_packed;
  reg     [                         3:0] s1_packed_count;
  reg     [                         3:0] s1_rank;
  reg     [                    WORD-1:0] s1_data_word;
  reg                                    s1_push;
  reg     [                  ITEM_W-1:0] s1_item;

  wire    [         TILES*TILE_BITS-1:0] tile_rdata;
  wire    [               INFO_BITS-1:0] info_rdata;
  wire    [                    WORD-1:0] header_rdata;
  wire    [`BCP_WORDS_PER_XING*WORD-1:0] result_rdata;

  // item fifo and accumulator
  wire    [                  ITEM_W-1:0] item_head;
  wire                                   item_valid;
  wire    [                         3:0] item_stored;
  wire    [                         1:0] item_type;
  wire                                   item_last;
  wire    [                   2*CNT-1:0] item_free;
  wire    [                         3:0] item_count;
  wire    [               PAIR_BITS-1:0] item_data;
  reg                                    item_pop;

  reg     [                ACC_BITS-1:0] acc_reg;
  reg     [                ACC_BITS-1:0] acc_next;
  reg     [                         4:0] acc_count_reg;
  reg     [                         4:0] acc_count_next;
  reg     [                         4:0] acc_after_emit;
  reg     [                ACC_BITS-1:0] acc_shifted;
  reg                                    emit_full;
  reg                                    out_push;
  reg     [                   OUT_W-1:0] out_data;

  wire    [                   OUT_W-1:0] out_head;
  wire                                   out_valid;
  wire                                   out_full;

  // register access
  assign reg_request = s_reg_sel && (s_reg_write || s_reg_read);
  assign counters_clear = reg_request && s_reg_write && ({s_reg_addr, 2'b00} == `BCP_ADDR_RO_CLEAR);
  assign busy_events_plus = {1'b0, busy_events_reg} + 5'd1;

  always @(*) begin
    reg_err_next   = 1'b0;
    reg_rdata_next = {`BCP_REG_DATA_W{1'b0}};
    case ({
      s_reg_addr, 2'b00
    })
      `BCP_ADDR_RO_BUSY_EVENTS: begin
        reg_rdata_next[3:0] = busy_events_reg;
        reg_err_next = s_reg_write && ((s_reg_wdata == 0) || (s_reg_wdata > 15));
      end
      `BCP_ADDR_RO_STATUS: begin
        reg_rdata_next[6:0]   = queued_reg;
        reg_rdata_next[14:8]  = tower_free_reg;
        reg_rdata_next[24:16] = result_free_reg;
        reg_rdata_next[31]    = busy;
        reg_err_next          = s_reg_write;
      end
      `BCP_ADDR_RO_EVENTS: begin
        reg_rdata_next = events_count_reg;
        reg_err_next   = s_reg_write;
      end
      `BCP_ADDR_RO_TRUNCATED: begin
        reg_rdata_next = truncated_count_reg;
        reg_err_next   = s_reg_write;
      end
      `BCP_ADDR_RO_LOST: begin
        reg_rdata_next = lost_count_reg;
        reg_err_next   = s_reg_write;
      end
      `BCP_ADDR_RO_BUSY_CYCLES: begin
        reg_rdata_next = busy_cycles_reg;
        reg_err_next   = s_reg_write;
      end
      `BCP_ADDR_RO_CLEAR: ;
      default: reg_err_next = 1'b1;
    endcase
    if (s_reg_write || reg_err_next) begin
      reg_rdata_next = {`BCP_REG_DATA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg     <= 1'b0;
      reg_err_reg     <= 1'b0;
      reg_rdata_reg   <= {`BCP_REG_DATA_W{1'b0}};
      busy_events_reg <= 4'd2;
    end else begin
      reg_ack_reg   <= reg_request;
      reg_err_reg   <= reg_request && reg_err_next;
      reg_rdata_reg <= reg_request ? reg_rdata_next : {`BCP_REG_DATA_W{1'b0}};
      if (reg_request && s_reg_write && !reg_err_next && ({s_reg_addr, 2'b00} == `BCP_ADDR_RO_BUSY_EVENTS)) begin
        busy_events_reg <= s_reg_wdata[3:0];
      end
    end
  end

  assign m_reg_ack   = reg_ack_reg;
  assign m_reg_err   = reg_err_reg;
  assign m_reg_rdata = reg_rdata_reg;

  // counters; a clear in the cycle of a count leaves one
  always @(posedge clk) begin
    if (!rst_n) begin
      events_count_reg    <= 32'd0;
      truncated_count_reg <= 32'd0;
      lost_count_reg      <= 32'd0;
      busy_cycles_reg     <= 32'd0;
    end else begin
      events_count_reg <= (counters_clear ? 32'd0 : events_count_reg) + {31'd0, port_free};
      truncated_count_reg <= (counters_clear ? 32'd0 : truncated_count_reg) +
                             {31'd0, s_acc_valid && acc_truncated};
      lost_count_reg      <= (counters_clear ? 32'd0 : lost_count_reg) + {31'd0, s_acc_valid && acc_lost};
      busy_cycles_reg <= (counters_clear ? 32'd0 : busy_cycles_reg) + {31'd0, busy_reg};
    end
  end

  // accept decision
  always @(*) begin
    acc_lost = (queued_reg == EVQ_DEPTH);
    acc_truncated = !acc_lost &&
                    ((tower_free_reg < {{(TSTORE_ADDR_W + 1 - CNT) {1'b0}}, s_acc_ntower}) ||
                     (result_free_reg < {{(RSTORE_ADDR_W + 1 - CNT) {1'b0}}, s_acc_nresult}));
    acc_alloc = s_acc_valid && !acc_lost;
    acc_ntower = (acc_alloc && !acc_truncated) ? s_acc_ntower : {CNT{1'b0}};
    acc_nresult = (acc_alloc && !acc_truncated) ? s_acc_nresult : {CNT{1'b0}};

    queued_next = queued_reg + {{EVQ_ADDR_W{1'b0}}, acc_alloc} - {{EVQ_ADDR_W{1'b0}}, port_free};
    tower_free_next  = tower_free_reg - {{(TSTORE_ADDR_W + 1 - CNT) {1'b0}}, acc_ntower} +
                       {{(TSTORE_ADDR_W + 1 - CNT) {1'b0}}, port_free_ntower};
    result_free_next = result_free_reg - {{(RSTORE_ADDR_W + 1 - CNT) {1'b0}}, acc_nresult} +
                       {{(RSTORE_ADDR_W + 1 - CNT) {1'b0}}, port_free_nresult};

    // an armed commit may raise the counts, so the larger ones hold until it lands
    busy_ntower = s_cfg_ntower_active;
    busy_nresult = s_cfg_nresult_active;
    if (commit_armed && (s_cfg_ntower_shadow > busy_ntower)) begin
      busy_ntower = s_cfg_ntower_shadow;
    end
    if (commit_armed && (s_cfg_nresult_shadow > busy_nresult)) begin
      busy_nresult = s_cfg_nresult_shadow;
    end
    busy_tower_need = busy_events_plus * busy_ntower;
    busy_result_need = busy_events_plus * busy_nresult;
    tower_free_wide = {{(10 - TSTORE_ADDR_W - 1) {1'b0}}, tower_free_next};
    result_free_wide = {{(10 - RSTORE_ADDR_W - 1) {1'b0}}, result_free_next};
    queue_free_wide = EVQ_DEPTH[9:0] - {{(10 - EVQ_ADDR_W - 1) {1'b0}}, queued_next};
    busy_next = (tower_free_wide < {2'b00, busy_tower_need}) ||
                (result_free_wide < {2'b00, busy_result_need}) ||
                (queue_free_wide < {5'd0, busy_events_plus});
  end

  assign alloc_desc = {
    lost_pending_reg,
    acc_truncated,
    acc_nresult,
    acc_ntower,
    s_acc_bunch,
    s_acc_event,
    tower_alloc_reg,
    result_alloc_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg       <= {(EVQ_ADDR_W + 1) {1'b0}};
      unstarted_reg    <= {(EVQ_ADDR_W + 1) {1'b0}};
      alloc_slot_reg   <= {EVQ_ADDR_W{1'b0}};
      tower_free_reg   <= TSTORE_DEPTH;
      result_free_reg  <= RSTORE_DEPTH;
      tower_alloc_reg  <= {TSTORE_ADDR_W{1'b0}};
      result_alloc_reg <= {RSTORE_ADDR_W{1'b0}};
      lost_pending_reg <= 1'b0;
      busy_reg         <= 1'b0;
      resp_valid_reg   <= 1'b0;
      resp_keep_reg    <= 1'b0;
      error_reg        <= 2'b00;
    end else begin
      queued_reg <= queued_next;
      unstarted_reg    <= unstarted_reg + {{EVQ_ADDR_W{1'b0}}, acc_alloc} -
                          {{EVQ_ADDR_W{1'b0}}, desc_read};
      tower_free_reg <= tower_free_next;
      result_free_reg <= result_free_next;
      busy_reg <= busy_next;
      resp_valid_reg <= s_acc_valid;
      resp_keep_reg <= acc_alloc && !acc_truncated;
      error_reg <= {s_acc_valid && acc_lost, s_acc_valid && acc_truncated};
      if (acc_alloc) begin
        alloc_slot_reg   <= alloc_slot_reg + 1'b1;
        tower_alloc_reg  <= tower_alloc_reg + {{(TSTORE_ADDR_W - CNT) {1'b0}}, acc_ntower};
        result_alloc_reg <= result_alloc_reg + {{(RSTORE_ADDR_W - CNT) {1'b0}}, acc_nresult};
        lost_pending_reg <= 1'b0;
      end else if (s_acc_valid) begin
        lost_pending_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    resp_slot_reg <= alloc_slot_reg;
  end

  assign m_acc_resp_valid = resp_valid_reg;
  assign m_acc_resp_slot  = {{(`BCP_EVQ_W - EVQ_ADDR_W) {1'b0}}, resp_slot_reg};
  assign m_acc_resp_keep  = resp_keep_reg;
  assign busy             = busy_reg || !rst_n;
  assign error            = error_reg;

  // per-slot copy bookkeeping
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < EVQ_DEPTH; i = i + 1) begin
        slot_towers_due_reg[i]  <= {CNT{1'b0}};
        slot_results_due_reg[i] <= {CNT{1'b0}};
      end
      slot_empty_reg <= {EVQ_DEPTH{1'b0}};
    end else begin
      if (tc2_valid_reg) begin
        slot_towers_due_reg[tc2_slot_reg] <= slot_towers_due_reg[tc2_slot_reg] - 1'b1;
        if (tc2_empty_reg) begin
          slot_empty_reg[tc2_slot_reg] <= 1'b1;
        end
      end
      if (s_rcopy_valid) begin
        slot_results_due_reg[rcopy_slot] <= slot_results_due_reg[rcopy_slot] - 1'b1;
        if (s_rcopy_empty) begin
          slot_empty_reg[rcopy_slot] <= 1'b1;
        end
      end
      if (acc_alloc) begin
        slot_towers_due_reg[alloc_slot_reg]  <= acc_ntower;
        slot_results_due_reg[alloc_slot_reg] <= acc_nresult;
        slot_empty_reg[alloc_slot_reg]       <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (acc_alloc) begin
      slot_tower_base_reg[alloc_slot_reg]  <= tower_alloc_reg;
      slot_result_base_reg[alloc_slot_reg] <= result_alloc_reg;
    end
  end

  bcp_ram_1r1w #(
      .WIDTH (DESC_W),
      .DEPTH (EVQ_DEPTH),
      .ADDR_W(EVQ_ADDR_W)
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (acc_alloc),
      .wr_addr(alloc_slot_reg),
      .wr_data(alloc_desc),
      .rd_en  (desc_read),
      .rd_addr(start_slot_reg),
      .rd_data(desc_rdata)
  );

  // tower copy: towers go straight to the store, the slice header follows
  // two cycles later once the enabled slots are counted
  assign tcopy_slot = s_tcopy_slot[EVQ_ADDR_W-1:0];
  assign tcopy_addr = slot_tower_base_reg[tcopy_slot] + {{(TSTORE_ADDR_W - CNT) {1'b0}}, s_tcopy_index};

  always @(*) begin
    tcopy_tiles       = {(TILES * TILE_BITS) {1'b0}};
    tcopy_info        = {INFO_BITS{1'b0}};
    tcopy_link_counts = {(6 * `BCP_NUM_LINKS) {1'b0}};
    for (i = 0; i < 4 * TILES; i = i + 1) begin
      tcopy_tiles[i*TOWER_BITS+:TOWER_BITS] =
          s_tcopy_data[(i / 8) * `BCP_ROW_BITS + (1 + i % 8) * WORD+:TOWER_BITS];
    end
    if (!s_tcopy_empty) begin
      for (i = 0; i < `BCP_NUM_LINKS; i = i + 1) begin
        tcopy_info[(1+i/3)*WORD-WORD+20*(i%3)+:20] = {
          s_tcopy_data[i*`BCP_ROW_BITS+9*WORD+32+:`BCP_LST_W],
          s_tcopy_data[i*`BCP_ROW_BITS+:`BCP_BUNCH_W]
        };
        tcopy_info[STATUS_BITS+i*`BCP_SLOTS_PER_LINK+:`BCP_SLOTS_PER_LINK] =
            s_tcopy_data[i*`BCP_ROW_BITS+16+:`BCP_SLOTS_PER_LINK];
      end
    end
    for (i = 0; i < `BCP_NUM_LINKS; i = i + 1) begin
      tcopy_link_counts[6*i+:6] =
          count_ones48(tcopy_info[STATUS_BITS+i*`BCP_SLOTS_PER_LINK+:`BCP_SLOTS_PER_LINK]);
    end
  end

  always @(*) begin
    tc1_towers = 10'd5;
    for (i = 0; i < `BCP_NUM_LINKS; i = i + 1) begin
      tc1_towers = tc1_towers + {4'd0, tc1_counts_reg[6*i+:6]};
    end
    // ceil(n / 6) as (n + 5) * 683 / 4096, exact below 2048
    tc2_scaled = {10'd0, tc2_towers_reg} * 20'd683;
    tc2_words = tc2_scaled[18:12];
    tc2_header = {
      SLICE_MARK,
      17'd0,
      tc2_empty_reg ? 7'd0 : tc2_words,
      11'd0,
      tc2_empty_reg,
      tc2_empty_reg ? {(`BCP_MAP_VERSION_W + `BCP_BUNCH_W) {1'b0}} : {tc2_version_reg, tc2_bunch_reg}
    };
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tc1_valid_reg <= 1'b0;
      tc2_valid_reg <= 1'b0;
    end else begin
      tc1_valid_reg <= s_tcopy_valid;
      tc2_valid_reg <= tc1_valid_reg;
    end
  end

  always @(posedge clk) begin
    tc1_slot_reg    <= tcopy_slot;
    tc1_addr_reg    <= tcopy_addr;
    tc1_empty_reg   <= s_tcopy_empty;
    tc1_bunch_reg   <= s_tcopy_data[9*WORD+40+:`BCP_BUNCH_W];
    tc1_version_reg <= s_tcopy_data[9*WORD+52+:`BCP_MAP_VERSION_W];
    tc1_counts_reg  <= tcopy_link_counts;
    tc2_slot_reg    <= tc1_slot_reg;
    tc2_addr_reg    <= tc1_addr_reg;
    tc2_empty_reg   <= tc1_empty_reg;
    tc2_bunch_reg   <= tc1_bunch_reg;
    tc2_version_reg <= tc1_version_reg;
    tc2_towers_reg  <= tc1_towers;
  end

  function [5:0] count_ones48(input [47:0] bits);
    integer b;
    begin
      count_ones48 = 6'd0;
      for (b = 0; b < 48; b = b + 1) begin
        count_ones48 = count_ones48 + {5'd0, bits[b]};
      end
    end
  endfunction

  // tower store: one tile of four tower words per half link, plus slot info and slice headers
  genvar tile;
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
      bcp_ram_1p #(
          .WIDTH (TILE_BITS),
          .DEPTH (TSTORE_DEPTH),
          .ADDR_W(TSTORE_ADDR_W)
      ) u_tile_ram (
          .clk  (clk),
          .en   (s_tcopy_valid || (tile_read && issue_tile == tile)),
          .we   (s_tcopy_valid),
          .addr (s_tcopy_valid ? tcopy_addr : slice_tower_addr),
          .wdata(tcopy_tiles[tile*TILE_BITS+:TILE_BITS]),
          .rdata(tile_rdata[tile*TILE_BITS+:TILE_BITS])
      );
    end
  endgenerate

  bcp_ram_1p #(
      .WIDTH (INFO_BITS),
      .DEPTH (TSTORE_DEPTH),
      .ADDR_W(TSTORE_ADDR_W)
  ) u_info_ram (
      .clk  (clk),
      .en   (s_tcopy_valid || meta_read),
      .we   (s_tcopy_valid),
      .addr (s_tcopy_valid ? tcopy_addr : slice_tower_addr),
      .wdata(tcopy_info),
      .rdata(info_rdata)
  );

  bcp_ram_1p #(
      .WIDTH (WORD),
      .DEPTH (TSTORE_DEPTH),
      .ADDR_W(TSTORE_ADDR_W)
  ) u_header_ram (
      .clk  (clk),
      .en   (tc2_valid_reg || meta_read),
      .we   (tc2_valid_reg),
      .addr (tc2_valid_reg ? tc2_addr_reg : slice_tower_addr),
      .wdata(tc2_header),
      .rdata(header_rdata)
  );

  // result store: one ram per frame word
  assign rcopy_slot = s_rcopy_slot[EVQ_ADDR_W-1:0];
  assign rcopy_addr = slot_result_base_reg[rcopy_slot] + {{(RSTORE_ADDR_W - CNT) {1'b0}}, s_rcopy_index};

  genvar rword;
  generate
    for (rword = 0; rword < `BCP_WORDS_PER_XING; rword = rword + 1) begin : g_result
      bcp_ram_1p #(
          .WIDTH (WORD),
          .DEPTH (RSTORE_DEPTH),
          .ADDR_W(RSTORE_ADDR_W)
      ) u_result_ram (
          .clk  (clk),
          .en   (s_rcopy_valid || (result_read && issue_result_word == rword)),
          .we   (s_rcopy_valid),
          .addr (s_rcopy_valid ? rcopy_addr : slice_result_addr),
          .wdata(s_rcopy_empty ? {WORD{1'b0}} : s_rcopy_data[rword*WORD+:WORD]),
          .rdata(result_rdata[rword*WORD+:WORD])
      );
    end
  endgenerate

  // formatter sequencer
  assign desc_result_base  = desc_reg[0+:RSTORE_ADDR_W];
  assign desc_tower_base   = desc_reg[RSTORE_ADDR_W+:TSTORE_ADDR_W];
  assign desc_event        = desc_reg[RSTORE_ADDR_W+TSTORE_ADDR_W+:`BCP_EVENT_W];
  assign desc_bunch        = desc_reg[RSTORE_ADDR_W+TSTORE_ADDR_W+`BCP_EVENT_W+:`BCP_BUNCH_W];
  assign desc_ntower       = desc_reg[DESC_W-2-2*CNT+:CNT];
  assign desc_nresult      = desc_reg[DESC_W-2-CNT+:CNT];
  assign desc_truncated    = desc_reg[DESC_W-2];
  assign desc_lost         = desc_reg[DESC_W-1];

  assign slice_tower_addr  = desc_tower_base + {{(TSTORE_ADDR_W - CNT) {1'b0}}, slice_reg};
  assign slice_result_addr = desc_result_base + {{(RSTORE_ADDR_W - CNT) {1'b0}}, slice_reg};

  assign meta_words        = meta_header_reg[38:32];
  assign status_pick       = word_reg[1:0] - 2'd1;
  assign meta_empty        = meta_header_reg[20];
  assign credit            = ({1'b0, item_stored} + {4'd0, s1_valid_reg}) < ITEM_DEPTH;

  always @(*) begin
    pair_pick        = {PAIR_IDX_W{1'b0}};
    pair_pick_onehot = {PAIRS{1'b0}};
    for (i = PAIRS - 1; i >= 0; i = i - 1) begin
      if (pairs_left_reg[i]) begin
        pair_pick = i[PAIR_IDX_W-1:0];
      end
    end
    pair_pick_onehot[pair_pick] = 1'b1;
  end

  always @(*) begin
    state_next        = state_reg;
    slice_next        = slice_reg;
    word_next         = word_reg;
    count_next        = count_reg;
    pairs_left_next   = pairs_left_reg;
    desc_read         = 1'b0;
    issue             = 1'b0;
    issue_meta        = 1'b0;
    issue_result      = 1'b0;
    issue_type        = ITEM_WORD;
    issue_word        = {WORD{1'b0}};
    issue_last        = 1'b0;
    issue_mask        = meta_enable_reg[pair_pick*12+:12];
    issue_pair_half   = pair_pick[0];
    issue_tile        = pair_pick[PAIR_IDX_W-1:1];
    issue_result_word = word_reg;
    meta_read         = 1'b0;
    tile_read         = 1'b0;
    result_read       = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        if (unstarted_reg != 0) begin
          desc_read  = 1'b1;
          state_next = ST_DESC;
        end
      end
      ST_DESC:      state_next = ST_WAIT;
      ST_WAIT: begin
        if ((slot_towers_due_reg[start_slot_reg] == 0) && (slot_results_due_reg[start_slot_reg] == 0)) begin
          slice_next = {CNT{1'b0}};
          word_next  = 4'd0;
          state_next = (desc_ntower != 0) ? ST_META : ST_HEADER;
        end
      end
      ST_META: begin
        if (!s_tcopy_valid && !tc2_valid_reg) begin
          meta_read  = 1'b1;
          issue      = 1'b1;
          issue_meta = 1'b1;
          state_next = ST_META_WAIT;
        end
      end
      ST_META_WAIT: state_next = (slice_reg == 0) ? ST_HEADER : ST_SLICE_WORDS;
      ST_HEADER: begin
        if (credit) begin
          issue = 1'b1;
          issue_word = {
            HEADER_MARK,
            11'd0,
            slot_empty_reg[start_slot_reg],
            desc_lost,
            desc_truncated,
            desc_nresult,
            desc_ntower,
            desc_bunch,
            desc_event
          };
          count_next = 16'd1;
          if (desc_ntower != 0) begin
            state_next = ST_SLICE_WORDS;
          end else if (desc_nresult != 0) begin
            state_next = ST_RESULT;
          end else begin
            state_next = ST_TRAILER;
          end
        end
      end
      ST_SLICE_WORDS: begin
        if (credit) begin
          issue      = 1'b1;
          issue_word = (word_reg == 0) ? meta_header_reg : meta_status_reg[status_pick*WORD+:WORD];
          if (word_reg == 0) begin
            count_next = count_reg + 16'd5 + {9'd0, meta_words};
          end
          if (word_reg == 4) begin
            word_next = 4'd0;
            if (meta_empty || (pairs_left_reg == 0)) begin
              state_next = ST_FLUSH;
            end else begin
              state_next = ST_PACK;
            end
          end else begin
            word_next = word_reg + 1'b1;
          end
        end
      end
      ST_PACK: begin
        if (pairs_left_reg == 0) begin
          state_next = ST_FLUSH;
        end else if (credit && !s_tcopy_valid) begin
          issue           = 1'b1;
          issue_type      = ITEM_PAIR;
          tile_read       = 1'b1;
          pairs_left_next = pairs_left_reg & ~pair_pick_onehot;
        end
      end
      ST_FLUSH: begin
        if (credit) begin
          issue      = 1'b1;
          issue_type = ITEM_FLUSH;
          word_next  = 4'd0;
          if (slice_reg + 1'b1 != desc_ntower) begin
            slice_next = slice_reg + 1'b1;
            state_next = ST_META;
          end else begin
            slice_next = {CNT{1'b0}};
            state_next = (desc_nresult != 0) ? ST_RESULT : ST_TRAILER;
          end
        end
      end
      ST_RESULT: begin
        if (credit && !s_rcopy_valid) begin
          issue        = 1'b1;
          issue_result = 1'b1;
          result_read  = 1'b1;
          count_next   = count_reg + 16'd1;
          if (word_reg == `BCP_WORDS_PER_XING - 1) begin
            word_next = 4'd0;
            if (slice_reg + 1'b1 != desc_nresult) begin
              slice_next = slice_reg + 1'b1;
            end else begin
              state_next = ST_TRAILER;
            end
          end else begin
            word_next = word_reg + 1'b1;
          end
        end
      end
      ST_TRAILER: begin
        if (credit) begin
          issue      = 1'b1;
          issue_last = 1'b1;
          issue_word = {TRAILER_MARK, 16'd0, desc_event, count_reg + 16'd1};
          state_next = ST_IDLE;
        end
      end
      default:      state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      start_slot_reg <= {EVQ_ADDR_W{1'b0}};
      s1_valid_reg   <= 1'b0;
    end else begin
      state_reg    <= state_next;
      s1_valid_reg <= issue;
      if (state_reg == ST_TRAILER && state_next == ST_IDLE) begin
        start_slot_reg <= start_slot_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    slice_reg          <= slice_next;
    word_reg           <= word_next;
    count_reg          <= count_next;
    s1_meta_reg        <= issue_meta;
    s1_result_reg      <= issue_result;
    s1_type_reg        <= issue_type;
    s1_word_reg        <= issue_word;
    s1_last_reg        <= issue_last;
    s1_free_reg        <= {desc_nresult, desc_ntower};
    s1_mask_reg        <= issue_mask;
    s1_pair_half_reg   <= issue_pair_half;
    s1_tile_reg        <= issue_tile;
    s1_result_word_reg <= issue_result_word;
    if (state_reg == ST_DESC) begin
      desc_reg <= desc_rdata;
    end
    if (s1_valid_reg && s1_meta_reg) begin
      meta_header_reg <= header_rdata;
      meta_status_reg <= info_rdata[0+:STATUS_BITS];
      meta_enable_reg <= info_rdata[STATUS_BITS+:`BCP_NUM_SLOTS];
      pairs_left_reg  <= meta_pairs;
    end else begin
      pairs_left_reg <= pairs_left_next;
    end
  end

  always @(*) begin
    for (i = 0; i < PAIRS; i = i + 1) begin
      meta_pairs[i] = |info_rdata[STATUS_BITS+12*i+:12];
    end
  end

  // s1: read data in, enabled towers of a pair moved to the bottom
  always @(*) begin
    s1_towers       = tile_rdata[s1_tile_reg*TILE_BITS+s1_pair_half_reg*PAIR_BITS+:PAIR_BITS];
    s1_packed       = {PAIR_BITS{1'b0}};
    s1_packed_count = 4'd0;
    s1_rank         = 4'd0;
    for (i = 0; i < 12; i = i + 1) begin
      if (s1_mask_reg[i]) begin
        s1_packed[s1_rank*`BCP_TOWER_W+:`BCP_TOWER_W] = s1_towers[i*`BCP_TOWER_W+:`BCP_TOWER_W];
        s1_rank = s1_rank + 1'b1;
      end
    end
    s1_packed_count = s1_rank;
    s1_data_word = s1_result_reg ? result_rdata[s1_result_word_reg*WORD+:WORD] : s1_word_reg;
    s1_push = s1_valid_reg && !s1_meta_reg;
    if (s1_type_reg == ITEM_PAIR) begin
      s1_item = {s1_type_reg, 1'b0, s1_free_reg, s1_packed_count, s1_packed};
    end else begin
      s1_item = {
        s1_type_reg, s1_last_reg, s1_free_reg, 4'd0, {(PAIR_BITS - WORD) {1'b0}}, s1_data_word
      };
    end
  end

  bcp_readout_pipe_fifo #(
      .WIDTH (ITEM_W),
      .DEPTH (ITEM_DEPTH),
      .ADDR_W(3)
  ) u_item_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s1_push),
      .push_data (s1_item),
      .pop       (item_pop),
      .head      (item_head),
      .head_valid(item_valid),
      .stored    (item_stored),
      .full      (item_full)
  );

  assign item_type  = item_head[ITEM_W-1-:2];
  assign item_last  = item_head[ITEM_W-3];
  assign item_free  = item_head[PAIR_BITS+4+:2*CNT];
  assign item_count = item_head[PAIR_BITS+:4];
  assign item_data  = item_head[0+:PAIR_BITS];

  // s2: six towers a word out of the accumulator, other words pass when it is empty
  always @(*) begin
    emit_full      = (acc_count_reg >= 5'd6) && !out_full;
    acc_after_emit = emit_full ? acc_count_reg - 5'd6 : acc_count_reg;
    acc_shifted    = emit_full ? (acc_reg >> TOWER_BITS) : acc_reg;
    acc_next       = acc_shifted;
    acc_count_next = acc_after_emit;
    item_pop       = 1'b0;
    out_push       = emit_full;
    out_data       = {{(2 * CNT + 1) {1'b0}}, {(WORD - TOWER_BITS) {1'b0}}, acc_reg[0+:TOWER_BITS]};
    if (item_valid) begin
      case (item_type)
        ITEM_PAIR: begin
          if (acc_after_emit <= 5'd6) begin
            item_pop = 1'b1;
            acc_next       = acc_shifted | ({{(ACC_BITS - PAIR_BITS) {1'b0}}, item_data} << (acc_after_emit * `BCP_TOWER_W));
            acc_count_next = acc_after_emit + {1'b0, item_count};
          end
        end
        ITEM_FLUSH: begin
          if (acc_count_reg == 0) begin
            item_pop = 1'b1;
          end else if ((acc_count_reg < 5'd6) && !out_full) begin
            item_pop       = 1'b1;
            out_push       = 1'b1;
            acc_next       = {ACC_BITS{1'b0}};
            acc_count_next = 5'd0;
          end
        end
        default: begin
          if ((acc_count_reg == 0) && !out_full) begin
            item_pop = 1'b1;
            out_push = 1'b1;
            out_data = {item_free, item_last, item_data[0+:WORD]};
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg       <= {ACC_BITS{1'b0}};
      acc_count_reg <= 5'd0;
    end else begin
      acc_reg       <= acc_next;
      acc_count_reg <= acc_count_next;
    end
  end

  bcp_readout_pipe_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(3)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (out_push),
      .push_data (out_data),
      .pop       (port_fire),
      .head      (out_head),
      .head_valid(out_valid),
      .stored    (out_stored),
      .full      (out_full)
  );

  assign m_axis_tvalid     = out_valid && rst_n;
  assign m_axis_tdata      = out_head[0+:WORD];
  assign m_axis_tlast      = out_head[WORD];
  assign port_fire         = out_valid && m_axis_tready;
  assign port_free         = port_fire && out_head[WORD];
  assign port_free_ntower  = port_free ? out_head[WORD+1+:CNT] : {CNT{1'b0}};
  assign port_free_nresult = port_free ? out_head[WORD+1+CNT+:CNT] : {CNT{1'b0}};

endmodule
