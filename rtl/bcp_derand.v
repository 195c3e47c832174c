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
    input  wire [`BCP_SLICE_CNT_W-1:0] s_acc_nstrip,
    input  wire [`BCP_SLICE_CNT_W-1:0] s_acc_nresult,
    input  wire [`BCP_SLICE_CNT_W-1:0] s_acc_njet,
    input  wire [`BCP_SLICE_CNT_W-1:0] s_acc_nside,
    output wire                        m_acc_resp_valid,
    output wire [      `BCP_EVQ_W-1:0] m_acc_resp_slot,
    output wire                        m_acc_resp_keep,

    input wire                             s_tcopy_valid,
    input wire [           `BCP_EVQ_W-1:0] s_tcopy_slot,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_tcopy_index,
    input wire                             s_tcopy_empty,
    input wire [      `BCP_SLICE_BITS-1:0] s_tcopy_data,
    input wire                             s_rcopy_valid,
    input wire [           `BCP_EVQ_W-1:0] s_rcopy_slot,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_rcopy_index,
    input wire                             s_rcopy_empty,
    input wire [        `BCP_ROW_BITS-1:0] s_rcopy_data,
    input wire                             s_jcopy_valid,
    input wire [           `BCP_EVQ_W-1:0] s_jcopy_slot,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_jcopy_index,
    input wire                             s_jcopy_empty,
    input wire [  `BCP_JET_SLICE_BITS-1:0] s_jcopy_data,
    input wire                             s_scopy_valid,
    input wire [           `BCP_EVQ_W-1:0] s_scopy_slot,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_scopy_index,
    input wire                             s_scopy_empty,
    input wire [`BCP_STRIP_SLICE_BITS-1:0] s_scopy_data,
    input wire                             s_xcopy_valid,
    input wire [           `BCP_EVQ_W-1:0] s_xcopy_slot,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_xcopy_index,
    input wire                             s_xcopy_empty,
    input wire [   `BCP_SIDE_ROW_BITS-1:0] s_xcopy_data,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_cfg_ntower_active,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_cfg_nresult_active,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_cfg_ntower_shadow,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_cfg_nresult_shadow,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_cfg_njet_active,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_cfg_njet_shadow,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_cfg_nstrip_active,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_cfg_nstrip_shadow,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_cfg_nside_active,
    input wire [     `BCP_SLICE_CNT_W-1:0] s_cfg_nside_shadow,
    input wire                             commit_armed,

    output wire [`BCP_WORD_W-1:0] m_axis_tdata,
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire                   m_axis_tlast,
    output wire                   busy,
    output wire                   margin_short,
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
  localparam ENTRY_W = CNT + 1;
  localparam WORD = `BCP_WORD_W;
  localparam TILE_BITS = 4 * WORD;
  localparam TILES = 2 * `BCP_NUM_LINKS;
  localparam STATUS_BITS = 4 * WORD;
  localparam INFO_BITS = STATUS_BITS + `BCP_NUM_SLOTS;
  localparam DESC_W = 2 + 5 * CNT + `BCP_BUNCH_W + `BCP_EVENT_W + TSTORE_ADDR_W + RSTORE_ADDR_W;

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
  reg                                    margin_short_reg;
  reg                                    margin_short_next;

  reg                                    acc_lost;
  reg                                    acc_truncated;
  reg                                    acc_alloc;
  reg     [                     CNT-1:0] acc_ntower;
  reg     [                     CNT-1:0] acc_nstrip;
  reg     [                 ENTRY_W-1:0] acc_groups;
  reg     [                 ENTRY_W-1:0] acc_ngroups;
  reg     [                     CNT-1:0] acc_nresult;
  reg     [                     CNT-1:0] acc_njet;
  reg     [                     CNT-1:0] acc_nside;
  reg     [                 ENTRY_W-1:0] acc_entries;
  reg     [                 ENTRY_W-1:0] acc_nentries;

  reg                                    resp_valid_reg;
  reg     [              EVQ_ADDR_W-1:0] resp_slot_reg;
  reg                                    resp_keep_reg;
  reg     [                         1:0] error_reg;

  reg     [           TSTORE_ADDR_W-1:0] slot_tower_base_reg [0:EVQ_DEPTH-1];
  reg     [           RSTORE_ADDR_W-1:0] slot_result_base_reg[0:EVQ_DEPTH-1];
  reg     [           RSTORE_ADDR_W-1:0] slot_jet_base_reg   [0:EVQ_DEPTH-1];
  reg     [           RSTORE_ADDR_W-1:0] slot_side_base_reg  [0:EVQ_DEPTH-1];
  reg     [           TSTORE_ADDR_W-1:0] slot_strip_base_reg [0:EVQ_DEPTH-1];
  reg     [                     CNT-1:0] slot_towers_due_reg [0:EVQ_DEPTH-1];
  reg     [                     CNT-1:0] slot_strips_due_reg [0:EVQ_DEPTH-1];
  reg     [                     CNT-1:0] slot_results_due_reg[0:EVQ_DEPTH-1];
  reg     [                     CNT-1:0] slot_jets_due_reg   [0:EVQ_DEPTH-1];
  reg     [                     CNT-1:0] slot_sides_due_reg  [0:EVQ_DEPTH-1];
  reg     [               EVQ_DEPTH-1:0] slot_empty_reg;

  // busy thresholds, with the active counts and with the larger counts
  reg     [                 ENTRY_W-1:0] active_ngroups;
  reg     [                 ENTRY_W-1:0] shadow_ngroups;
  reg     [                 ENTRY_W-1:0] margin_ngroups;
  reg     [                 ENTRY_W-1:0] active_nentries;
  reg     [                 ENTRY_W-1:0] shadow_nentries;
  reg     [                 ENTRY_W-1:0] margin_nentries;
  reg     [                         7:0] busy_tower_need;
  reg     [                         7:0] busy_result_need;
  reg     [                         7:0] margin_tower_need;
  reg     [                         7:0] margin_result_need;
  reg                                    queue_short;
  reg                                    active_short;
  wire    [                         4:0] busy_events_plus;
  reg     [                         9:0] tower_free_wide;
  reg     [                         9:0] result_free_wide;
  reg     [                         9:0] queue_free_wide;

  // freeing at the port
  wire                                   port_free;
  wire    [                 ENTRY_W-1:0] port_free_ngroups;
  wire    [                 ENTRY_W-1:0] port_free_nentries;

  // tower and strip copies
  wire    [              EVQ_ADDR_W-1:0] tcopy_slot;
  wire    [           TSTORE_ADDR_W-1:0] tcopy_addr;
  wire    [              EVQ_ADDR_W-1:0] scopy_slot;
  wire    [           TSTORE_ADDR_W-1:0] scopy_addr;
  wire                                   header_valid;
  wire    [              EVQ_ADDR_W-1:0] header_slot;
  wire                                   header_empty;
  wire                                   header_strip;

  // result copy
  wire    [              EVQ_ADDR_W-1:0] rcopy_slot;
  wire    [           RSTORE_ADDR_W-1:0] rcopy_addr;

  // jet copy
  wire    [              EVQ_ADDR_W-1:0] jcopy_slot;
  wire    [           RSTORE_ADDR_W-1:0] jcopy_addr;

  // side copy
  wire    [              EVQ_ADDR_W-1:0] xcopy_slot;
  wire    [           RSTORE_ADDR_W-1:0] xcopy_addr;

  // event queue read
  wire                                   desc_read;
  wire    [                  DESC_W-1:0] desc_rdata;
  wire    [                  DESC_W-1:0] alloc_desc;
  wire                                   event_done;
  wire                                   event_waiting;
  wire                                   event_copied;
  wire                                   event_empty;

  // store reads of the formatter
  wire                                   meta_read;
  wire                                   tile_read;
  wire    [                         4:0] issue_tile;
  wire    [           TSTORE_ADDR_W-1:0] slice_tower_addr;
  wire                                   result_read;
  wire    [                         3:0] issue_result_word;
  wire    [           RSTORE_ADDR_W-1:0] slice_result_addr;
  wire    [         TILES*TILE_BITS-1:0] tile_rdata;
  wire    [               INFO_BITS-1:0] info_rdata;
  wire    [                    WORD-1:0] header_rdata;
  wire    [`BCP_WORDS_PER_XING*WORD-1:0] result_rdata;
  wire                                   jet_read;
  wire    [           RSTORE_ADDR_W-1:0] slice_jet_addr;
  wire    [     `BCP_JET_SLICE_BITS-1:0] jet_rdata;
  wire                                   side_read;
  wire    [           RSTORE_ADDR_W-1:0] slice_side_addr;
  wire    [      `BCP_SIDE_ROW_BITS-1:0] side_rdata;

  // formatter internals, read by the bound checker and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                   s1_push;
  wire                                   item_full;
  wire                                   out_push;
  wire                                   out_full;
  wire    [                         4:0] acc_count_reg;
  wire    [                         1:0] group_count_reg;
  wire    [                         3:0] state_reg;
  /* verilator lint_on UNUSEDSIGNAL */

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
    acc_entries = {1'b0, s_acc_nresult} + {1'b0, s_acc_njet} + {1'b0, s_acc_nside};
    acc_groups = {1'b0, s_acc_ntower} + {1'b0, s_acc_nstrip};
    acc_truncated = !acc_lost &&
                    ((tower_free_reg < {{(TSTORE_ADDR_W + 1 - ENTRY_W) {1'b0}}, acc_groups}) ||
                     (result_free_reg < {{(RSTORE_ADDR_W + 1 - ENTRY_W) {1'b0}}, acc_entries}));
    acc_alloc = s_acc_valid && !acc_lost;
    acc_ntower = (acc_alloc && !acc_truncated) ? s_acc_ntower : {CNT{1'b0}};
    acc_nstrip = (acc_alloc && !acc_truncated) ? s_acc_nstrip : {CNT{1'b0}};
    acc_ngroups = (acc_alloc && !acc_truncated) ? acc_groups : {ENTRY_W{1'b0}};
    acc_nresult = (acc_alloc && !acc_truncated) ? s_acc_nresult : {CNT{1'b0}};
    acc_njet = (acc_alloc && !acc_truncated) ? s_acc_njet : {CNT{1'b0}};
    acc_nside = (acc_alloc && !acc_truncated) ? s_acc_nside : {CNT{1'b0}};
    acc_nentries = (acc_alloc && !acc_truncated) ? acc_entries : {ENTRY_W{1'b0}};

    queued_next = queued_reg + {{EVQ_ADDR_W{1'b0}}, acc_alloc} - {{EVQ_ADDR_W{1'b0}}, port_free};
    tower_free_next  = tower_free_reg - {{(TSTORE_ADDR_W + 1 - ENTRY_W) {1'b0}}, acc_ngroups} +
                       {{(TSTORE_ADDR_W + 1 - ENTRY_W) {1'b0}}, port_free_ngroups};
    result_free_next = result_free_reg - {{(RSTORE_ADDR_W + 1 - ENTRY_W) {1'b0}}, acc_nentries} +
                       {{(RSTORE_ADDR_W + 1 - ENTRY_W) {1'b0}}, port_free_nentries};

    // an armed commit may raise the counts, so the larger ones hold until it lands
    active_ngroups = {1'b0, s_cfg_ntower_active} + {1'b0, s_cfg_nstrip_active};
    shadow_ngroups = {1'b0, s_cfg_ntower_shadow} + {1'b0, s_cfg_nstrip_shadow};
    margin_ngroups = (shadow_ngroups > active_ngroups) ? shadow_ngroups : active_ngroups;
    active_nentries = {1'b0, s_cfg_nresult_active} + {1'b0, s_cfg_njet_active} +
                      {1'b0, s_cfg_nside_active};
    shadow_nentries = {1'b0, s_cfg_nresult_shadow} + {1'b0, s_cfg_njet_shadow} +
                      {1'b0, s_cfg_nside_shadow};
    margin_nentries = (shadow_nentries > active_nentries) ? shadow_nentries : active_nentries;
    busy_tower_need = busy_events_plus * active_ngroups;
    busy_result_need = busy_events_plus * active_nentries;
    margin_tower_need = busy_events_plus * margin_ngroups;
    margin_result_need = busy_events_plus * margin_nentries;
    tower_free_wide = {{(10 - TSTORE_ADDR_W - 1) {1'b0}}, tower_free_next};
    result_free_wide = {{(10 - RSTORE_ADDR_W - 1) {1'b0}}, result_free_next};
    queue_free_wide = EVQ_DEPTH[9:0] - {{(10 - EVQ_ADDR_W - 1) {1'b0}}, queued_next};
    queue_short = (queue_free_wide < {5'd0, busy_events_plus});
    active_short = (tower_free_wide < {2'b00, busy_tower_need}) ||
                   (result_free_wide < {2'b00, busy_result_need}) || queue_short;
    margin_short_next = (tower_free_wide < {2'b00, margin_tower_need}) ||
                        (result_free_wide < {2'b00, margin_result_need}) || queue_short;
    busy_next = commit_armed ? margin_short_next : active_short;
  end

  assign alloc_desc = {
    lost_pending_reg,
    acc_truncated,
    acc_njet,
    acc_nresult,
    acc_ntower,
    acc_nstrip,
    acc_nside,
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
      start_slot_reg   <= {EVQ_ADDR_W{1'b0}};
      tower_free_reg   <= TSTORE_DEPTH;
      result_free_reg  <= RSTORE_DEPTH;
      tower_alloc_reg  <= {TSTORE_ADDR_W{1'b0}};
      result_alloc_reg <= {RSTORE_ADDR_W{1'b0}};
      lost_pending_reg <= 1'b0;
      busy_reg         <= 1'b0;
      margin_short_reg <= 1'b0;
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
      margin_short_reg <= margin_short_next;
      resp_valid_reg <= s_acc_valid;
      resp_keep_reg <= acc_alloc && !acc_truncated;
      error_reg <= {s_acc_valid && acc_lost, s_acc_valid && acc_truncated};
      if (acc_alloc) begin
        alloc_slot_reg   <= alloc_slot_reg + 1'b1;
        tower_alloc_reg  <= tower_alloc_reg + {{(TSTORE_ADDR_W - ENTRY_W) {1'b0}}, acc_ngroups};
        result_alloc_reg <= result_alloc_reg + {{(RSTORE_ADDR_W - ENTRY_W) {1'b0}}, acc_nentries};
        lost_pending_reg <= 1'b0;
      end else if (s_acc_valid) begin
        lost_pending_reg <= 1'b1;
      end
      if (event_done) begin
        start_slot_reg <= start_slot_reg + 1'b1;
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
  assign margin_short     = margin_short_reg;
  assign error            = error_reg;

  // per-slot copy bookkeeping
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < EVQ_DEPTH; i = i + 1) begin
        slot_towers_due_reg[i]  <= {CNT{1'b0}};
        slot_strips_due_reg[i]  <= {CNT{1'b0}};
        slot_results_due_reg[i] <= {CNT{1'b0}};
        slot_jets_due_reg[i]    <= {CNT{1'b0}};
        slot_sides_due_reg[i]   <= {CNT{1'b0}};
      end
      slot_empty_reg <= {EVQ_DEPTH{1'b0}};
    end else begin
      if (header_valid && !header_strip) begin
        slot_towers_due_reg[header_slot] <= slot_towers_due_reg[header_slot] - 1'b1;
      end
      if (header_valid && header_strip) begin
        slot_strips_due_reg[header_slot] <= slot_strips_due_reg[header_slot] - 1'b1;
      end
      if (header_valid && header_empty) begin
        slot_empty_reg[header_slot] <= 1'b1;
      end
      if (s_rcopy_valid) begin
        slot_results_due_reg[rcopy_slot] <= slot_results_due_reg[rcopy_slot] - 1'b1;
        if (s_rcopy_empty) begin
          slot_empty_reg[rcopy_slot] <= 1'b1;
        end
      end
      if (s_jcopy_valid) begin
        slot_jets_due_reg[jcopy_slot] <= slot_jets_due_reg[jcopy_slot] - 1'b1;
        if (s_jcopy_empty) begin
          slot_empty_reg[jcopy_slot] <= 1'b1;
        end
      end
      if (s_xcopy_valid) begin
        slot_sides_due_reg[xcopy_slot] <= slot_sides_due_reg[xcopy_slot] - 1'b1;
        if (s_xcopy_empty) begin
          slot_empty_reg[xcopy_slot] <= 1'b1;
        end
      end
      if (acc_alloc) begin
        slot_towers_due_reg[alloc_slot_reg]  <= acc_ntower;
        slot_strips_due_reg[alloc_slot_reg]  <= acc_nstrip;
        slot_results_due_reg[alloc_slot_reg] <= acc_nresult;
        slot_jets_due_reg[alloc_slot_reg]    <= acc_njet;
        slot_sides_due_reg[alloc_slot_reg]   <= acc_nside;
        slot_empty_reg[alloc_slot_reg]       <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (acc_alloc) begin
      slot_tower_base_reg[alloc_slot_reg] <= tower_alloc_reg;
      slot_strip_base_reg[alloc_slot_reg] <= tower_alloc_reg +
                                              {{(TSTORE_ADDR_W - CNT) {1'b0}}, s_acc_ntower};
      slot_result_base_reg[alloc_slot_reg] <= result_alloc_reg;
      slot_jet_base_reg[alloc_slot_reg]    <= result_alloc_reg +
                                              {{(RSTORE_ADDR_W - CNT) {1'b0}}, s_acc_nresult};
      slot_side_base_reg[alloc_slot_reg]   <= result_alloc_reg +
                                              {{(RSTORE_ADDR_W - ENTRY_W) {1'b0}},
                                               {1'b0, s_acc_nresult} + {1'b0, s_acc_njet}};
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

  // tower store; a strip slice takes the entries after the event's tower slices
  assign tcopy_slot = s_tcopy_slot[EVQ_ADDR_W-1:0];
  assign tcopy_addr = slot_tower_base_reg[tcopy_slot] + {{(TSTORE_ADDR_W - CNT) {1'b0}}, s_tcopy_index};
  assign scopy_slot = s_scopy_slot[EVQ_ADDR_W-1:0];
  assign scopy_addr = slot_strip_base_reg[scopy_slot] + {{(TSTORE_ADDR_W - CNT) {1'b0}}, s_scopy_index};

  bcp_derand_tower_store #(
      .TSTORE_DEPTH (TSTORE_DEPTH),
      .TSTORE_ADDR_W(TSTORE_ADDR_W),
      .EVQ_ADDR_W   (EVQ_ADDR_W)
  ) u_tower_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_tower_valid (s_tcopy_valid),
      .s_tower_slot  (tcopy_slot),
      .s_tower_addr  (tcopy_addr),
      .s_tower_empty (s_tcopy_empty),
      .s_tower_data  (s_tcopy_data),
      .s_strip_valid (s_scopy_valid),
      .s_strip_slot  (scopy_slot),
      .s_strip_addr  (scopy_addr),
      .s_strip_empty (s_scopy_empty),
      .s_strip_data  (s_scopy_data),
      .m_header_valid(header_valid),
      .m_header_slot (header_slot),
      .m_header_empty(header_empty),
      .m_header_strip(header_strip),
      .meta_read     (meta_read),
      .tile_read     (tile_read),
      .issue_tile    (issue_tile),
      .read_addr     (slice_tower_addr),
      .tile_rdata    (tile_rdata),
      .info_rdata    (info_rdata),
      .header_rdata  (header_rdata)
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

  // jet store: one ram per jet frame word, at the result entries that follow
  // the event's result slices, so jet and result copies never share a port
  assign jcopy_slot = s_jcopy_slot[EVQ_ADDR_W-1:0];
  assign jcopy_addr = slot_jet_base_reg[jcopy_slot] + {{(RSTORE_ADDR_W - CNT) {1'b0}}, s_jcopy_index};

  genvar jword;
  generate
    for (jword = 0; jword < `BCP_JET_SLICE_WORDS; jword = jword + 1) begin : g_jet
      bcp_ram_1p #(
          .WIDTH (WORD),
          .DEPTH (RSTORE_DEPTH),
          .ADDR_W(RSTORE_ADDR_W)
      ) u_jet_ram (
          .clk  (clk),
          .en   (s_jcopy_valid || (jet_read && issue_result_word == jword)),
          .we   (s_jcopy_valid),
          .addr (s_jcopy_valid ? jcopy_addr : slice_jet_addr),
          .wdata(s_jcopy_empty ? {WORD{1'b0}} : s_jcopy_data[jword*WORD+:WORD]),
          .rdata(jet_rdata[jword*WORD+:WORD])
      );
    end
  endgenerate

  // side store: one ram per side frame word, at the result entries after the jet slices
  assign xcopy_slot = s_xcopy_slot[EVQ_ADDR_W-1:0];
  assign xcopy_addr = slot_side_base_reg[xcopy_slot] + {{(RSTORE_ADDR_W - CNT) {1'b0}}, s_xcopy_index};

  genvar xword;
  generate
    for (xword = 0; xword < `BCP_SIDE_ROW_WORDS; xword = xword + 1) begin : g_side
      bcp_ram_1p #(
          .WIDTH (WORD),
          .DEPTH (RSTORE_DEPTH),
          .ADDR_W(RSTORE_ADDR_W)
      ) u_side_ram (
          .clk  (clk),
          .en   (s_xcopy_valid || (side_read && issue_result_word == xword)),
          .we   (s_xcopy_valid),
          .addr (s_xcopy_valid ? xcopy_addr : slice_side_addr),
          .wdata(s_xcopy_empty ? {WORD{1'b0}} : s_xcopy_data[xword*WORD+:WORD]),
          .rdata(side_rdata[xword*WORD+:WORD])
      );
    end
  endgenerate

  // oldest event, ready once every slice is copied
  assign event_waiting = (unstarted_reg != 0);
  assign event_empty = slot_empty_reg[start_slot_reg];
  assign event_copied = (slot_towers_due_reg[start_slot_reg] == 0) &&
      (slot_strips_due_reg[start_slot_reg] == 0) &&
      (slot_results_due_reg[start_slot_reg] == 0) && (slot_jets_due_reg[start_slot_reg] == 0) &&
      (slot_sides_due_reg[start_slot_reg] == 0);

  // readout formatter
  bcp_derand_format #(
      .TSTORE_ADDR_W(TSTORE_ADDR_W),
      .RSTORE_ADDR_W(RSTORE_ADDR_W)
  ) u_format (
      .clk               (clk),
      .rst_n             (rst_n),
      .event_waiting     (event_waiting),
      .event_copied      (event_copied),
      .event_empty       (event_empty),
      .desc_read         (desc_read),
      .desc_rdata        (desc_rdata),
      .event_done        (event_done),
      .tower_write       (s_tcopy_valid || s_scopy_valid),
      .header_write      (header_valid),
      .result_write      (s_rcopy_valid),
      .jet_write         (s_jcopy_valid),
      .side_write        (s_xcopy_valid),
      .meta_read         (meta_read),
      .tile_read         (tile_read),
      .issue_tile        (issue_tile),
      .slice_tower_addr  (slice_tower_addr),
      .tile_rdata        (tile_rdata),
      .info_rdata        (info_rdata),
      .header_rdata      (header_rdata),
      .result_read       (result_read),
      .issue_result_word (issue_result_word),
      .slice_result_addr (slice_result_addr),
      .result_rdata      (result_rdata),
      .jet_read          (jet_read),
      .slice_jet_addr    (slice_jet_addr),
      .jet_rdata         (jet_rdata),
      .side_read         (side_read),
      .slice_side_addr   (slice_side_addr),
      .side_rdata        (side_rdata),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tlast      (m_axis_tlast),
      .port_free         (port_free),
      .port_free_ngroups (port_free_ngroups),
      .port_free_nentries(port_free_nentries),
      .s1_push           (s1_push),
      .item_full         (item_full),
      .out_push          (out_push),
      .out_full          (out_full),
      .acc_count         (acc_count_reg),
      .group_count       (group_count_reg),
      .state             (state_reg)
  );

endmodule
