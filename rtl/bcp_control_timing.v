`include "bcp_defines.vh"

module bcp_control_timing (
    input wire clk,
    input wire rst_n,

    input wire s_timing_valid,
    input wire s_timing_bcr,
    input wire s_timing_ecr,
    input wire s_timing_accept,

    input wire resync_request,
    input wire record_commit,

    output wire                    phase_set,
    output wire                    record_fire,
    output wire [`BCP_BUNCH_W-1:0] record_bunch,
    output wire                    timing_error,
    output wire                    bcr_moved,
    output wire                    bcr_error,
    output wire [`BCP_EVENT_W-1:0] event_count,
    output wire [            31:0] accept_count,

    output wire                    m_xing_valid,
    output wire [`BCP_BUNCH_W-1:0] m_xing_bunch,
    output wire [  `BCP_SEQ_W-1:0] m_xing_seq,
    output wire                    m_xing_accept,
    output wire [`BCP_EVENT_W-1:0] m_xing_event,
    output wire                    m_xing_commit,
    output wire                    m_timing_resync
);

  localparam [`BCP_PHASE_W-1:0] PHASE_LAST = `BCP_WORDS_PER_XING - 1;
  localparam [`BCP_PHASE_W-1:0] PHASE_CLOSE = `BCP_XING_RECORD_PHASE - 1;

  reg                     phase_set_reg;
  reg                     phase_set_next;
  reg  [`BCP_PHASE_W-1:0] phase_reg;
  reg  [`BCP_PHASE_W-1:0] phase_next;
  reg                     resync_reg;
  reg                     resync_next;
  reg                     restarted_reg;
  reg                     restarted_next;

  reg                     seen_reg;
  reg                     seen_next;
  reg                     bcr_reg;
  reg                     bcr_next;
  reg                     ecr_reg;
  reg                     ecr_next;
  reg                     accept_reg;
  reg                     accept_next;

  reg                     numbered_reg;
  reg                     numbered_next;
  reg  [`BCP_EVENT_W-1:0] event_reg;
  reg  [`BCP_EVENT_W-1:0] event_next;
  reg  [            31:0] accept_count_reg;
  reg  [            31:0] accept_count_next;

  reg                     xing_valid_reg;
  reg                     xing_valid_next;
  reg  [`BCP_BUNCH_W-1:0] xing_bunch_reg;
  reg  [`BCP_BUNCH_W-1:0] xing_bunch_next;
  reg  [  `BCP_SEQ_W-1:0] xing_seq_reg;
  reg  [  `BCP_SEQ_W-1:0] xing_seq_next;
  reg                     xing_accept_reg;
  reg                     xing_accept_next;
  reg  [`BCP_EVENT_W-1:0] xing_event_reg;
  reg  [`BCP_EVENT_W-1:0] xing_event_next;
  reg                     xing_commit_reg;
  reg                     xing_commit_next;

  reg  [`BCP_BUNCH_W-1:0] issued_bunch_reg;
  reg  [`BCP_BUNCH_W-1:0] issued_bunch_next;
  reg  [  `BCP_SEQ_W-1:0] issued_seq_reg;
  reg  [  `BCP_SEQ_W-1:0] issued_seq_next;

  // phase of this cycle
  wire                    restart;
  wire                    running;
  wire [`BCP_PHASE_W-1:0] phase_now;
  wire                    stray;

  assign restart   = s_timing_valid && (!phase_set_reg || resync_reg);
  assign running   = phase_set_reg || restart;
  assign phase_now = restart ? {`BCP_PHASE_W{1'b0}} : phase_reg;
  assign stray     = s_timing_valid && !restart && (phase_now != {`BCP_PHASE_W{1'b0}});

  // bits of the crossing being collected, this cycle's strobe included
  wire seen_now;
  wire bcr_now;
  wire ecr_now;
  wire accept_now;

  assign seen_now   = (seen_reg && !restart) || s_timing_valid;
  assign bcr_now    = (bcr_reg && !restart) || (s_timing_valid && s_timing_bcr);
  assign ecr_now    = (ecr_reg && !restart) || (s_timing_valid && s_timing_ecr);
  assign accept_now = (accept_reg && !restart) || (s_timing_valid && s_timing_accept);

  // numbers of the crossing closed this cycle
  wire [`BCP_BUNCH_W-1:0] bunch_step;
  wire [  `BCP_SEQ_W-1:0] seq_step;
  wire [`BCP_EVENT_W-1:0] event_base;

  assign bunch_step   = (issued_bunch_reg == `BCP_BUNCH_LAST) ? {`BCP_BUNCH_W{1'b0}} : issued_bunch_reg + 1'b1;
  assign record_bunch = (bcr_now || !numbered_reg) ? {`BCP_BUNCH_W{1'b0}} : bunch_step;
  assign seq_step = numbered_reg ? issued_seq_reg + 1'b1 : {`BCP_SEQ_W{1'b0}};
  assign event_base = ecr_now ? {`BCP_EVENT_W{1'b0}} : event_reg;

  // The record closed in phase 5 is issued in phase 6. A restarting strobe in phase 6 ends the
  // crossing before its record, so the record is dropped and the new crossing takes its numbers.
  wire                    record_issue;
  wire [`BCP_EVENT_W-1:0] event_issued;
  wire [            31:0] accept_count_issued;

  assign record_issue = xing_valid_reg && !restart;
  assign event_issued = xing_event_reg + {{(`BCP_EVENT_W - 1) {1'b0}}, xing_accept_reg};
  assign accept_count_issued = accept_count_reg + {31'd0, xing_accept_reg};

  assign record_fire = running && (phase_now == PHASE_CLOSE);
  assign timing_error = stray || (record_fire && !seen_now);

  // a bcr away from the orbit end moves the count; after a commanded restart it is no error
  assign bcr_moved = record_fire && bcr_now && numbered_reg && (issued_bunch_reg != `BCP_BUNCH_LAST);
  assign bcr_error = bcr_moved && !restarted_reg;

  always @(*) begin
    phase_set_next    = phase_set_reg;
    phase_next        = phase_reg;
    resync_next       = resync_request || (resync_reg && !s_timing_valid);
    restarted_next    = (restarted_reg || restart) && !record_fire;
    seen_next         = seen_now;
    bcr_next          = bcr_now;
    ecr_next          = ecr_now;
    accept_next       = accept_now;
    numbered_next     = numbered_reg;
    event_next        = event_reg;
    accept_count_next = accept_count_reg;
    xing_valid_next   = 1'b0;
    xing_bunch_next   = xing_bunch_reg;
    xing_seq_next     = xing_seq_reg;
    xing_accept_next  = xing_accept_reg;
    xing_event_next   = xing_event_reg;
    xing_commit_next  = 1'b0;
    issued_bunch_next = issued_bunch_reg;
    issued_seq_next   = issued_seq_reg;

    // local phase
    if (running) begin
      phase_set_next = 1'b1;
      phase_next     = (phase_now == PHASE_LAST) ? {`BCP_PHASE_W{1'b0}} : phase_now + 1'b1;
    end

    // close the crossing
    if (record_fire) begin
      seen_next        = 1'b0;
      bcr_next         = 1'b0;
      ecr_next         = 1'b0;
      accept_next      = 1'b0;
      xing_valid_next  = 1'b1;
      xing_bunch_next  = record_bunch;
      xing_seq_next    = seq_step;
      xing_accept_next = accept_now;
      xing_event_next  = event_base;
      xing_commit_next = record_commit;
    end

    // issue its record
    if (record_issue) begin
      numbered_next     = 1'b1;
      event_next        = event_issued;
      accept_count_next = accept_count_issued;
      issued_bunch_next = xing_bunch_reg;
      issued_seq_next   = xing_seq_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_set_reg    <= 1'b0;
      phase_reg        <= {`BCP_PHASE_W{1'b0}};
      resync_reg       <= 1'b0;
      restarted_reg    <= 1'b0;
      seen_reg         <= 1'b0;
      bcr_reg          <= 1'b0;
      ecr_reg          <= 1'b0;
      accept_reg       <= 1'b0;
      numbered_reg     <= 1'b0;
      event_reg        <= {`BCP_EVENT_W{1'b0}};
      accept_count_reg <= 32'd0;
      xing_valid_reg   <= 1'b0;
      xing_bunch_reg   <= {`BCP_BUNCH_W{1'b0}};
      xing_seq_reg     <= {`BCP_SEQ_W{1'b0}};
      xing_accept_reg  <= 1'b0;
      xing_event_reg   <= {`BCP_EVENT_W{1'b0}};
      xing_commit_reg  <= 1'b0;
      issued_bunch_reg <= {`BCP_BUNCH_W{1'b0}};
      issued_seq_reg   <= {`BCP_SEQ_W{1'b0}};
    end else begin
      phase_set_reg    <= phase_set_next;
      phase_reg        <= phase_next;
      resync_reg       <= resync_next;
      restarted_reg    <= restarted_next;
      seen_reg         <= seen_next;
      bcr_reg          <= bcr_next;
      ecr_reg          <= ecr_next;
      accept_reg       <= accept_next;
      numbered_reg     <= numbered_next;
      event_reg        <= event_next;
      accept_count_reg <= accept_count_next;
      xing_valid_reg   <= xing_valid_next;
      xing_bunch_reg   <= xing_bunch_next;
      xing_seq_reg     <= xing_seq_next;
      xing_accept_reg  <= xing_accept_next;
      xing_event_reg   <= xing_event_next;
      xing_commit_reg  <= xing_commit_next;
      issued_bunch_reg <= issued_bunch_next;
      issued_seq_reg   <= issued_seq_next;
    end
  end

  assign phase_set       = phase_set_reg;
  assign event_count     = record_issue ? event_issued : event_reg;
  assign accept_count    = record_issue ? accept_count_issued : accept_count_reg;

  assign m_xing_valid    = record_issue;
  assign m_xing_bunch    = record_issue ? xing_bunch_reg : issued_bunch_reg;
  assign m_xing_seq      = record_issue ? xing_seq_reg : issued_seq_reg;
  assign m_xing_accept   = xing_accept_reg;
  assign m_xing_event    = xing_event_reg;
  assign m_xing_commit   = xing_commit_reg && record_issue;

  // the aligner needs the resync in the cycle of the strobe itself
  assign m_timing_resync = s_timing_valid && resync_reg;

endmodule
