`include "bcp_defines.vh"

module bcp_control (
    input wire clk,
    input wire rst_n,

    input  wire [`BCP_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [ `BCP_REG_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`BCP_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [ `BCP_REG_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    input wire s_timing_valid,
    input wire s_timing_bcr,
    input wire s_timing_ecr,
    input wire s_timing_accept,

    output wire [                        `BCP_REG_ADDR_W-1:0] m_reg_addr,
    output wire [                        `BCP_REG_DATA_W-1:0] m_reg_wdata,
    output wire                                               m_reg_write,
    output wire                                               m_reg_read,
    output wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] m_reg_sel,
    input  wire [`BCP_RB_UNITS_WITH_SIDE*`BCP_REG_DATA_W-1:0] s_reg_rdata,
    input  wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] s_reg_ack,
    input  wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] s_reg_err,

    output wire                         m_xing_valid,
    output wire [     `BCP_BUNCH_W-1:0] m_xing_bunch,
    output wire [       `BCP_SEQ_W-1:0] m_xing_seq,
    output wire                         m_xing_accept,
    output wire [     `BCP_EVENT_W-1:0] m_xing_event,
    output wire                         m_xing_commit,
    output wire                         m_timing_resync,
    output wire [`BCP_NUM_RX_LINKS-1:0] m_link_resync,
    output wire                         m_bcr_recover,

    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_select,
    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_valid,
    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_sof,
    output wire [`BCP_NUM_RX_LINKS*`BCP_WORD_W-1:0] m_play_data,

    input wire                               s_release,
    input wire [             `BCP_SEQ_W-1:0] s_release_seq,
    input wire                               s_aligned_valid,
    input wire [      `BCP_WORD_INDEX_W-1:0] s_aligned_index,
    input wire [      `BCP_LINKS_DATA_W-1:0] s_aligned_data,
    input wire [           `BCP_BUNCH_W-1:0] s_aligned_bunch,
    input wire [        `BCP_ALL_LSTS_W-1:0] s_aligned_status,
    input wire [`BCP_STRIP_LINKS_DATA_W-1:0] s_aligned_strip_data,
    input wire                               s_row_valid,
    input wire [         `BCP_NUM_LINKS-1:0] s_row_zeroed,
    input wire [     `BCP_MAP_VERSION_W-1:0] s_row_map_version,
    input wire                               s_strip_row_valid,
    input wire [   `BCP_NUM_STRIP_LINKS-1:0] s_strip_row_zeroed,
    input wire [     `BCP_MAP_VERSION_W-1:0] s_strip_row_map_version,

    input wire                              s_side_release,
    input wire [     `BCP_SIDE_DELAY_W-1:0] s_side_delay,
    input wire [   `BCP_NUM_SIDE_LINKS-1:0] s_side_keep,
    input wire                              s_side_delay_change,
    input wire                              s_side_commit_done,
    input wire                              s_side_aligned_valid,
    input wire [     `BCP_WORD_INDEX_W-1:0] s_side_aligned_index,
    input wire [`BCP_SIDE_LINKS_DATA_W-1:0] s_side_aligned_data,
    input wire [      `BCP_SIDE_LSTS_W-1:0] s_side_aligned_status,
    input wire [          `BCP_BUNCH_W-1:0] s_side_aligned_bunch,
    input wire [            `BCP_SEQ_W-1:0] s_side_aligned_seq,
    input wire [   `BCP_NUM_SIDE_LINKS-1:0] s_side_error,
    input wire                              s_readout_side_too_many,

    output wire m_commit_armed,
    output wire m_commit_pending,
    output wire m_commit_side_change,
    input  wire s_commit_done,

    input  wire [      `BCP_NUM_LINKS-1:0] s_rx_locked,
    input  wire [   `BCP_NUM_RX_LINKS-1:0] s_rx_error,
    input  wire [  `BCP_NUM_ALL_LINKS-1:0] s_align_error,
    input  wire [`BCP_NUM_STRIP_LINKS-1:0] s_strip_enable,
    input  wire [                     7:0] s_align_latency,
    input  wire [                     1:0] s_readout_error,
    input  wire                            s_readout_busy,
    input  wire                            s_readout_margin_short,
    output wire                            irq
);

  localparam [31:0] VERSION_VALUE = `BCP_VERSION_SIDE_VALUE;
  localparam [31:0] ERROR_MASK = 32'h0FFF001F;
  localparam [15:0] TIMING_ERRORS_MAX = 16'hFFFF;

  localparam ERR_TIMING = 0;
  localparam ERR_RX = 1;
  localparam ERR_ALIGN = 2;
  localparam ERR_TRUNCATED = 3;
  localparam ERR_LOST = 4;
  localparam ERR_LINK_LSB = 16;
  localparam LINK_ERROR_W = `BCP_NUM_STRIP_LINKS + `BCP_NUM_SIDE_LINKS;
  localparam [`BCP_AXIL_ADDR_W-1:0] SIDE_DELAY_BYTE = `BCP_ADDR_SIDE_DELAY;
  localparam [`BCP_REG_ADDR_W-1:0] SIDE_DELAY_WORD = SIDE_DELAY_BYTE[`BCP_AXIL_ADDR_W-1:2];

  // a moved bcr resyncs the links in P0 + D + 1, D being the first d from 6 on with
  // d + 22 >= the aligner's latency of P0 + d - 1. Up to the release of crossing n - 2 that
  // latency is the one n - 2 is released with. D is 6 once n - 2 or n - 1 left by P0 + 4.
  localparam [7:0] RECOVERY_FIRST = 8'd6;
  localparam [7:0] RECOVERY_MARGIN = 8'd22;
  localparam [7:0] LATENCY_RESET = 8'd40;

  localparam CTRL_RESYNC = 0;
  localparam COMMIT_ARM = 0;
  localparam COMMIT_CANCEL = 1;

  wire                                               local_write;
  wire [                       `BCP_AXIL_ADDR_W-1:0] local_addr;
  wire [                        `BCP_REG_DATA_W-1:0] local_wdata;
  reg  [                        `BCP_REG_DATA_W-1:0] local_rdata;
  reg                                                local_err;

  wire                                               phase_set;
  wire                                               record_fire;
  wire [                           `BCP_BUNCH_W-1:0] record_bunch;
  wire                                               timing_error;
  wire                                               bcr_moved;
  wire                                               bcr_error;
  wire [                           `BCP_EVENT_W-1:0] event_count;
  wire [                                       31:0] accept_count;
  wire                                               record_commit;
  reg                                                resync_request;

  reg  [                                       15:0] timing_errors_reg;
  reg  [                                       15:0] timing_errors_next;
  reg  [                           `BCP_BUNCH_W-1:0] target_reg;
  reg  [                           `BCP_BUNCH_W-1:0] target_next;
  reg                                                armed_reg;
  reg                                                armed_next;
  reg                                                pending_reg;
  reg                                                pending_next;
  reg  [                                        7:0] commits_reg;
  reg  [                                        7:0] commits_next;
  reg  [                                       31:0] error_status_reg;
  reg  [                                       31:0] error_status_next;
  reg  [                                       31:0] irq_enable_reg;
  reg  [                                       31:0] irq_enable_next;
  reg  [                                       31:0] scratch_reg;
  reg  [                                       31:0] scratch_next;
  reg  [                           LINK_ERROR_W-1:0] strip_error_status_reg;
  reg  [                           LINK_ERROR_W-1:0] strip_error_status_next;
  reg  [                           LINK_ERROR_W-1:0] strip_irq_enable_reg;
  reg  [                           LINK_ERROR_W-1:0] strip_irq_enable_next;
  reg  [                      `BCP_NUM_RX_LINKS-1:0] link_resync_reg;
  reg  [                      `BCP_NUM_RX_LINKS-1:0] link_resync_next;
  reg                                                side_change_reg;
  reg                                                side_change_next;
  reg  [                                        7:0] latency_reg;
  reg                                                released_valid_reg;
  reg  [                             `BCP_SEQ_W-1:0] released_seq_reg;
  wire                                               released_recent;
  reg                                                recovery_on_reg;
  reg                                                recovery_on_next;
  reg                                                recovery_short_reg;
  reg                                                recovery_short_next;
  reg  [                                        7:0] recovery_age_reg;
  reg  [                                        7:0] recovery_age_next;
  wire                                               recovery_fire;

  // playback and spy answer on their own select, which stays inside the unit
  wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] reg_sel_all;
  wire                                               reg_write_all;
  wire                                               reg_read_all;
  wire [                        `BCP_REG_DATA_W-1:0] play_reg_rdata;
  wire                                               play_reg_ack;
  wire                                               play_reg_err;
  wire [                      `BCP_NUM_RX_LINKS-1:0] play_resync;
  wire [`BCP_RB_UNITS_WITH_SIDE*`BCP_REG_DATA_W-1:0] reg_rdata_all;
  wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] reg_ack_all;
  wire [                `BCP_RB_UNITS_WITH_SIDE-1:0] reg_err_all;

  genvar unit;
  generate
    for (unit = 0; unit < `BCP_RB_UNITS_WITH_SIDE; unit = unit + 1) begin : g_unit
      if (unit == `BCP_RB_PLAY) begin : g_play
        assign reg_rdata_all[unit*`BCP_REG_DATA_W+:`BCP_REG_DATA_W] = play_reg_rdata;
        assign reg_ack_all[unit] = play_reg_ack;
        assign reg_err_all[unit] = play_reg_err;
        assign m_reg_sel[unit] = 1'b0;
      end else begin : g_bus
        assign reg_rdata_all[unit*`BCP_REG_DATA_W+:`BCP_REG_DATA_W] =
            s_reg_rdata[unit*`BCP_REG_DATA_W+:`BCP_REG_DATA_W];
        assign reg_ack_all[unit] = s_reg_ack[unit];
        assign reg_err_all[unit] = s_reg_err[unit];
        assign m_reg_sel[unit] = reg_sel_all[unit];
      end
    end
  endgenerate

  bcp_control_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .local_write   (local_write),
      .local_addr    (local_addr),
      .local_wdata   (local_wdata),
      .local_rdata   (local_rdata),
      .local_err     (local_err),
      .commit_pending(pending_reg),
      .m_reg_addr    (m_reg_addr),
      .m_reg_wdata   (m_reg_wdata),
      .m_reg_write   (reg_write_all),
      .m_reg_read    (reg_read_all),
      .m_reg_sel     (reg_sel_all),
      .s_reg_rdata   (reg_rdata_all),
      .s_reg_ack     (reg_ack_all),
      .s_reg_err     (reg_err_all)
  );

  assign m_reg_write = reg_write_all && !reg_sel_all[`BCP_RB_PLAY];
  assign m_reg_read  = reg_read_all && !reg_sel_all[`BCP_RB_PLAY];

  bcp_control_timing u_timing (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_timing_valid (s_timing_valid),
      .s_timing_bcr   (s_timing_bcr),
      .s_timing_ecr   (s_timing_ecr),
      .s_timing_accept(s_timing_accept),
      .resync_request (resync_request),
      .record_commit  (record_commit),
      .phase_set      (phase_set),
      .record_fire    (record_fire),
      .record_bunch   (record_bunch),
      .timing_error   (timing_error),
      .bcr_moved      (bcr_moved),
      .bcr_error      (bcr_error),
      .event_count    (event_count),
      .accept_count   (accept_count),
      .m_xing_valid   (m_xing_valid),
      .m_xing_bunch   (m_xing_bunch),
      .m_xing_seq     (m_xing_seq),
      .m_xing_accept  (m_xing_accept),
      .m_xing_event   (m_xing_event),
      .m_xing_commit  (m_xing_commit),
      .m_timing_resync(m_timing_resync)
  );

  // commit state as software sees it
  wire       target_issued;
  wire       armed_status;
  wire [1:0] commit_cmd;
  wire       target_near;
  wire       arm_ok;
  wire       cancel_ok;

  assign target_issued = m_xing_valid && m_xing_commit;
  assign armed_status = armed_reg && !target_issued;
  assign commit_cmd = local_wdata[1:0];

  assign target_near = (target_reg == m_xing_bunch)
      || (target_reg == ((m_xing_bunch == `BCP_BUNCH_LAST) ? {`BCP_BUNCH_W{1'b0}} : m_xing_bunch + 1'b1));

  assign arm_ok = local_write && (local_addr == `BCP_ADDR_COMMIT_CTRL)
      && (commit_cmd == (2'b01 << COMMIT_ARM))
      && !pending_reg && phase_set && !s_readout_margin_short && !s_readout_side_too_many
      && (target_reg <= `BCP_BUNCH_LAST) && !target_near;

  assign cancel_ok = local_write && (local_addr == `BCP_ADDR_COMMIT_CTRL)
      && (commit_cmd == (2'b01 << COMMIT_CANCEL))
      && armed_status;

  // a CANCEL in the closing cycle still wins, an ARM there already counts
  assign record_commit = record_fire && (record_bunch == target_reg)
      && ((armed_reg && !cancel_ok) || arm_ok);

  // register reads
  always @(*) begin
    local_rdata = {`BCP_REG_DATA_W{1'b0}};
    local_err   = 1'b0;
    case (local_addr)
      `BCP_ADDR_ID: local_rdata = `BCP_ID_VALUE;
      `BCP_ADDR_VERSION: local_rdata = VERSION_VALUE;
      `BCP_ADDR_CONTROL: local_rdata = {`BCP_REG_DATA_W{1'b0}};
      `BCP_ADDR_STATUS: local_rdata = {28'd0, s_readout_busy, pending_reg, armed_status, phase_set};
      `BCP_ADDR_BUNCH: local_rdata = {20'd0, m_xing_bunch};
      `BCP_ADDR_EVENT: local_rdata = {8'd0, event_count};
      `BCP_ADDR_TIMING_ERRORS: local_rdata = {16'd0, timing_errors_reg};
      `BCP_ADDR_LINK_RESYNC: local_rdata = {`BCP_REG_DATA_W{1'b0}};
      `BCP_ADDR_COMMIT_TARGET: local_rdata = {20'd0, target_reg};
      `BCP_ADDR_COMMIT_CTRL: local_rdata = {`BCP_REG_DATA_W{1'b0}};
      `BCP_ADDR_COMMIT_STATUS: local_rdata = {16'd0, commits_reg, 6'd0, pending_reg, armed_status};
      `BCP_ADDR_ERROR_STATUS: local_rdata = error_status_reg;
      `BCP_ADDR_IRQ_ENABLE: local_rdata = irq_enable_reg;
      `BCP_ADDR_ACCEPT_COUNT: local_rdata = accept_count;
      `BCP_ADDR_SCRATCH: local_rdata = scratch_reg;
      `BCP_ADDR_STRIP_ERROR_STATUS:
      local_rdata = {{(`BCP_REG_DATA_W - LINK_ERROR_W) {1'b0}}, strip_error_status_reg};
      `BCP_ADDR_STRIP_IRQ_ENABLE:
      local_rdata = {{(`BCP_REG_DATA_W - LINK_ERROR_W) {1'b0}}, strip_irq_enable_reg};
      default: local_err = 1'b1;
    endcase

    // refused writes
    if (local_write) begin
      case (local_addr)
        `BCP_ADDR_ID,
        `BCP_ADDR_VERSION,
        `BCP_ADDR_STATUS,
        `BCP_ADDR_BUNCH,
        `BCP_ADDR_EVENT,
        `BCP_ADDR_COMMIT_STATUS,
        `BCP_ADDR_ACCEPT_COUNT:
        local_err = 1'b1;
        `BCP_ADDR_COMMIT_TARGET: local_err = pending_reg;
        `BCP_ADDR_COMMIT_CTRL: begin
          case (commit_cmd)
            2'b01:   local_err = !arm_ok;
            2'b10:   local_err = pending_reg && !cancel_ok;
            2'b11:   local_err = 1'b1;
            default: local_err = 1'b0;
          endcase
        end
        default: ;
      endcase
    end
  end

  // last released crossing; in the close of n, m_xing_seq still holds n - 1
  assign released_recent = released_valid_reg &&
      ((released_seq_reg == m_xing_seq) || (released_seq_reg == m_xing_seq - 1'b1));

  // recovery search: d in recovery_age_reg, latency of P0 + d - 1 in latency_reg
  assign recovery_fire = recovery_on_reg &&
      (recovery_short_reg || (recovery_age_reg + RECOVERY_MARGIN >= latency_reg));

  // a disabled strip link sets no error bit
  // A side input's errors count while its lane keeps words, from S + 1 of the enabling token
  // crossing, when the receiver's output of port cycle S - 1 arrives. The active SIDE_ENABLE
  // would change up to 548 cycles earlier, at R + 3.
  wire [`BCP_NUM_RX_LINKS-1:0] link_enable;
  wire [`BCP_NUM_RX_LINKS-1:0] rx_error;
  wire [`BCP_NUM_RX_LINKS-1:0] align_error;
  wire [   `BCP_NUM_LINKS-1:0] tower_error;
  reg  [                 31:0] error_set;
  wire [     LINK_ERROR_W-1:0] strip_error_set;

  assign link_enable = {s_side_keep, s_strip_enable, {`BCP_NUM_LINKS{1'b1}}};
  assign rx_error    = s_rx_error & link_enable;
  assign align_error = {s_side_error, s_align_error} & link_enable;
  assign tower_error = rx_error[`BCP_NUM_LINKS-1:0] | align_error[`BCP_NUM_LINKS-1:0];

  always @(*) begin
    error_set                               = 32'd0;
    error_set[ERR_TIMING]                   = timing_error || bcr_error;
    error_set[ERR_RX]                       = |rx_error;
    error_set[ERR_ALIGN]                    = |align_error;
    error_set[ERR_TRUNCATED]                = s_readout_error[0];
    error_set[ERR_LOST]                     = s_readout_error[1];
    error_set[ERR_LINK_LSB+:`BCP_NUM_LINKS] = tower_error;
  end

  assign strip_error_set = rx_error[`BCP_FIRST_STRIP_LINK+:LINK_ERROR_W]
      | align_error[`BCP_FIRST_STRIP_LINK+:LINK_ERROR_W];

  // strip link status
  always @(*) begin
    strip_error_status_next = strip_error_status_reg;
    strip_irq_enable_next   = strip_irq_enable_reg;
    if (local_write && !local_err) begin
      case (local_addr)
        `BCP_ADDR_STRIP_ERROR_STATUS:
        strip_error_status_next = strip_error_status_reg & ~local_wdata[LINK_ERROR_W-1:0];
        `BCP_ADDR_STRIP_IRQ_ENABLE: strip_irq_enable_next = local_wdata[LINK_ERROR_W-1:0];
        default: ;
      endcase
    end
    strip_error_status_next = strip_error_status_next | strip_error_set;
  end

  // register writes and status updates
  always @(*) begin
    resync_request      = 1'b0;
    timing_errors_next  = timing_errors_reg;
    target_next         = target_reg;
    armed_next          = armed_reg;
    pending_next        = pending_reg;
    commits_next        = commits_reg;
    error_status_next   = error_status_reg;
    irq_enable_next     = irq_enable_reg;
    scratch_next        = scratch_reg;
    link_resync_next    = {`BCP_NUM_RX_LINKS{1'b0}};
    side_change_next    = side_change_reg;
    recovery_on_next    = recovery_on_reg && !recovery_fire;
    recovery_short_next = recovery_short_reg;
    recovery_age_next   = recovery_age_reg;

    if (local_write && !local_err) begin
      case (local_addr)
        `BCP_ADDR_CONTROL:       resync_request = local_wdata[CTRL_RESYNC];
        `BCP_ADDR_TIMING_ERRORS: timing_errors_next = 16'd0;
        `BCP_ADDR_LINK_RESYNC:   link_resync_next = local_wdata[`BCP_NUM_RX_LINKS-1:0];
        `BCP_ADDR_COMMIT_TARGET: target_next = local_wdata[`BCP_BUNCH_W-1:0];
        `BCP_ADDR_ERROR_STATUS:  error_status_next = error_status_reg & ~local_wdata;
        `BCP_ADDR_IRQ_ENABLE:    irq_enable_next = local_wdata & ERROR_MASK;
        `BCP_ADDR_SCRATCH:       scratch_next = local_wdata;
        default:                 ;
      endcase
    end

    // counting after a clear in the same cycle leaves 1
    if (timing_error && (timing_errors_next != TIMING_ERRORS_MAX)) begin
      timing_errors_next = timing_errors_next + 1'b1;
    end
    if (bcr_error && (timing_errors_next != TIMING_ERRORS_MAX)) begin
      timing_errors_next = timing_errors_next + 1'b1;
    end

    // bcr recovery: resync links 0 to 21 once the old frames are past, the side aligner
    // resyncs its own inputs on the side schedule
    if (recovery_on_reg) begin
      recovery_age_next = recovery_age_reg + 1'b1;
    end
    if (recovery_fire) begin
      link_resync_next[`BCP_NUM_ALL_LINKS-1:0] = {`BCP_NUM_ALL_LINKS{1'b1}};
    end
    if (bcr_moved) begin
      recovery_on_next    = 1'b1;
      recovery_short_next = released_recent;
      recovery_age_next   = RECOVERY_FIRST;
    end

    error_status_next = error_status_next | error_set;

    // commit scheduler
    if (arm_ok) begin
      armed_next       = 1'b1;
      pending_next     = 1'b1;
      side_change_next = s_side_delay_change;
    end
    if (cancel_ok) begin
      armed_next   = 1'b0;
      pending_next = 1'b0;
    end
    if (target_issued) begin
      armed_next = 1'b0;
    end
    if ((side_change_reg ? s_side_commit_done : s_commit_done) && pending_reg && !armed_reg) begin
      pending_next = 1'b0;
      commits_next = commits_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      timing_errors_reg  <= 16'd0;
      target_reg         <= {`BCP_BUNCH_W{1'b0}};
      armed_reg          <= 1'b0;
      pending_reg        <= 1'b0;
      commits_reg        <= 8'd0;
      error_status_reg   <= 32'd0;
      irq_enable_reg     <= 32'd0;
      scratch_reg        <= 32'd0;
      link_resync_reg    <= {`BCP_NUM_RX_LINKS{1'b0}};
      side_change_reg    <= 1'b0;
      latency_reg        <= LATENCY_RESET;
      recovery_on_reg    <= 1'b0;
      recovery_short_reg <= 1'b0;
      recovery_age_reg   <= 8'd0;
    end else begin
      timing_errors_reg  <= timing_errors_next;
      target_reg         <= target_next;
      armed_reg          <= armed_next;
      pending_reg        <= pending_next;
      commits_reg        <= commits_next;
      error_status_reg   <= error_status_next;
      irq_enable_reg     <= irq_enable_next;
      scratch_reg        <= scratch_next;
      link_resync_reg    <= link_resync_next;
      side_change_reg    <= side_change_next;
      latency_reg        <= s_align_latency;
      recovery_on_reg    <= recovery_on_next;
      recovery_short_reg <= recovery_short_next;
      recovery_age_reg   <= recovery_age_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      strip_error_status_reg <= {LINK_ERROR_W{1'b0}};
      strip_irq_enable_reg   <= {LINK_ERROR_W{1'b0}};
    end else begin
      strip_error_status_reg <= strip_error_status_next;
      strip_irq_enable_reg   <= strip_irq_enable_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) released_valid_reg <= 1'b0;
    else if (s_release) released_valid_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (s_release) released_seq_reg <= s_release_seq;
  end

  // the side delay of each crossing for its side playback slots. The shadow value is taken
  // from accepted bus writes because the side aligner makes it active only at R + 2 of the
  // token crossing, after the token's slots are sampled.
  reg  [`BCP_SIDE_DELAY_W-1:0] side_delay_shadow_reg;
  reg  [`BCP_SIDE_DELAY_W-1:0] side_delay_record_reg;
  reg                          side_delay_write_reg;
  wire [`BCP_SIDE_DELAY_W-1:0] record_side_delay;
  wire                         record_side_drop;

  always @(posedge clk) begin
    if (!rst_n) begin
      side_delay_write_reg  <= 1'b0;
      side_delay_shadow_reg <= {`BCP_SIDE_DELAY_W{1'b0}};
      side_delay_record_reg <= {`BCP_SIDE_DELAY_W{1'b0}};
    end else begin
      if (reg_write_all || reg_read_all) begin
        side_delay_write_reg <= reg_write_all && reg_sel_all[`BCP_RB_SIDE_ALIGN]
            && (m_reg_addr == SIDE_DELAY_WORD);
      end else if (s_reg_ack[`BCP_RB_SIDE_ALIGN]) begin
        side_delay_write_reg <= 1'b0;
      end
      if (side_delay_write_reg && s_reg_ack[`BCP_RB_SIDE_ALIGN] && !s_reg_err[`BCP_RB_SIDE_ALIGN]) begin
        side_delay_shadow_reg <= m_reg_wdata[`BCP_SIDE_DELAY_W-1:0];
      end
      if (target_issued) side_delay_record_reg <= side_delay_shadow_reg;
    end
  end

  assign record_side_delay = target_issued ? side_delay_shadow_reg : side_delay_record_reg;
  assign record_side_drop  = target_issued && (side_delay_shadow_reg != side_delay_record_reg);

  wire strip_irq;

  assign strip_irq            = |(strip_error_status_reg & strip_irq_enable_reg);
  assign m_link_resync        = link_resync_reg | play_resync;
  assign m_bcr_recover        = bcr_moved;
  assign m_commit_armed       = armed_reg;
  assign m_commit_pending     = pending_reg;
  assign m_commit_side_change = side_change_reg;
  assign irq                  = |(error_status_reg & irq_enable_reg) || strip_irq;

  bcp_control_playspy u_playspy (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_xing_valid           (m_xing_valid),
      .s_xing_bunch           (m_xing_bunch),
      .s_xing_seq             (m_xing_seq),
      .s_xing_side_delay      (record_side_delay),
      .s_xing_side_drop       (record_side_drop),
      .s_side_delay_shadow    (side_delay_shadow_reg),
      .s_release              (s_release),
      .s_release_seq          (s_release_seq),
      .s_aligned_valid        (s_aligned_valid),
      .s_aligned_index        (s_aligned_index),
      .s_aligned_data         (s_aligned_data),
      .s_aligned_bunch        (s_aligned_bunch),
      .s_aligned_status       (s_aligned_status),
      .s_aligned_strip_data   (s_aligned_strip_data),
      .s_row_valid            (s_row_valid),
      .s_row_zeroed           (s_row_zeroed),
      .s_row_map_version      (s_row_map_version),
      .s_strip_row_valid      (s_strip_row_valid),
      .s_strip_row_zeroed     (s_strip_row_zeroed),
      .s_strip_row_map_version(s_strip_row_map_version),
      .s_side_delay           (s_side_delay),
      .s_side_aligned_valid   (s_side_aligned_valid),
      .s_side_aligned_index   (s_side_aligned_index),
      .s_side_aligned_data    (s_side_aligned_data),
      .s_side_aligned_status  (s_side_aligned_status),
      .s_side_aligned_bunch   (s_side_aligned_bunch),
      .s_side_aligned_seq     (s_side_aligned_seq),
      .s_reg_addr             (m_reg_addr),
      .s_reg_wdata            (m_reg_wdata),
      .s_reg_write            (reg_write_all),
      .s_reg_read             (reg_read_all),
      .s_reg_sel              (reg_sel_all[`BCP_RB_PLAY]),
      .m_reg_rdata            (play_reg_rdata),
      .m_reg_ack              (play_reg_ack),
      .m_reg_err              (play_reg_err),
      .m_play_select          (m_play_select),
      .m_play_valid           (m_play_valid),
      .m_play_sof             (m_play_sof),
      .m_play_data            (m_play_data),
      .m_play_resync          (play_resync)
  );

  // byte strobes are ignored, link lock is not reported here, the playback select has no
  // bus slot and the side spy follows the side aligned words rather than the release pulse
  wire unused_inputs;

  assign unused_inputs = &{
    1'b0,
    s_axil_wstrb,
    s_rx_locked,
    s_reg_rdata[`BCP_RB_PLAY*`BCP_REG_DATA_W+:`BCP_REG_DATA_W],
    s_reg_ack[`BCP_RB_PLAY],
    s_reg_err[`BCP_RB_PLAY],
    s_side_release
  };

endmodule
