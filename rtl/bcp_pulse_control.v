`include "bcp_defines.vh"
`include "bcp_pulse_defines.vh"

module bcp_pulse_control (
    input wire clk,
    input wire rst_n,

    input wire s_timing_valid,
    input wire s_timing_bcr,
    input wire s_timing_ecr,
    input wire s_timing_accept,

    input  wire [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                              s_axil_awvalid,
    output wire                              s_axil_awready,
    input  wire [                      31:0] s_axil_wdata,
    input  wire [                       3:0] s_axil_wstrb,
    input  wire                              s_axil_wvalid,
    output wire                              s_axil_wready,
    output wire [                       1:0] s_axil_bresp,
    output wire                              s_axil_bvalid,
    input  wire                              s_axil_bready,
    input  wire [`BCP_PULSE_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                              s_axil_arvalid,
    output wire                              s_axil_arready,
    output wire [                      31:0] s_axil_rdata,
    output wire [                       1:0] s_axil_rresp,
    output wire                              s_axil_rvalid,
    input  wire                              s_axil_rready,

    output wire                                 phase_zero,
    output wire                                 run_restart,
    output wire                                 xing_record,
    output wire [`BCP_PULSE_SAMPLE_PHASE_W-1:0] sample_phase,
    output wire                                 phase_change,

    output wire                              play_enable,
    output wire [`BCP_PULSE_CROSSINGS_W-1:0] play_length,
    input  wire                              play_active,
    output wire                              play_en,
    output wire                              play_we,
    output wire [ `BCP_PULSE_BUF_ADDR_W-1:0] play_addr,
    output wire [                      63:0] play_wdata,
    input  wire [                      63:0] play_rdata,

    input wire        s_word_valid,
    input wire [63:0] s_spy_word,
    input wire        s_bad_valid,
    input wire        s_bad,
    input wire        s_bad_run_start,

    output wire [    `BCP_PULSE_LANES*`BCP_PULSE_COEFS_W-1:0] filter_coefs,
    output wire [                    `BCP_PULSE_LANES*39-1:0] peak_tables,
    output wire [     `BCP_PULSE_LANES*`BCP_PULSE_GAIN_W-1:0] calib_gain,
    output wire [`BCP_PULSE_LANES*`BCP_PULSE_NOISE_CUT_W-1:0] calib_noise_cut,
    output wire [                       `BCP_PULSE_LANES-1:0] calib_enable,

    output wire                    frame_start,
    output wire [`BCP_BUNCH_W-1:0] frame_bunch,
    output wire                    frame_marked,

    input wire [63:0] s_link_data,
    input wire        s_link_valid,
    input wire        s_link_sof
);

  localparam COUNT_W = `BCP_PULSE_COUNT_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam PHASE_W = `BCP_PULSE_SAMPLE_PHASE_W;
  localparam CROSS_W = `BCP_PULSE_CROSSINGS_W;
  localparam ADDR_W = `BCP_PULSE_BUF_ADDR_W;

  // pass line, one stage per cycle from 7 to 31 cycles after phase 0
  localparam FIRST_AGE = 7;
  localparam LAST_AGE = 31;
  localparam STAGES = LAST_AGE - FIRST_AGE + 1;
  localparam LINE_W = 13;
  localparam L_VALID = 0;
  localparam L_SEQ = 1;
  localparam L_NEW_FILTER = 4;
  localparam L_NEW_REST = 5;
  localparam L_COEF_MARK = 6;
  localparam L_COMPLETE = 7;
  localparam L_FRAMED = 8;
  localparam L_SENT = 9;
  localparam L_DROPPED = 10;
  localparam L_MARKED = 11;
  localparam L_SPY = 12;

  localparam [1:0] ERR_TIMING = 2'd0;
  localparam [1:0] ERR_BAD = 2'd1;
  localparam [1:0] ERR_MARKED = 2'd2;
  localparam [1:0] ERR_DROPPED = 2'd3;

  // register port
  wire                              access_valid;
  wire                              access_write;
  wire [`BCP_PULSE_AXIL_ADDR_W-1:0] access_addr;
  wire [                      31:0] access_wdata;
  reg                               reply_valid;
  reg                               reply_err;
  reg  [                      31:0] reply_rdata;

  bcp_pulse_control_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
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
      .access_valid  (access_valid),
      .access_write  (access_write),
      .access_addr   (access_addr),
      .access_wdata  (access_wdata),
      .reply_valid   (reply_valid),
      .reply_err     (reply_err),
      .reply_rdata   (reply_rdata)
  );

  // local timing
  wire                    resync_request;
  wire                    record_commit;
  wire                    phase_set;
  wire                    record_fire;
  wire [`BCP_BUNCH_W-1:0] record_bunch;
  wire                    timing_error;
  wire                    bcr_moved;
  wire                    bcr_error;
  wire [`BCP_EVENT_W-1:0] event_count;
  wire [            31:0] accept_count;
  wire                    xing_valid;
  wire [`BCP_BUNCH_W-1:0] xing_bunch;
  wire [  `BCP_SEQ_W-1:0] xing_seq;
  wire                    xing_accept;
  wire [`BCP_EVENT_W-1:0] xing_event;
  wire                    xing_commit;
  wire                    timing_resync;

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
      .m_xing_valid   (xing_valid),
      .m_xing_bunch   (xing_bunch),
      .m_xing_seq     (xing_seq),
      .m_xing_accept  (xing_accept),
      .m_xing_event   (xing_event),
      .m_xing_commit  (xing_commit),
      .m_timing_resync(timing_resync)
  );

  // phase 0 of every crossing; a restarting strobe is phase 0 in its own cycle
  reg  [`BCP_PHASE_W-1:0] phase_reg;
  reg  [`BCP_PHASE_W-1:0] phase_next;
  reg                     zero_ahead_reg;
  reg                     zero_ahead_next;
  wire                    restart;
  wire                    running;
  wire [`BCP_PHASE_W-1:0] phase_now;

  assign restart   = timing_resync || (s_timing_valid && !phase_set);
  assign running   = phase_set || restart;
  assign phase_now = restart ? {`BCP_PHASE_W{1'b0}} : phase_reg;

  always @(*) begin
    phase_next = phase_reg;
    if (running) begin
      phase_next = (phase_now == `BCP_WORDS_PER_XING - 1) ? {`BCP_PHASE_W{1'b0}} : phase_now + 1'b1;
    end
    zero_ahead_next = running && (phase_next == {`BCP_PHASE_W{1'b0}});
  end

  assign phase_zero  = restart || zero_ahead_reg;
  assign run_restart = restart;
  assign xing_record = xing_valid;

  // access decode, handshake cycle
  wire       region_control;
  wire       region_channel;
  wire       region_play_spy;
  wire       play_buffer;
  wire       spy_sample_buffer;
  wire       spy_frame_buffer;
  wire [8:0] buffer_word;
  wire       act_listed;

  assign buffer_word = access_addr[11:3];
  assign region_control = (access_addr[15:8] == 8'h00);
  assign region_channel = (access_addr[15:11] == 5'b00010)
      && (access_addr[10:5] < `BCP_PULSE_CHANNELS) && (access_addr[4:2] <= 3'd4);
  assign region_play_spy = (access_addr[15:8] == 8'h01);
  assign play_buffer = (access_addr[15:12] == 4'h2) && (buffer_word < `BCP_PULSE_PLAY_WORDS);
  assign spy_sample_buffer = (access_addr[15:12] == 4'h3)
      && (buffer_word < `BCP_PULSE_SPY_SAMPLE_WORDS);
  assign spy_frame_buffer = (access_addr[15:12] == 4'h4)
      && (buffer_word < `BCP_PULSE_SPY_FRAME_WORDS);
  assign act_listed = (region_play_spy && ((access_addr[7:0] == 8'h00)
      || (access_addr[7:0] == 8'h04) || (access_addr[7:0] == 8'h08)
      || (access_addr[7:4] == 4'h1))) || play_buffer;

  wire control_access;
  wire control_write;

  assign control_access = access_valid && region_control;
  assign control_write  = control_access && access_write;

  // commit scheduler
  reg  [`BCP_BUNCH_W-1:0] target_reg;
  reg  [`BCP_BUNCH_W-1:0] target_next;
  reg                     armed_reg;
  reg                     armed_next;
  reg                     pending_reg;
  reg                     pending_next;
  reg  [             7:0] commits_reg;
  reg  [             7:0] commits_next;
  reg  [             2:0] commit_age_reg;
  reg  [             2:0] commit_age_next;
  reg  [     PHASE_W-1:0] phase_shadow_reg;
  reg  [     PHASE_W-1:0] phase_shadow_next;
  reg  [     PHASE_W-1:0] phase_active_reg;
  reg  [     PHASE_W-1:0] phase_active_next;
  reg                     phase_switch_reg;
  reg                     phase_switch_next;
  reg                     phase_change_reg;
  reg                     phase_change_next;
  wire [             1:0] commit_cmd;
  wire                    target_near;
  wire                    arm_ok;
  wire                    cancel_ok;
  wire                    commit_copy;
  wire                    coefs_differ;
  wire                    target_issued;
  wire                    armed_status;

  assign commit_cmd = access_wdata[1:0];

  // the commit stays armed until the target's record is issued, because a restarting strobe in
  // phase 6 drops that record and the new crossing takes the target's bunch number
  assign target_issued = xing_valid && xing_commit;
  assign armed_status = armed_reg && !target_issued;

  assign target_near = (target_reg == xing_bunch)
      || (target_reg == ((xing_bunch == `BCP_BUNCH_LAST) ? {`BCP_BUNCH_W{1'b0}} : xing_bunch + 1'b1));

  assign arm_ok = control_write && (access_addr[7:0] == 8'h1C) && (commit_cmd == 2'b01)
      && !pending_reg && phase_set && (target_reg <= `BCP_BUNCH_LAST) && !target_near;

  assign cancel_ok = control_write && (access_addr[7:0] == 8'h1C) && (commit_cmd == 2'b10)
      && armed_status;

  // a CANCEL in the cycle before the record still wins
  assign record_commit = record_fire && (record_bunch == target_reg) && armed_reg && !cancel_ok;

  // pass line
  reg [STAGES*LINE_W-1:0] line_reg;
  reg [STAGES*LINE_W-1:0] line_next;
  reg [       LINE_W-1:0] pass_entry;
  reg [              2:0] pass_age;
  reg                     target_known;

  function [LINE_W-1:0] stage;
    input [STAGES*LINE_W-1:0] line;
    input integer age;
    begin
      stage = line[(age-FIRST_AGE)*LINE_W+:LINE_W];
    end
  endfunction

  wire [LINE_W-1:0] at10 = stage(line_reg, 10);
  wire [LINE_W-1:0] at14 = stage(line_reg, 14);
  wire [LINE_W-1:0] at15 = stage(line_reg, 15);
  wire [LINE_W-1:0] at18 = stage(line_reg, 18);
  wire [LINE_W-1:0] at19 = stage(line_reg, 19);
  wire [LINE_W-1:0] at20 = stage(line_reg, 20);
  wire [LINE_W-1:0] at21 = stage(line_reg, 21);
  wire [LINE_W-1:0] at22 = stage(line_reg, 22);
  wire [LINE_W-1:0] at31 = stage(line_reg, 31);

  assign commit_copy = at31[L_VALID] && at31[L_COMPLETE];

  // crossings of the last eight records
  reg  [     2:0] seq_reg;
  reg  [     2:0] seq_next;
  reg  [     1:0] records_reg;
  reg  [     1:0] records_next;
  reg  [8*12-1:0] entry_bunch_reg;
  reg  [8*12-1:0] entry_bunch_next;
  reg  [     7:0] entry_bad_reg;
  reg  [     7:0] entry_bad_next;
  reg  [     7:0] entry_run_reg;
  reg  [     7:0] entry_run_next;
  reg  [     7:0] entry_spy_reg;
  reg  [     7:0] entry_spy_next;
  wire            spy_take;

  wire [     2:0] seq20;
  wire [     2:0] back19;
  wire [     2:0] back21;
  wire [     7:0] others20;
  wire [     7:0] window20;
  wire            marked20;

  assign seq20 = at20[L_SEQ+:3];
  assign back19 = at19[L_SEQ+:3] - 3'd3;
  assign back21 = at21[L_SEQ+:3] - 3'd3;

  // crossings m - 7 to m - 1 for bad data, m - 6 to m - 1 for run starts
  assign others20 = ~(8'd1 << seq20);
  assign window20 = others20 & ~(8'd1 << (seq20 + 3'd1));
  assign marked20 = |(entry_bad_reg & others20) || s_bad || |(entry_run_reg & window20)
      || s_bad_run_start || at20[L_COEF_MARK];

  // frame slots
  reg [ 3:0] since_reg;
  reg [ 3:0] since_next;
  reg        frame_start_reg;
  reg        frame_start_next;
  reg [11:0] frame_bunch_reg;
  reg [11:0] frame_bunch_next;
  reg        frame_marked_reg;
  reg        frame_marked_next;
  reg        slot_drop;

  always @(*) begin
    seq_next         = seq_reg;
    records_next     = records_reg;
    entry_bunch_next = entry_bunch_reg;
    entry_bad_next   = entry_bad_reg;
    entry_run_next   = entry_run_reg;
    entry_spy_next   = entry_spy_reg;
    commit_age_next  = commit_age_reg;

    // a record opens a pass
    target_known     = pending_reg && !armed_reg;
    pass_age         = xing_commit ? 3'd0 : (commit_age_reg == 3'd4) ? 3'd4 : commit_age_reg + 1'b1;
    pass_entry       = {LINE_W{1'b0}};
    if (xing_valid) begin
      pass_entry[L_VALID]  = 1'b1;
      pass_entry[L_SEQ+:3] = seq_reg;
      if (xing_commit || target_known) begin
        commit_age_next = pass_age;
        pass_entry[L_NEW_FILTER] = (pass_age >= 3'd2);
        pass_entry[L_NEW_REST] = (pass_age >= 3'd3);
        pass_entry[L_COEF_MARK] = coefs_differ && ((pass_age == 3'd2) || (pass_age == 3'd3));
        pass_entry[L_COMPLETE] = (pass_age == 3'd3);
      end
      pass_entry[L_FRAMED] = (records_reg == 2'd3);
      seq_next = seq_reg + 1'b1;
      records_next = (records_reg == 2'd3) ? 2'd3 : records_reg + 1'b1;
      entry_bunch_next[seq_reg*12+:12] = xing_bunch;
      entry_spy_next[seq_reg] = 1'b0;
    end

    if (at10[L_VALID] && spy_take) entry_spy_next[at10[L_SEQ+:3]] = 1'b1;

    if (at20[L_VALID]) begin
      entry_bad_next[seq20] = s_bad;
      entry_run_next[seq20] = s_bad_run_start;
    end

    line_next = {line_reg[(STAGES-1)*LINE_W-1:0], pass_entry};

    // slot decision, nineteen cycles after phase 0
    slot_drop = at19[L_FRAMED] && (since_reg < 4'd9);
    frame_start_next = at19[L_VALID] && at19[L_FRAMED] && !slot_drop;
    frame_bunch_next = frame_start_next ? entry_bunch_reg[back19*12+:12] : frame_bunch_reg;
    since_next = frame_start_next ? 4'd0 : (since_reg == 4'd15) ? 4'd15 : since_reg + 1'b1;
    line_next[(20-FIRST_AGE)*LINE_W+L_SENT] = frame_start_next;
    line_next[(20-FIRST_AGE)*LINE_W+L_DROPPED] = at19[L_VALID] && slot_drop;

    frame_marked_next = frame_marked_reg;
    if (at20[L_VALID] && at20[L_SENT]) frame_marked_next = marked20;
    line_next[(21-FIRST_AGE)*LINE_W+L_MARKED] = marked20;

    line_next[(22-FIRST_AGE)*LINE_W+L_SPY] = at21[L_VALID] && at21[L_FRAMED]
        && entry_spy_reg[back21];

    // the copy makes the active tables the new set for every pass in flight
    if (commit_copy) begin
      line_next = line_next & ~{STAGES{{(LINE_W - L_NEW_FILTER - 2) {1'b0}}, 2'b11,
                                        {L_NEW_FILTER{1'b0}}}};
    end
  end

  // counters and error status
  reg  [COUNT_W-1:0] timing_errors_reg;
  reg  [COUNT_W-1:0] timing_errors_next;
  reg  [COUNT_W-1:0] bad_count_reg;
  reg  [COUNT_W-1:0] bad_count_next;
  reg  [COUNT_W-1:0] marked_count_reg;
  reg  [COUNT_W-1:0] marked_count_next;
  reg  [COUNT_W-1:0] dropped_count_reg;
  reg  [COUNT_W-1:0] dropped_count_next;
  reg  [        3:0] error_status_reg;
  reg  [        3:0] error_status_next;
  reg  [       31:0] scratch_reg;
  reg  [       31:0] scratch_next;
  reg  [        3:0] error_set;
  reg                control_err;
  reg  [       31:0] control_rdata;
  reg                resync_now;

  wire               bad_now;
  wire               marked_now;
  wire               dropped_now;

  assign bad_now     = at20[L_VALID] && s_bad;
  assign marked_now  = at22[L_VALID] && at22[L_SENT] && at22[L_MARKED];
  assign dropped_now = at22[L_VALID] && at22[L_DROPPED];

  // control registers, read and checked in the handshake cycle
  always @(*) begin
    control_rdata = 32'd0;
    control_err   = 1'b0;
    case (access_addr[7:0])
      8'h00:   control_rdata = `BCP_PULSE_ID;
      8'h04:   control_rdata = `BCP_PULSE_VERSION;
      8'h08:   ;
      8'h0C:   control_rdata = {29'd0, pending_reg, armed_status, phase_set};
      8'h10:   control_rdata = {20'd0, xing_bunch};
      8'h14:   control_rdata = {16'd0, timing_errors_reg};
      8'h18:   control_rdata = {20'd0, target_reg};
      8'h1C:   ;
      8'h20:   control_rdata = {16'd0, commits_reg, 6'd0, pending_reg, armed_status};
      8'h24:   control_rdata = {28'd0, error_status_reg};
      8'h28:   control_rdata = {16'd0, bad_count_reg};
      8'h2C:   control_rdata = {16'd0, marked_count_reg};
      8'h30:   control_rdata = {16'd0, dropped_count_reg};
      8'h34:   control_rdata = {28'd0, phase_shadow_reg};
      8'h3C:   control_rdata = scratch_reg;
      default: control_err = 1'b1;
    endcase

    if (access_write) begin
      case (access_addr[7:0])
        8'h00, 8'h04, 8'h0C, 8'h10, 8'h20: control_err = 1'b1;
        8'h18: control_err = pending_reg;
        8'h1C: begin
          case (commit_cmd)
            2'b01:   control_err = !arm_ok;
            2'b10:   control_err = pending_reg && !cancel_ok;
            2'b11:   control_err = 1'b1;
            default: control_err = 1'b0;
          endcase
        end
        8'h34: control_err = pending_reg || (access_wdata > {28'd0, `BCP_PULSE_SAMPLE_PHASE_MAX});
        default: ;
      endcase
    end
  end

  assign resync_request = resync_now;

  always @(*) begin
    resync_now         = 1'b0;
    timing_errors_next = timing_errors_reg;
    bad_count_next     = bad_count_reg;
    marked_count_next  = marked_count_reg;
    dropped_count_next = dropped_count_reg;
    error_status_next  = error_status_reg;
    scratch_next       = scratch_reg;
    target_next        = target_reg;
    armed_next         = armed_reg;
    pending_next       = pending_reg;
    commits_next       = commits_reg;
    phase_shadow_next  = phase_shadow_reg;
    phase_active_next  = phase_active_reg;
    phase_switch_next  = phase_switch_reg;

    if (control_write && !control_err) begin
      case (access_addr[7:0])
        8'h08:   resync_now = access_wdata[0];
        8'h14:   timing_errors_next = {COUNT_W{1'b0}};
        8'h18:   target_next = access_wdata[`BCP_BUNCH_W-1:0];
        8'h24:   error_status_next = error_status_reg & ~access_wdata[3:0];
        8'h28:   bad_count_next = {COUNT_W{1'b0}};
        8'h2C:   marked_count_next = {COUNT_W{1'b0}};
        8'h30:   dropped_count_next = {COUNT_W{1'b0}};
        8'h34:   phase_shadow_next = access_wdata[PHASE_W-1:0];
        8'h3C:   scratch_next = access_wdata;
        default: ;
      endcase
    end

    // counting after a clear in the same cycle leaves 1
    if (timing_error && (timing_errors_next != COUNT_MAX)) begin
      timing_errors_next = timing_errors_next + 1'b1;
    end
    if (bcr_error && (timing_errors_next != COUNT_MAX)) begin
      timing_errors_next = timing_errors_next + 1'b1;
    end
    if (bad_now && (bad_count_next != COUNT_MAX)) bad_count_next = bad_count_next + 1'b1;
    if (marked_now && (marked_count_next != COUNT_MAX))
      marked_count_next = marked_count_next + 1'b1;
    if (dropped_now && (dropped_count_next != COUNT_MAX)) begin
      dropped_count_next = dropped_count_next + 1'b1;
    end

    error_set              = 4'd0;
    error_set[ERR_TIMING]  = timing_error || bcr_error;
    error_set[ERR_BAD]     = bad_now;
    error_set[ERR_MARKED]  = marked_now;
    error_set[ERR_DROPPED] = dropped_now;
    error_status_next      = error_status_next | error_set;

    // commit
    if (arm_ok) begin
      armed_next   = 1'b1;
      pending_next = 1'b1;
    end
    if (cancel_ok) begin
      armed_next   = 1'b0;
      pending_next = 1'b0;
    end
    if (target_issued) begin
      armed_next        = 1'b0;
      phase_switch_next = 1'b1;
    end
    if (commit_copy) begin
      pending_next = 1'b0;
      commits_next = commits_reg + 1'b1;
    end

    // the slot after the target's opens with the new phase
    if (phase_zero && phase_switch_reg) begin
      phase_active_next = phase_shadow_reg;
      phase_switch_next = 1'b0;
    end
    phase_change_next = record_commit && (phase_shadow_reg != phase_active_reg);
  end

  assign sample_phase = (phase_zero && phase_switch_reg) ? phase_shadow_reg : phase_active_reg;

  // channel tables
  wire        table_write;
  wire [31:0] table_rdata;

  assign table_write = access_valid && region_channel && access_write && !pending_reg;

  bcp_pulse_control_tables u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .table_write(table_write),
      .table_channel(access_addr[10:5]),
      .table_field(access_addr[4:2]),
      .table_wdata(access_wdata),
      .table_rdata(table_rdata),
      .table_copy(commit_copy),
      .coefs_differ(coefs_differ),
      .bus_start({at19[L_VALID], at18[L_VALID], at15[L_VALID], at14[L_VALID], at10[L_VALID]}),
      .bus_new({
        at19[L_NEW_REST], at18[L_NEW_REST], at15[L_NEW_REST], at14[L_NEW_REST], at10[L_NEW_FILTER]
      }),
      .filter_coefs(filter_coefs),
      .peak_tables(peak_tables),
      .calib_gain(calib_gain),
      .calib_noise_cut(calib_noise_cut),
      .calib_enable(calib_enable)
  );

  // playback and spy registers and buffers act the cycle after the handshake
  reg                act_valid_reg;
  reg                act_write_reg;
  reg  [       15:0] act_addr_reg;
  reg  [       31:0] act_wdata_reg;
  reg                play_ctrl_reg;
  reg                play_ctrl_next;
  reg  [CROSS_W-1:0] play_length_reg;
  reg  [CROSS_W-1:0] play_length_next;
  reg  [       31:0] hold_reg;
  reg  [       31:0] hold_next;
  reg                play_en_reg;
  reg                play_en_next;
  reg                play_we_reg;
  reg                play_we_next;
  reg  [ ADDR_W-1:0] play_addr_reg;
  reg  [ ADDR_W-1:0] play_addr_next;
  reg  [       63:0] play_wdata_reg;
  reg  [       63:0] play_wdata_next;
  reg                play_wait_reg;
  reg                play_wait_next;
  reg                play_reply_reg;
  reg                play_high_reg;
  reg                play_high_next;
  reg                act_err;
  reg  [       31:0] act_rdata;
  wire               act_buffer;
  wire               play_busy;
  wire               spy_reg_valid;
  wire               spy_reg_err;
  wire [       31:0] spy_reg_rdata;
  wire               spy_buf_err;
  wire               spy_buf_reply;
  wire [       31:0] spy_buf_rdata;

  assign act_buffer    = (act_addr_reg[15:12] == 4'h2);
  assign play_busy     = play_ctrl_reg || play_active;
  assign spy_reg_valid = act_valid_reg && !act_buffer && (act_addr_reg[7:4] == 4'h1);

  always @(*) begin
    act_err          = 1'b0;
    act_rdata        = 32'd0;
    play_ctrl_next   = play_ctrl_reg;
    play_length_next = play_length_reg;
    hold_next        = hold_reg;
    play_en_next     = 1'b0;
    play_we_next     = 1'b0;
    play_addr_next   = play_addr_reg;
    play_wdata_next  = play_wdata_reg;
    play_wait_next   = 1'b0;
    play_high_next   = play_high_reg;

    if (act_buffer) begin
      act_err = play_busy;
    end else begin
      case (act_addr_reg[7:0])
        8'h00: act_rdata = {31'd0, play_ctrl_reg};
        8'h04: begin
          act_rdata = {31'd0, play_active};
          act_err   = act_write_reg;
        end
        8'h08: begin
          act_rdata = {27'd0, play_length_reg};
          act_err = play_busy || (act_write_reg && ((act_wdata_reg == 32'd0)
              || (act_wdata_reg > {27'd0, `BCP_PULSE_MAX_CROSSINGS})));
        end
        default: begin
          act_rdata = spy_reg_rdata;
          act_err   = spy_reg_err;
        end
      endcase
    end

    if (act_valid_reg && !act_err) begin
      if (act_buffer) begin
        play_addr_next = act_addr_reg[10:3];
        play_high_next = act_addr_reg[2];
        if (!act_write_reg) begin
          play_en_next   = 1'b1;
          play_wait_next = 1'b1;
        end else if (act_addr_reg[2]) begin
          play_en_next    = 1'b1;
          play_we_next    = 1'b1;
          play_wdata_next = {act_wdata_reg, hold_reg};
        end else begin
          hold_next = act_wdata_reg;
        end
      end else if (act_write_reg) begin
        case (act_addr_reg[7:0])
          8'h00:   play_ctrl_next = act_wdata_reg[0];
          8'h08:   play_length_next = act_wdata_reg[CROSS_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // spy capture
  wire spy_read;

  assign spy_read = access_valid && !access_write && (spy_sample_buffer || spy_frame_buffer);

  bcp_pulse_control_spy u_spy (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (xing_valid),
      .rec_bunch    (xing_bunch),
      .take_cycle   (at10[L_VALID]),
      .take         (spy_take),
      .frame_begin  (line_next[(22-FIRST_AGE)*LINE_W+L_SPY]),
      .frame_dropped(at21[L_DROPPED]),
      .frame_marked (at21[L_MARKED]),
      .frame_end    (at31[L_VALID] && at31[L_SPY]),
      .s_word_valid (s_word_valid),
      .s_spy_word   (s_spy_word),
      .s_link_data  (s_link_data),
      .reg_valid    (spy_reg_valid),
      .reg_write    (act_write_reg),
      .reg_index    (act_addr_reg[3:2]),
      .reg_wdata    (act_wdata_reg),
      .reg_err      (spy_reg_err),
      .reg_rdata    (spy_reg_rdata),
      .buf_read     (spy_read),
      .buf_frame    (spy_frame_buffer),
      .buf_word     (buffer_word[ADDR_W-1:0]),
      .buf_high     (access_addr[2]),
      .buf_err      (spy_buf_err),
      .buf_reply    (spy_buf_reply),
      .buf_rdata    (spy_buf_rdata)
  );

  // replies: control and tables in the handshake cycle, the rest later
  wire immediate;

  assign immediate = access_valid && !(act_listed || spy_read);

  always @(*) begin
    reply_valid = 1'b0;
    reply_err   = 1'b0;
    reply_rdata = 32'd0;
    if (immediate) begin
      reply_valid = 1'b1;
      if (region_control) begin
        reply_err   = control_err;
        reply_rdata = control_rdata;
      end else if (region_channel) begin
        reply_err   = access_write && pending_reg;
        reply_rdata = table_rdata;
      end else begin
        reply_err = 1'b1;
      end
    end
    if (act_valid_reg && !(act_buffer && !act_write_reg && !act_err)) begin
      reply_valid = 1'b1;
      reply_err   = act_err;
      reply_rdata = act_rdata;
    end
    if (play_reply_reg) begin
      reply_valid = 1'b1;
      reply_rdata = play_high_reg ? play_rdata[63:32] : play_rdata[31:0];
    end
    if (spy_buf_err) begin
      reply_valid = 1'b1;
      reply_err   = 1'b1;
    end
    if (spy_buf_reply) begin
      reply_valid = 1'b1;
      reply_rdata = spy_buf_rdata;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg         <= {`BCP_PHASE_W{1'b0}};
      zero_ahead_reg    <= 1'b0;
      target_reg        <= {`BCP_BUNCH_W{1'b0}};
      armed_reg         <= 1'b0;
      pending_reg       <= 1'b0;
      commits_reg       <= 8'd0;
      commit_age_reg    <= 3'd0;
      phase_shadow_reg  <= {PHASE_W{1'b0}};
      phase_active_reg  <= {PHASE_W{1'b0}};
      phase_switch_reg  <= 1'b0;
      phase_change_reg  <= 1'b0;
      line_reg          <= {(STAGES * LINE_W) {1'b0}};
      seq_reg           <= 3'd0;
      records_reg       <= 2'd0;
      entry_bunch_reg   <= {(8 * 12) {1'b0}};
      entry_bad_reg     <= 8'd0;
      entry_run_reg     <= 8'd0;
      entry_spy_reg     <= 8'd0;
      since_reg         <= 4'd15;
      frame_start_reg   <= 1'b0;
      frame_bunch_reg   <= 12'd0;
      frame_marked_reg  <= 1'b0;
      timing_errors_reg <= {COUNT_W{1'b0}};
      bad_count_reg     <= {COUNT_W{1'b0}};
      marked_count_reg  <= {COUNT_W{1'b0}};
      dropped_count_reg <= {COUNT_W{1'b0}};
      error_status_reg  <= 4'd0;
      scratch_reg       <= 32'd0;
      act_valid_reg     <= 1'b0;
      act_write_reg     <= 1'b0;
      act_addr_reg      <= 16'd0;
      act_wdata_reg     <= 32'd0;
      play_ctrl_reg     <= 1'b0;
      play_length_reg   <= {{(CROSS_W - 1) {1'b0}}, 1'b1};
      hold_reg          <= 32'd0;
      play_en_reg       <= 1'b0;
      play_we_reg       <= 1'b0;
      play_addr_reg     <= {ADDR_W{1'b0}};
      play_wdata_reg    <= 64'd0;
      play_wait_reg     <= 1'b0;
      play_reply_reg    <= 1'b0;
      play_high_reg     <= 1'b0;
    end else begin
      phase_reg         <= phase_next;
      zero_ahead_reg    <= zero_ahead_next;
      target_reg        <= target_next;
      armed_reg         <= armed_next;
      pending_reg       <= pending_next;
      commits_reg       <= commits_next;
      commit_age_reg    <= commit_age_next;
      phase_shadow_reg  <= phase_shadow_next;
      phase_active_reg  <= phase_active_next;
      phase_switch_reg  <= phase_switch_next;
      phase_change_reg  <= phase_change_next;
      line_reg          <= line_next;
      seq_reg           <= seq_next;
      records_reg       <= records_next;
      entry_bunch_reg   <= entry_bunch_next;
      entry_bad_reg     <= entry_bad_next;
      entry_run_reg     <= entry_run_next;
      entry_spy_reg     <= entry_spy_next;
      since_reg         <= since_next;
      frame_start_reg   <= frame_start_next;
      frame_bunch_reg   <= frame_bunch_next;
      frame_marked_reg  <= frame_marked_next;
      timing_errors_reg <= timing_errors_next;
      bad_count_reg     <= bad_count_next;
      marked_count_reg  <= marked_count_next;
      dropped_count_reg <= dropped_count_next;
      error_status_reg  <= error_status_next;
      scratch_reg       <= scratch_next;
      act_valid_reg     <= access_valid && act_listed;
      act_write_reg     <= access_write;
      act_addr_reg      <= access_addr;
      act_wdata_reg     <= access_wdata;
      play_ctrl_reg     <= play_ctrl_next;
      play_length_reg   <= play_length_next;
      hold_reg          <= hold_next;
      play_en_reg       <= play_en_next;
      play_we_reg       <= play_we_next;
      play_addr_reg     <= play_addr_next;
      play_wdata_reg    <= play_wdata_next;
      play_wait_reg     <= play_wait_next;
      play_reply_reg    <= play_wait_reg;
      play_high_reg     <= play_high_next;
    end
  end

  assign phase_change = phase_change_reg && xing_valid;
  assign play_enable  = play_ctrl_reg;
  assign play_length  = play_length_reg;
  assign play_en      = play_en_reg;
  assign play_we      = play_we_reg;
  assign play_addr    = play_addr_reg;
  assign play_wdata   = play_wdata_reg;
  assign frame_start  = frame_start_reg;
  assign frame_bunch  = frame_bunch_reg;
  assign frame_marked = frame_marked_reg;

  // the timing port's ecr and accept are taken and ignored; the link flags only mirror the slots
  wire unused;

  assign unused = &{1'b0, act_addr_reg[11], bcr_moved, event_count, accept_count, xing_seq, xing_accept, xing_event,
                    s_bad_valid, s_link_valid, s_link_sof};

endmodule
