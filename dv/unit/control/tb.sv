`include "bcp_defines.vh"

// xorshift generator, so every simulator draws the same sequence from a seed
class tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E3779B97F4A7C15;
    if (state == 0) state = 1;
    repeat (8) void'(next());
  endfunction

  function bit [63:0] next();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + int'(next() % 64'(high - low + 1));
  endfunction

  function bit chance(int unsigned per_mille);
    return (next() % 1000) < per_mille;
  endfunction
endclass

// expected behaviour of the control unit, written from the interface specification
class control_model;
  localparam int UNIT_LOCAL = -1;
  localparam int UNIT_NONE = -2;
  localparam int UNIT_PLAY = -3;
  localparam int BUNCHES = 3564;

  // local timing
  bit phase_set;
  int phase;
  bit resync_wanted;
  bit [2:0] current_bits;  // {bcr, ecr, accept}
  bit current_seen;
  bit [2:0] next_bits;
  bit next_seen;
  bit numbered;
  int last_bunch;
  int last_seq;
  int event_counter;
  bit [31:0] accepts;

  // record closed in phase 5, issued in phase 6 unless a restarting strobe takes that cycle
  bit closed;
  int closed_bunch;
  int closed_seq;
  bit closed_accept;
  int closed_event;
  bit closed_commit;

  // record issued this cycle, as on m_xing_*
  bit record_valid;
  int record_bunch;
  int record_seq;
  bit record_accept;
  int record_event;
  bit record_commit;

  // registers
  int timing_errors;
  int target;
  bit armed;
  bit pending;
  int commits;
  bit [31:0] error_status;
  bit [31:0] irq_enable;
  bit [31:0] scratch;
  bit [11:0] strip_error_status;
  bit [11:0] strip_irq_enable;
  bit [23:0] link_resync;
  bit side_change;
  bit bcr_recover;

  // bunch-counter reset inside the orbit
  longint now;
  bit after_restart;
  int latency_before;
  int latency_last;
  int latency_at_arm;
  bit released_valid;
  int released_seq;
  bit recovery_on;
  bit recovery_short;
  longint recovery_p0;

  int cover_count[string];

  function new();
    reset();
  endfunction

  function void reset();
    phase_set = 0;
    phase = 0;
    resync_wanted = 0;
    current_bits = 0;
    current_seen = 0;
    next_bits = 0;
    next_seen = 0;
    numbered = 0;
    last_bunch = 0;
    last_seq = 0;
    event_counter = 0;
    accepts = 0;
    closed = 0;
    closed_bunch = 0;
    closed_seq = 0;
    closed_accept = 0;
    closed_event = 0;
    closed_commit = 0;
    record_valid = 0;
    record_bunch = 0;
    record_seq = 0;
    record_accept = 0;
    record_event = 0;
    record_commit = 0;
    timing_errors = 0;
    target = 0;
    armed = 0;
    pending = 0;
    commits = 0;
    error_status = 0;
    irq_enable = 0;
    scratch = 0;
    strip_error_status = 0;
    strip_irq_enable = 0;
    link_resync = 0;
    side_change = 0;
    bcr_recover = 0;
    now = 0;
    after_restart = 0;
    latency_before = 40;
    latency_last = 40;
    latency_at_arm = 40;
    released_valid = 0;
    released_seq = 0;
    recovery_on = 0;
    recovery_short = 0;
    recovery_p0 = 0;
  endfunction

  function void hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  function int seen(string name);
    return cover_count.exists(name) ? cover_count[name] : 0;
  endfunction

  function bit irq();
    return |(error_status & irq_enable) || |(strip_error_status & strip_irq_enable);
  endfunction

  function bit target_begun();
    return record_valid && record_commit;
  endfunction

  function bit shadowed(bit [17:0] addr);
    bit [17:0] a = {addr[17:2], 2'b00};
    return a == 18'h02000 || a == 18'h02004 || a == 18'h02010 || (a >= 18'h04000 && a <= 18'h048FC)
        || (a >= 18'h05000 && a <= 18'h05034) || (a >= 18'h06000 && a <= 18'h0627C)
        || (a >= 18'h07000 && a <= 18'h07FFC)
        || (a >= 18'h08000 && a <= 18'h09FFC) || (a >= 18'h0A000 && a <= 18'h0A00C)
        || a == 18'h0A014 || a == 18'h0A018 || (a >= 18'h0C000 && a <= 18'h0CFFC)
        || (a >= 18'h0E000 && a <= 18'h0EFFC) || a == 18'h03000 || a == 18'h03004 || a == 18'h03008
        || a == 18'h0A01C;
  endfunction

  // which unit a transfer goes to, before any refusal
  function int region_unit(bit [17:0] addr);
    case (addr[17:12])
      6'h00: return UNIT_LOCAL;
      6'h01: return (addr[11:6] < 24) ? `BCP_RB_RX : UNIT_NONE;
      6'h02: return `BCP_RB_ALIGN;
      6'h03: return `BCP_RB_SIDE_ALIGN;
      6'h04, 6'h05: return `BCP_RB_MAP;
      6'h06: return `BCP_RB_STRIP_MAP;
      6'h07: return `BCP_RB_PILEUP;
      6'h08, 6'h09: return `BCP_RB_DEC;
      6'h0A: return (addr[11:8] == 0) ? `BCP_RB_PIPE : `BCP_RB_DERAND;
      6'h0C: return `BCP_RB_JET;
      6'h0E: return `BCP_RB_ENERGY;
      6'h10, 6'h11, 6'h12, 6'h13, 6'h14, 6'h15, 6'h16, 6'h17, 6'h18, 6'h19, 6'h1A, 6'h1B, 6'h1C,
          6'h1D, 6'h1E, 6'h1F, 6'h20, 6'h21, 6'h22, 6'h23, 6'h24, 6'h25, 6'h26, 6'h27, 6'h28, 6'h29,
          6'h2A, 6'h2B, 6'h2C, 6'h2D, 6'h2E, 6'h2F, 6'h30, 6'h31, 6'h32, 6'h33, 6'h34, 6'h35, 6'h36,
          6'h37, 6'h38, 6'h39, 6'h3A, 6'h3B, 6'h3C, 6'h3D, 6'h3E, 6'h3F:
      return UNIT_PLAY;
      default: return UNIT_NONE;
    endcase
  endfunction

  function int route(bit [17:0] addr, bit write);
    int unit = region_unit(addr);
    if (unit >= 0 && write && pending && shadowed(addr)) begin
      hit("shadow_refused");
      return UNIT_NONE;
    end
    if (unit == UNIT_NONE) hit("unmapped");
    if (addr[17:12] == 6'h01 && addr[11:6] >= 24) hit("rx_link_refused");
    if (addr[17:12] == 6'h01 && addr[11:6] >= 12 && addr[11:6] < 22) hit("rx_strip_link");
    if (addr[17:12] == 6'h01 && (addr[11:6] == 22 || addr[11:6] == 23)) hit("rx_side_link");
    if (addr[17:12] == 6'h03) hit("side_align");
    if (addr[17:12] == 6'h06) hit("strip_map");
    if (addr[17:12] == 6'h07) hit("pileup");
    return unit;
  endfunction

  // one cycle: the inputs and at most one control register access; returns the access answer
  function void step(bit strobe, bit bcr, bit ecr, bit accept, bit [23:0] rx_error,
                     bit [21:0] align_error, bit [9:0] strip_enable, bit [7:0] align_latency,
                     bit release_now, bit [9:0] release_seq, bit [1:0] readout_error, bit busy,
                     bit margin_short, bit commit_done, bit [1:0] side_keep, bit [1:0] side_error,
                     bit side_delay_change, bit side_commit_done, bit side_too_many, bit access,
                     bit write, bit [17:0] addr_in, bit [31:0] wdata, output bit err,
                     output bit [31:0] rdata);
    bit [17:0] addr = {addr_in[17:2], 2'b00};
    bit restart;
    int ph;
    bit timing_error;
    bit bcr_error;
    bit bcr_moved;
    // handshake P0(n) + d for the first d from 6 on with d >= L - 22, L being the active
    // latency of P0(n) + d - 1, or d = 6 when n - 2 or n - 1 was released by P0(n) + 4
    longint d = now - recovery_p0;
    bit recovery_fire = recovery_on && d >= 6 && (recovery_short || d >= latency_last - 22);
    bit close;
    bit [2:0] bits;
    bit arm_now;
    bit cancel_now;
    bit clear_errors;
    bit resync_now;
    bit [23:0] resync_links;
    int bunch;
    int next_target;
    bit [31:0] next_scratch;
    bit [31:0] next_status;
    bit [31:0] next_enable;
    bit [11:0] next_strip_status;
    bit [11:0] next_strip_enable;
    bit begun;
    bit [31:0] set_bits;
    // a receiver or aligner error of a disabled strip link sets nothing
    bit [9:0] strip_rx = rx_error[21:12] & strip_enable;
    bit [9:0] strip_align = align_error[21:12] & strip_enable;
    // and of a side input whose lane keeps no words
    bit [1:0] side_rx = rx_error[23:22] & side_keep;
    bit [1:0] side_align = side_error & side_keep;

    // issue or drop the record closed in the cycle before
    record_valid  = 0;
    record_commit = 0;
    if (closed) begin
      closed = 0;
      if (strobe && resync_wanted) begin
        hit("resync_dropped_record");
        if (closed_accept) hit("resync_dropped_accept");
        if (armed && closed_commit) hit("resync_dropped_target");
      end else begin
        record_valid  = 1;
        record_bunch  = closed_bunch;
        record_seq    = closed_seq;
        record_accept = closed_accept;
        record_event  = closed_event;
        record_commit = closed_commit;
        numbered      = 1;
        last_bunch    = closed_bunch;
        last_seq      = closed_seq;
        event_counter = (closed_event + int'(closed_accept)) % (1 << 24);
        if (closed_accept) accepts = accepts + 1;
      end
    end
    begun = target_begun();

    err = 0;
    rdata = 0;
    arm_now = 0;
    cancel_now = 0;
    clear_errors = 0;
    resync_now = 0;
    resync_links = 0;
    next_target = target;
    next_scratch = scratch;
    next_status = error_status;
    next_enable = irq_enable;
    next_strip_status = strip_error_status;
    next_strip_enable = strip_irq_enable;

    // control register access, against the state of this cycle
    if (access) begin
      case (addr[11:0])
        12'h000: begin
          rdata = 32'h42435031;
          err   = write;
        end
        12'h004: begin
          rdata = 32'h00010400;
          err   = write;
        end
        12'h008: if (write) resync_now = wdata[0];
        12'h00C: begin
          rdata = {28'd0, busy, pending, armed && !target_begun(), phase_set};
          err   = write;
        end
        12'h010: begin
          rdata = last_bunch;
          err   = write;
        end
        12'h014: begin
          rdata = event_counter;
          err   = write;
        end
        12'h018: begin
          rdata = timing_errors;
          clear_errors = write;
        end
        12'h01C:
        if (write) begin
          resync_links = wdata[23:0];
          if (wdata[21:12] != 0) hit("link_resync_strip");
          if (wdata[23:22] != 0) hit("link_resync_side");
        end
        12'h020: begin
          rdata = target;
          if (write) begin
            if (pending) err = 1;
            else next_target = wdata[11:0];
          end
        end
        12'h024: begin
          if (write) begin
            case (wdata[1:0])
              2'b01: begin
                if (pending) begin
                  err = 1;
                  hit("arm_refused_pending");
                end else if (!phase_set) begin
                  err = 1;
                  hit("arm_refused_phase");
                end else if (target > BUNCHES - 1) begin
                  err = 1;
                  hit("arm_refused_range");
                end else if ((target - last_bunch + BUNCHES) % BUNCHES < 2) begin
                  err = 1;
                  hit("arm_refused_near");
                  if (target < last_bunch) hit("arm_refused_near_wrap");
                end else if (margin_short) begin
                  err = 1;
                  hit("arm_refused_margin");
                end else if (side_too_many) begin
                  err = 1;
                  hit("arm_refused_side_slices");
                end else begin
                  arm_now = 1;
                  hit("arm");
                  if (target < last_bunch) hit("arm_wrap");
                end
              end
              2'b10: begin
                if (!pending) hit("cancel_idle");
                else if (armed && !target_begun()) begin
                  cancel_now = 1;
                  hit("cancel");
                end else begin
                  err = 1;
                  hit("cancel_refused");
                  if (begun) hit("cancel_in_record_cycle");
                end
              end
              2'b11: begin
                err = 1;
                hit("commit_both_refused");
              end
              default: ;
            endcase
          end
        end
        12'h028: begin
          rdata = {16'd0, 8'(commits), 6'd0, pending, armed && !target_begun()};
          err   = write;
        end
        12'h02C: begin
          rdata = error_status;
          if (write) next_status = error_status & ~wdata;
        end
        12'h030: begin
          rdata = irq_enable;
          if (write) next_enable = wdata & 32'h0FFF001F;
        end
        12'h034: begin
          rdata = accepts;
          err   = write;
        end
        12'h03C: begin
          rdata = scratch;
          if (write) next_scratch = wdata;
        end
        12'h040: begin
          rdata = strip_error_status;
          if (write) next_strip_status = strip_error_status & ~wdata[11:0];
        end
        12'h044: begin
          rdata = strip_irq_enable;
          if (write) next_strip_enable = wdata[11:0];
        end
        default: err = 1;
      endcase
      if (err) rdata = 0;
      if (write) rdata = 0;
    end

    // the strobe of this cycle and the crossing it belongs to
    timing_error = 0;
    bcr_error = 0;
    bcr_moved = 0;
    close = 0;
    restart = strobe && (!phase_set || resync_wanted);
    if (restart) begin
      if (phase_set) after_restart = 1;
      if (phase_set) begin
        hit($sformatf("resync_phase%0d", phase));
        if (phase <= 6) hit("resync_ended_crossing");
        if (phase <= 6 && current_bits != 0) hit("resync_dropped_bits");
      end
      ph = 0;
      current_bits = 0;
      current_seen = 0;
      next_bits = 0;
      next_seen = 0;
    end else begin
      ph = phase;
      if (phase_set && ph == 0) begin
        current_bits = next_bits;
        current_seen = next_seen;
        next_bits = 0;
        next_seen = 0;
      end
    end

    if (phase_set || restart) begin
      if (strobe) begin
        if (ph <= 5) begin
          if (current_seen) hit("two_strobes");
          current_bits |= {bcr, ecr, accept};
          current_seen = 1;
        end else begin
          if (next_seen) hit("two_strobes");
          next_bits |= {bcr, ecr, accept};
          next_seen = 1;
        end
        if (!restart && ph != 0) begin
          timing_error = 1;
          hit($sformatf("strobe_phase%0d", ph));
        end
      end
      if (ph == 5) begin
        close = 1;
        if (!current_seen) begin
          timing_error = 1;
          hit("missing_strobe");
        end
      end
    end

    // close the crossing
    if (close) begin
      bits  = current_bits;
      bunch = bits[2] ? 0 : (numbered ? (last_bunch + 1) % BUNCHES : 0);

      // a bcr that moves the count: an error unless the restart was commanded, and a resync
      // of every link as by a LINK_RESYNC handshake in P0(n) + D
      if (bits[2] && !numbered) hit("bcr_first_crossing");
      if (bits[2] && numbered && last_bunch != BUNCHES - 1) begin
        bcr_moved = 1;
        bcr_error = !after_restart;
        if (latency_last != latency_before) hit("bcr_move_latency_new_in_p4");
        if (align_latency != latency_last) hit("bcr_move_latency_new_in_p5");
        if (pending && !armed && latency_last != latency_at_arm) hit("bcr_move_commit_pending");
        if (recovery_on && !recovery_fire) hit("bcr_move_replaces");
        if (recovery_fire) hit("bcr_move_at_resync");
        recovery_p0 = now - 5;
        recovery_short = released_valid
            && (released_seq == last_seq || released_seq == (last_seq + 1023) % 1024);
        if (recovery_short) hit("bcr_move_released");
        if (recovery_short && align_latency > 28) hit("bcr_move_released_latency_new");
        hit(after_restart ? "bcr_move_after_restart" : "bcr_move");
        if (timing_error) hit("bcr_move_with_stray");
        if (last_bunch < 10) hit("bcr_move_early_orbit");
        if (last_bunch > 3550) hit("bcr_move_late_orbit");
        if (latency_last <= 28) hit("bcr_move_short_latency");
        if (latency_last > 200) hit("bcr_move_long_latency");
      end
      if (bits[2] && numbered && last_bunch == BUNCHES - 1) hit("bcr_orbit_end");
      after_restart = 0;
      closed = 1;
      closed_bunch = bunch;
      closed_seq = numbered ? (last_seq + 1) % 1024 : 0;
      closed_accept = bits[0];
      closed_event = bits[1] ? 0 : event_counter;
      closed_commit = 0;
      if (bits[0] && bits[2]) hit("accept_bcr");
      if (bits[0] && bits[1]) hit("accept_ecr");
      if (bunch == 0 && numbered && last_bunch == BUNCHES - 1) hit("bunch_wrap");
      if (cancel_now && bunch == target) hit("cancel_at_close");
      if (((armed && !cancel_now) || arm_now) && bunch == target) begin
        closed_commit = 1;
        hit("commit_target");
      end
    end

    // phase of the next cycle
    if (phase_set || restart) begin
      phase_set = 1;
      phase = (ph + 1) % 10;
    end
    resync_wanted = resync_now || (resync_wanted && !strobe);

    // registers
    if (clear_errors) begin
      if (timing_error) hit("clear_and_count");
      timing_errors = 0;
    end
    if (timing_error && timing_errors < 16'hFFFF) timing_errors++;
    if (bcr_error && timing_errors < 16'hFFFF) timing_errors++;
    set_bits = {
      4'd0,
      rx_error[11:0] | align_error[11:0],
      11'd0,
      readout_error,
      |align_error[11:0] || |strip_align || |side_align,
      |rx_error[11:0] || |strip_rx || |side_rx,
      timing_error || bcr_error
    };
    next_status |= set_bits;
    next_strip_status |= {side_rx | side_align, strip_rx | strip_align};
    if (access && write && addr[11:0] == 12'h02C && (wdata & set_bits) != 0) hit("clear_and_set");
    if (access && write && addr[11:0] == 12'h040 && (wdata[9:0] & (strip_rx | strip_align)) != 0)
      hit("strip_clear_and_set");
    if (access && write && addr[11:0] == 12'h040 && (wdata[11:10] & (side_rx | side_align)) != 0)
      hit("side_clear_and_set");
    if ((side_rx | side_align) != 0) hit("side_error_enabled");
    if (({rx_error[23:22], side_error} & ~{side_keep, side_keep}) != 0) hit("side_error_disabled");
    if ((strip_rx | strip_align) != 0) hit("strip_error_enabled");
    if (((rx_error[21:12] | align_error[21:12]) & ~strip_enable) != 0) hit("strip_error_disabled");
    if (|(next_strip_status & next_strip_enable) && !(|(next_status & next_enable)))
      hit("strip_irq");
    error_status = next_status;
    irq_enable = next_enable;
    strip_error_status = next_strip_status;
    strip_irq_enable = next_strip_enable;
    scratch = next_scratch;
    target = next_target;
    link_resync = resync_links;
    bcr_recover = bcr_moved;
    if (recovery_fire) begin
      link_resync[21:0] = 22'h3FFFFF;
      hit("bcr_recovery_resync");
      if (resync_links != 0) hit("bcr_recovery_with_write");
    end
    recovery_on = bcr_moved || (recovery_on && !recovery_fire);
    if (release_now) begin
      released_valid = 1;
      released_seq   = release_seq;
    end

    if (arm_now) begin
      armed = 1;
      pending = 1;
      latency_at_arm = align_latency;
      side_change = side_delay_change;
      if (side_delay_change) hit("arm_side_delay_change");
    end
    if (cancel_now) begin
      armed   = 0;
      pending = 0;
    end
    // armed stays up through the cycle of the target record
    if (begun) armed = 0;
    // a commit that changes SIDE_DELAY completes with its side frame instead
    if (side_change && commit_done && pending && !armed) hit("commit_done_ignored_for_side");
    if (!side_change && side_commit_done && pending && !armed) hit("side_done_ignored");
    if ((side_change ? side_commit_done : commit_done) && pending && !armed) begin
      pending = 0;
      commits = (commits + 1) % 256;
      hit(side_change ? "commit_done_side" : "commit_done");
    end
    latency_before = latency_last;
    latency_last   = align_latency;
    now++;
  endfunction
endclass

module tb;
  localparam int UNIT_LOCAL = -1;
  localparam int UNIT_NONE = -2;
  localparam int UNIT_PLAY = -3;
  localparam int WATCHDOG_CYCLES = 400000;

  logic                                               clk;
  logic                                               rst_n;
  logic [                       `BCP_AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                                               s_axil_awvalid;
  logic                                               s_axil_awready;
  logic [                        `BCP_REG_DATA_W-1:0] s_axil_wdata;
  logic [                                        3:0] s_axil_wstrb;
  logic                                               s_axil_wvalid;
  logic                                               s_axil_wready;
  logic [                                        1:0] s_axil_bresp;
  logic                                               s_axil_bvalid;
  logic                                               s_axil_bready;
  logic [                       `BCP_AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                                               s_axil_arvalid;
  logic                                               s_axil_arready;
  logic [                        `BCP_REG_DATA_W-1:0] s_axil_rdata;
  logic [                                        1:0] s_axil_rresp;
  logic                                               s_axil_rvalid;
  logic                                               s_axil_rready;
  logic                                               s_timing_valid;
  logic                                               s_timing_bcr;
  logic                                               s_timing_ecr;
  logic                                               s_timing_accept;
  logic [                        `BCP_REG_ADDR_W-1:0] m_reg_addr;
  logic [                        `BCP_REG_DATA_W-1:0] m_reg_wdata;
  logic                                               m_reg_write;
  logic                                               m_reg_read;
  logic [                `BCP_RB_UNITS_WITH_SIDE-1:0] m_reg_sel;
  logic [`BCP_RB_UNITS_WITH_SIDE*`BCP_REG_DATA_W-1:0] s_reg_rdata;
  logic [                `BCP_RB_UNITS_WITH_SIDE-1:0] s_reg_ack;
  logic [                `BCP_RB_UNITS_WITH_SIDE-1:0] s_reg_err;
  logic                                               m_xing_valid;
  logic [                           `BCP_BUNCH_W-1:0] m_xing_bunch;
  logic [                             `BCP_SEQ_W-1:0] m_xing_seq;
  logic                                               m_xing_accept;
  logic [                           `BCP_EVENT_W-1:0] m_xing_event;
  logic                                               m_xing_commit;
  logic                                               m_timing_resync;
  logic [                      `BCP_NUM_RX_LINKS-1:0] m_link_resync;
  logic                                               m_bcr_recover;
  logic                                               m_commit_side_change;
  logic                                               m_commit_armed;
  logic                                               m_commit_pending;
  logic                                               s_commit_done;
  logic [                         `BCP_NUM_LINKS-1:0] s_rx_locked;
  logic [                      `BCP_NUM_RX_LINKS-1:0] s_rx_error;
  logic [                    `BCP_NUM_SIDE_LINKS-1:0] s_side_keep;
  logic [                    `BCP_NUM_SIDE_LINKS-1:0] s_side_error;
  logic                                               s_side_delay_change;
  logic                                               s_side_commit_done;
  logic                                               s_readout_side_too_many;
  logic [                     `BCP_NUM_ALL_LINKS-1:0] s_align_error;
  logic [                   `BCP_NUM_STRIP_LINKS-1:0] s_strip_enable;
  logic [                                        7:0] s_align_latency;
  logic                                               s_release;
  logic [                             `BCP_SEQ_W-1:0] s_release_seq;
  logic [                                        1:0] s_readout_error;
  logic                                               s_readout_busy;
  logic                                               s_readout_margin_short;
  logic                                               irq;

  bcp_control dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_timing_valid         (s_timing_valid),
      .s_timing_bcr           (s_timing_bcr),
      .s_timing_ecr           (s_timing_ecr),
      .s_timing_accept        (s_timing_accept),
      .m_reg_addr             (m_reg_addr),
      .m_reg_wdata            (m_reg_wdata),
      .m_reg_write            (m_reg_write),
      .m_reg_read             (m_reg_read),
      .m_reg_sel              (m_reg_sel),
      .s_reg_rdata            (s_reg_rdata),
      .s_reg_ack              (s_reg_ack),
      .s_reg_err              (s_reg_err),
      .m_xing_valid           (m_xing_valid),
      .m_xing_bunch           (m_xing_bunch),
      .m_xing_seq             (m_xing_seq),
      .m_xing_accept          (m_xing_accept),
      .m_xing_event           (m_xing_event),
      .m_xing_commit          (m_xing_commit),
      .m_timing_resync        (m_timing_resync),
      .m_link_resync          (m_link_resync),
      .m_bcr_recover          (m_bcr_recover),
      .m_commit_armed         (m_commit_armed),
      .m_commit_pending       (m_commit_pending),
      .m_commit_side_change   (m_commit_side_change),
      .s_commit_done          (s_commit_done),
      .s_rx_locked            (s_rx_locked),
      .s_rx_error             (s_rx_error),
      .s_align_error          (s_align_error),
      .s_strip_enable         (s_strip_enable),
      .s_align_latency        (s_align_latency),
      .s_readout_error        (s_readout_error),
      .s_readout_busy         (s_readout_busy),
      .s_readout_margin_short (s_readout_margin_short),
      .irq                    (irq),
      .m_play_select          (),
      .m_play_valid           (),
      .m_play_sof             (),
      .m_play_data            (),
      .s_release              (s_release),
      .s_release_seq          (s_release_seq),
      .s_aligned_valid        (1'b0),
      .s_aligned_index        ('0),
      .s_aligned_data         ('0),
      .s_aligned_bunch        ('0),
      .s_aligned_status       ('0),
      .s_aligned_strip_data   ('0),
      .s_row_valid            (1'b0),
      .s_row_zeroed           ('0),
      .s_row_map_version      ('0),
      .s_strip_row_valid      (1'b0),
      .s_strip_row_zeroed     ('0),
      .s_strip_row_map_version('0),
      .s_side_release         (1'b0),
      .s_side_delay           ('0),
      .s_side_keep            (s_side_keep),
      .s_side_delay_change    (s_side_delay_change),
      .s_side_commit_done     (s_side_commit_done),
      .s_side_aligned_valid   (1'b0),
      .s_side_aligned_index   ('0),
      .s_side_aligned_data    ('0),
      .s_side_aligned_status  ('0),
      .s_side_aligned_bunch   ('0),
      .s_side_aligned_seq     ('0),
      .s_side_error           (s_side_error),
      .s_readout_side_too_many(s_readout_side_too_many)
  );

  // answers of the playback and spy regions after reset, before any write to them; a read
  // returns 0 except PLAY_LENGTH, whose reset value is 1
  function automatic bit [1:0] play_idle_resp(bit [17:0] addr, bit write, bit [31:0] wdata);
    bit [17:0] a = {addr[17:2], 2'b00};
    if (a == 18'h10000 || a == 18'h10004 || a == 18'h10008 || a == 18'h1010C)
      return (write && a != 18'h10000 && a != 18'h10004) ? 2'b10 : 2'b00;
    if (a >= 18'h1A000 && a < 18'h20000) return write ? 2'b10 : 2'b00;
    if (a[17:16] == 2'b10) begin
      if (a >= 18'h20040 && a < 18'h20068)
        return (write && (wdata == 0 || wdata > 25)) ? 2'b10 : 2'b00;
      if (a >= 18'h20080 && a < 18'h200A8) return (write && wdata > 255) ? 2'b10 : 2'b00;
      if (a >= 18'h24000 && a < 18'h29000) return 2'b00;
      if (a >= 18'h2A000 && a < 18'h2F000) return write ? 2'b10 : 2'b00;
      return 2'b10;
    end
    if (a[17:16] == 2'b11) begin
      if (a >= 18'h30040 && a < 18'h30048)
        return (write && (wdata == 0 || wdata > 25)) ? 2'b10 : 2'b00;
      if (a >= 18'h30080 && a < 18'h30088) return (write && wdata > 255) ? 2'b10 : 2'b00;
      if (a >= 18'h34000 && a < 18'h35000) return 2'b00;
      if (a >= 18'h3A000 && a < 18'h3B000) return write ? 2'b10 : 2'b00;
      return 2'b10;
    end
    $fatal(1, "playback and spy address %05h is not modelled in this bench", a);
    return 2'b10;
  endfunction

  function automatic bit [31:0] play_idle_data(bit [17:0] addr);
    bit [17:0] a = {addr[17:2], 2'b00};
    return ((a >= 18'h20040 && a < 18'h20068) || (a >= 18'h30040 && a < 18'h30048)) ? 32'd1 : 32'd0;
  endfunction

  // bench state
  control_model        model;
  tb_rng               bus_rng;
  tb_rng               unit_rng;
  tb_rng               timing_rng;
  tb_rng               input_rng;
  tb_rng               margin_rng;
  tb_rng               test_rng;
  tb_rng               strip_rng;
  tb_rng               side_rng;
  string               test_name;
  int unsigned         seed;
  longint              cycle;
  bit                  model_ready;
  bit                  in_reset;
  int                  mismatches;

  // stimulus settings
  bit                  strobe_auto;
  int                  strobe_offset;
  int                  strobe_ok_per_mille;
  int                  stray_per_mille;
  int                  accept_per_mille;
  int                  bcr_per_mille;
  int                  ecr_per_mille;
  int                  error_per_mille;
  int                  busy_per_mille;
  int                  margin_per_mille;
  // side inputs: errors of links 22 and 23 ({lane B, lane A, rx B, rx A}), too many side slices,
  // and the side merge's done pulse some cycles after the formatter's
  int                  side_error_per_mille;
  int                  side_many_per_mille;
  bit           [ 3:0] side_error_plan      [longint];
  int                  side_done_extra;
  longint              side_done_cycle;
  int                  bcr_pulses;
  int                  silent_per_mille;
  int                  unit_err_per_mille;
  int                  late_per_mille;
  int                  done_delay_min;
  int                  done_delay_max;
  bit                  strip_traffic;
  bit           [ 2:0] strobe_plan          [longint];
  bit                  strobe_skip          [longint];
  // rx and aligner errors of links 0 to 11, readout errors, rx and aligner errors of links 12 to 21
  bit           [45:0] error_plan           [longint];

  // expected answers
  typedef struct {
    bit        write;
    bit [17:0] addr;
    bit [1:0]  resp;
    bit [31:0] data;
    longint    earliest;
  } answer_t;

  typedef struct {
    int        unit;
    bit        write;
    bit [15:0] addr;
    bit [31:0] wdata;
  } request_t;

  typedef struct {
    bit [17:0]     addr;
    string         name;
    string access;
    bit [31:0]     reset;
    bit [31:0]     mask;
  } reg_t;

  typedef struct {
    bit [17:0] addr;
    int        unit;
  } route_t;

  answer_t                                answers            [$];
  request_t                               requests           [$];

  // register-bus units
  bit                                     unit_busy;
  int                                     unit_index;
  bit                                     unit_silent;
  bit                                     unit_fail;
  bit                                     unit_write;
  bit       [                       15:0] unit_addr;
  bit       [                       31:0] unit_wdata;
  bit       [                       31:0] unit_data;
  longint                                 unit_request_cycle;
  longint                                 unit_ack_cycle;
  bit       [                       31:0] unit_memory        [bit [21:0]];
  int                                     last_unit;
  bit       [`BCP_RB_UNITS_WITH_SIDE-1:0] last_sel;
  bit       [      `BCP_NUM_RX_LINKS-1:0] resync_seen;
  longint                                 commit_done_cycle;

  // stand-in for the aligner's schedule: crossings are released at P0 + L at least ten cycles
  // apart, the shadow takes accepted LATENCY writes and becomes active in R(x) + 1 of the
  // token crossing x, and crossings that the new schedule passes are skipped
  typedef struct {
    longint p0;
    int     seq;
    bit     commit;
  } crossing_t;
  bit        [7:0] align_shadow;
  bit        [7:0] align_active;
  bit        [9:0] strip_shadow;
  bit        [9:0] strip_active;
  bit        [9:0] strip_change_value;
  crossing_t       align_queue        [$];
  bit              align_token;
  longint          align_last_release;
  bit              release_drive;
  // per sequence number: P0, release cycle and latency, or the cycle in which it was skipped
  longint          xing_p0            [int];
  longint          release_cycle      [int];
  int              release_latency    [int];
  longint          skip_cycle         [int];
  longint          token_release;
  longint          change_cycle;
  bit        [7:0] change_value;

  // stand-in for the side aligner's tables: accepted SIDE_ENABLE and SIDE_DELAY writes load the
  // shadows, the token release R makes them active in R + 3, and a side lane keeps the receiver's
  // words from S + 1 of the token crossing, S = R + 39 + SIDE_DELAY. With side_auto set the
  // stand-in drives s_side_keep and s_side_delay_change, otherwise the test does.
  typedef struct {
    longint   at;
    bit [1:0] value;
  } keep_change_t;
  bit                 side_auto;
  bit           [1:0] side_enable_shadow;
  bit           [8:0] side_delay_shadow;
  bit           [1:0] side_enable_active;
  bit           [8:0] side_delay_active;
  bit           [1:0] side_enable_next;
  bit           [8:0] side_delay_next;
  longint             side_active_cycle;
  longint             side_token_release;
  keep_change_t       keep_changes       [$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) resync_seen <= resync_seen | m_link_resync;

  // the bcr recovery pulse, apart from the model: in the cycle before the record of a crossing
  // whose bcr moved the count, that is a record of bunch 0 whose previous record was not 3563,
  // unless a restarting strobe drops that record
  bit pulse_seen;
  int previous_bunch;
  always @(posedge clk) begin
    if (!rst_n) begin
      pulse_seen     <= 0;
      previous_bunch <= -1;
    end else begin
      if (m_xing_valid) begin
        automatic bit moved = (m_xing_bunch == 0) && previous_bunch >= 0 && previous_bunch != 3563;
        if (moved != pulse_seen) begin
          $error("cycle %0d: record of bunch %0d after %0d with bcr recovery pulse %0b", cycle,
                 m_xing_bunch, previous_bunch, pulse_seen);
          mismatches++;
        end
        previous_bunch <= m_xing_bunch;
      end else if (pulse_seen && !m_timing_resync) begin
        $error("cycle %0d: bcr recovery pulse not followed by a record", cycle);
        mismatches++;
      end
      if (m_bcr_recover) bcr_pulses++;
      pulse_seen <= m_bcr_recover;
    end
  end

  function automatic bit [31:0] unit_read_value(int unit, bit [15:0] addr);
    bit [21:0] key = {unit[5:0], addr};
    if (unit_memory.exists(key)) return unit_memory[key];
    return {addr, 8'(unit), 8'hA5} ^ 32'h5A00_0000;
  endfunction

  // timing strobes, error inputs, busy and commit completion
  always @(posedge clk) begin
    longint next_cycle;
    bit valid;
    bit [2:0] bits;
    bit [45:0] errors;
    bit [3:0] side_errors;

    next_cycle = cycle + 1;
    valid = 0;
    bits = 0;
    errors = 0;
    side_errors = 0;

    if (strobe_auto && ((next_cycle - strobe_offset) % 10 == 0) && !strobe_skip.exists(
            next_cycle
        ) && timing_rng.chance(
            strobe_ok_per_mille
        )) begin
      valid = 1;
      bits = {
        timing_rng.chance(bcr_per_mille),
        timing_rng.chance(ecr_per_mille),
        timing_rng.chance(accept_per_mille)
      };
    end
    if (strobe_auto && timing_rng.chance(stray_per_mille)) begin
      valid = 1;
      bits  = 3'(timing_rng.next());
    end
    if (strobe_plan.exists(next_cycle)) begin
      valid = 1;
      bits  = strobe_plan[next_cycle];
      strobe_plan.delete(next_cycle);
    end
    if (strobe_skip.exists(next_cycle)) strobe_skip.delete(next_cycle);
    s_timing_valid  <= valid;
    s_timing_bcr    <= bits[2];
    s_timing_ecr    <= bits[1];
    s_timing_accept <= bits[0];

    for (int i = 0; i < 26; i++) errors[i] = input_rng.chance(error_per_mille);
    for (int i = 26; i < 46; i++) errors[i] = strip_rng.chance(error_per_mille);
    if (error_plan.exists(next_cycle)) begin
      errors |= error_plan[next_cycle];
      error_plan.delete(next_cycle);
    end
    for (int i = 0; i < 4; i++) side_errors[i] = side_rng.chance(side_error_per_mille);
    if (side_error_plan.exists(next_cycle)) begin
      side_errors |= side_error_plan[next_cycle];
      side_error_plan.delete(next_cycle);
    end
    s_rx_error    <= {side_errors[1:0], errors[35:26], errors[11:0]};
    s_side_error  <= side_errors[3:2];
    s_align_error <= {errors[45:36], errors[23:12]};
    if (side_rng.chance(side_many_per_mille)) s_readout_side_too_many <= !s_readout_side_too_many;
    s_readout_error <= errors[25:24];
    s_rx_locked     <= 12'(input_rng.next());
    if (input_rng.chance(busy_per_mille)) s_readout_busy <= !s_readout_busy;
    if (margin_rng.chance(margin_per_mille)) s_readout_margin_short <= !s_readout_margin_short;

    // the output formatter finishes a commit some crossings after its record
    if (rst_n && m_xing_valid && m_xing_commit)
      commit_done_cycle = cycle + input_rng.range(done_delay_min, done_delay_max);
    s_commit_done <= rst_n && (next_cycle == commit_done_cycle);
    if (rst_n && m_xing_valid && m_xing_commit)
      side_done_cycle = commit_done_cycle + side_done_extra;
    s_side_commit_done <= rst_n && (next_cycle == side_done_cycle);

    // records are issued in P0 + 6; the release of the next cycle uses this cycle's latency
    s_release          <= 1'b0;
    s_release_seq      <= '0;
    if (!rst_n) begin
      align_shadow = 40;
      align_active = 40;
      strip_shadow = 0;
      strip_active = 0;
      align_queue.delete();
      align_token = 0;
      align_last_release = -100;
      change_cycle = -1;
      side_enable_active = 0;
      side_delay_active = 0;
      side_active_cycle = -1;
      side_token_release = -1;
      keep_changes.delete();
    end else begin
      automatic crossing_t kept          [$];
      automatic bit        released = 0;
      automatic bit        token_now = 0;
      if (m_timing_resync) begin
        foreach (align_queue[i]) if (align_queue[i].commit) align_token = 1;
        align_queue.delete();
      end
      if (m_xing_valid) begin
        align_queue.push_back('{p0: cycle - 6, seq: int'(m_xing_seq), commit: m_xing_commit});
        xing_p0[int'(m_xing_seq)] = cycle - 6;
        release_cycle.delete(int'(m_xing_seq));
        skip_cycle.delete(int'(m_xing_seq));
      end
      foreach (align_queue[i]) begin
        if (align_queue[i].p0 + align_active == next_cycle) begin
          if (next_cycle - align_last_release >= 10) begin
            released = 1;
            token_now = align_queue[i].commit || align_token;
            release_cycle[align_queue[i].seq] = next_cycle;
            release_latency[align_queue[i].seq] = align_active;
            if (release_drive) begin
              s_release     <= 1'b1;
              s_release_seq <= 10'(align_queue[i].seq);
            end
          end else begin
            skip_cycle[align_queue[i].seq] = next_cycle;
            if (align_queue[i].commit) align_token = 1;
          end
        end else begin
          kept.push_back(align_queue[i]);
        end
      end
      align_queue = kept;
      if (released) begin
        align_last_release = next_cycle;
        align_token = 0;
      end
      // the new latency from the cycle after the token release; records it has passed are
      // dropped, and a dropped token moves on
      if (token_now) begin
        token_release = next_cycle;
        change_cycle = next_cycle + 1;
        change_value = align_shadow;
        strip_change_value = strip_shadow;
        kept.delete();
        foreach (align_queue[i]) begin
          if (align_queue[i].p0 + align_shadow <= next_cycle + 1) begin
            skip_cycle[align_queue[i].seq] = next_cycle;
            if (align_queue[i].commit) align_token = 1;
          end else begin
            kept.push_back(align_queue[i]);
          end
        end
        align_queue = kept;
      end
      if (token_now) begin
        side_token_release = next_cycle;
        side_active_cycle = next_cycle + 3;
        side_enable_next = side_enable_shadow;
        side_delay_next = side_delay_shadow;
        keep_changes.push_back('{at: next_cycle + 39 + side_delay_shadow + 1,
                               value: side_enable_shadow});
      end

      // side tables and lanes
      if (side_auto && ((s_rx_error[23:22] | s_side_error) & (s_side_keep ^ side_enable_active)) != 0)
        model.hit("side_error_lane_apart");
      if (side_active_cycle == next_cycle) begin
        side_enable_active = side_enable_next;
        side_delay_active  = side_delay_next;
      end
      if (keep_changes.size() != 0 && keep_changes[0].at == next_cycle) begin
        if (side_auto) s_side_keep <= keep_changes[0].value;
        void'(keep_changes.pop_front());
      end
      if (side_auto) s_side_delay_change <= side_delay_shadow != side_delay_active;

      if (change_cycle == next_cycle) begin
        align_active = change_value;
        if (strip_active != strip_change_value) model.hit("strip_enable_changed");
        strip_active = strip_change_value;
      end
    end
    s_align_latency <= align_active;
    s_strip_enable  <= strip_active;
  end

  // a ready output only in the cycle after its valid was offered out of reset
  bit last_rst_n;
  bit last_read_offer;
  bit last_write_offer;

  always @(posedge clk) begin
    if (rst_n && s_axil_arready && !(last_rst_n && last_read_offer && !last_write_offer)) begin
      $error("cycle %0d: arready without a read offered in the cycle before", cycle);
      mismatches++;
    end
    if (rst_n && (s_axil_awready || s_axil_wready) && !(last_rst_n && last_write_offer)) begin
      $error("cycle %0d: awready or wready without a write offered in the cycle before", cycle);
      mismatches++;
    end
    last_rst_n       <= rst_n;
    last_read_offer  <= s_axil_arvalid;
    last_write_offer <= s_axil_awvalid && s_axil_wvalid;
  end

  // expected-value model, register-bus units and checks
  always @(posedge clk) begin
    bit              access;
    bit              write;
    bit       [17:0] addr;
    bit       [31:0] wdata;
    bit              err;
    bit       [31:0] rdata;
    int              unit;
    answer_t         answer;
    request_t        request;

    if (!rst_n) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid) begin
        $error("cycle %0d: handshake signals not low in reset", cycle);
        mismatches++;
      end
      if (in_reset && (m_xing_valid || m_commit_armed || m_commit_pending || m_link_resync != 0
                       || irq || m_reg_write || m_reg_read)) begin
        $error("cycle %0d: outputs not idle in reset", cycle);
        mismatches++;
      end
      in_reset = 1;
      model.reset();
      model_ready = 1;
      side_enable_shadow = 0;
      side_delay_shadow = 0;
      answers.delete();
      requests.delete();
      unit_busy = 0;
      commit_done_cycle = -1;
      s_reg_ack   <= '0;
      s_reg_err   <= '0;
      s_reg_rdata <= '0;
    end else if (model_ready) begin
      in_reset = 0;

      // outputs of the cycle that just ended
      if (m_timing_resync !== (s_timing_valid && model.resync_wanted)) begin
        $error("cycle %0d: m_timing_resync %0b with strobe %0b, resync wanted %0b", cycle,
               m_timing_resync, s_timing_valid, model.resync_wanted);
        mismatches++;
      end
      if (m_link_resync !== model.link_resync) begin
        $error("cycle %0d: m_link_resync %06h, expected %06h", cycle, m_link_resync,
               model.link_resync);
        mismatches++;
      end
      if (m_commit_armed !== model.armed || m_commit_pending !== model.pending) begin
        $error("cycle %0d: armed %0b pending %0b, expected %0b %0b", cycle, m_commit_armed,
               m_commit_pending, model.armed, model.pending);
        mismatches++;
      end
      if (irq !== model.irq()) begin
        $error("cycle %0d: irq %0b, expected %0b (status %08h enable %08h)", cycle, irq,
               model.irq(), model.error_status, model.irq_enable);
        mismatches++;
      end

      // address handshakes
      access = 0;
      write  = 0;
      addr   = 0;
      wdata  = 0;
      if ((s_axil_awvalid && s_axil_awready) != (s_axil_wvalid && s_axil_wready)) begin
        $error("cycle %0d: address and data of a write not accepted together", cycle);
        mismatches++;
      end
      if (s_axil_awvalid && s_axil_awready && s_axil_arvalid && s_axil_arready) begin
        $error("cycle %0d: write and read accepted in one cycle", cycle);
        mismatches++;
      end
      if ((s_axil_awvalid && s_axil_awready) || (s_axil_arvalid && s_axil_arready)) begin
        write = s_axil_awvalid && s_axil_awready;
        addr  = write ? s_axil_awaddr : s_axil_araddr;
        wdata = s_axil_wdata;
        if (answers.size() != 0) begin
          $error("cycle %0d: transfer %05h accepted while one is open", cycle, addr);
          mismatches++;
        end
        unit = model.route(addr, write);
        if (unit == UNIT_LOCAL) begin
          access = 1;
        end else if (unit == UNIT_NONE) begin
          answer = '{write: write, addr: addr, resp: 2'b10, data: 0, earliest: cycle + 1};
          answers.push_back(answer);
        end else if (unit == UNIT_PLAY) begin
          // only the idle state of playback and spy is modelled here; their own bench covers them
          answer = '{
              write: write,
              addr: addr,
              resp: play_idle_resp(addr, write, wdata),
              data: write ? 32'd0 : play_idle_data(addr),
              earliest: cycle + 2
          };
          answers.push_back(answer);
        end else begin
          request = '{unit: unit, write: write, addr: addr[17:2], wdata: wdata};
          requests.push_back(request);
        end
      end

      // register-bus units
      if (m_reg_write || m_reg_read) begin
        if (unit_busy) begin
          $error("cycle %0d: request while unit %0d is still answering", cycle, unit_index);
          mismatches++;
        end
        if (requests.size() == 0) begin
          $error("cycle %0d: unexpected request sel %b addr %04h write %0b", cycle, m_reg_sel,
                 m_reg_addr, m_reg_write);
          mismatches++;
        end else begin
          request  = requests.pop_front();
          last_sel = m_reg_sel;
          if (m_reg_sel != (`BCP_RB_UNITS_WITH_SIDE'(1) << request.unit) || m_reg_addr != request.addr
              || m_reg_write != request.write || (request.write && m_reg_wdata != request.wdata)) begin
            $error(
                "cycle %0d: request sel %b addr %04h write %0b data %08h, expected unit %0d addr %04h write %0b data %08h",
                cycle, m_reg_sel, m_reg_addr, m_reg_write, m_reg_wdata, request.unit, request.addr,
                request.write, request.wdata);
            mismatches++;
          end
          unit_busy = 1;
          unit_index = request.unit;
          unit_write = request.write;
          unit_addr = request.addr;
          unit_wdata = request.wdata;
          last_unit = request.unit;
          unit_request_cycle = cycle;
          unit_silent = unit_rng.chance(silent_per_mille);
          unit_fail = unit_rng.chance(unit_err_per_mille);
          unit_ack_cycle = cycle +
              (unit_rng.chance(late_per_mille) ? unit_rng.range(9, 16) : unit_rng.range(1, 8));
          unit_data = unit_read_value(request.unit, request.addr);
          if (unit_silent) begin
            model.hit("timeout");
            answer = '{
                write: request.write,
                addr: {request.addr, 2'b00},
                resp: 2'b10,
                data: 0,
                earliest: cycle + 17
            };
          end else begin
            if (unit_fail) model.hit("unit_error");
            if (unit_ack_cycle > cycle + 8) model.hit("late_answer");
            answer = '{
                write: request.write,
                addr: {request.addr, 2'b00},
                resp: unit_fail ? 2'b10 : 2'b00,
                data: (unit_fail || request.write) ? 0 : unit_data,
                earliest: unit_ack_cycle + 1
            };
          end
          answers.push_back(answer);
        end
      end else if (unit_busy) begin
        if (m_reg_sel != (`BCP_RB_UNITS_WITH_SIDE'(1) << unit_index) || m_reg_addr != unit_addr
            || (unit_write && m_reg_wdata != unit_wdata)) begin
          $error("cycle %0d: request to unit %0d changed before its answer (sel %b addr %04h)",
                 cycle, unit_index, m_reg_sel, m_reg_addr);
          mismatches++;
        end
        if (!unit_silent && cycle == unit_ack_cycle) begin
          unit_busy = 0;
          if (unit_write && !unit_fail) unit_memory[{unit_index[5:0], unit_addr}] = unit_wdata;
          if (unit_write && !unit_fail && unit_index == `BCP_RB_ALIGN && unit_addr == 16'h0800)
          begin
            align_shadow = (unit_wdata[7:0] < 8) ? 8'd8 : unit_wdata[7:0];
            model.hit("latency_written");
          end
          if (unit_write && !unit_fail && unit_index == `BCP_RB_ALIGN && unit_addr == 16'h0804
              && unit_wdata[31:10] == 0)
            strip_shadow = unit_wdata[9:0];
          if (unit_write && !unit_fail && unit_index == `BCP_RB_SIDE_ALIGN && unit_addr == 16'h0C00)
            side_enable_shadow = unit_wdata[1:0];
          if (unit_write && !unit_fail && unit_index == `BCP_RB_SIDE_ALIGN && unit_addr == 16'h0C01)
            side_delay_shadow = unit_wdata[8:0];
        end
        if (unit_silent && cycle == unit_request_cycle + 16) unit_busy = 0;
      end
      if (unit_busy && !unit_silent && cycle + 1 == unit_ack_cycle) begin
        s_reg_ack <= `BCP_RB_UNITS_WITH_SIDE'(1) << unit_index;
        s_reg_err <= unit_fail ? `BCP_RB_UNITS_WITH_SIDE'(1) << unit_index : `BCP_RB_UNITS_WITH_SIDE'(0);
        s_reg_rdata <= (unit_write || unit_fail) ? '0 :
            (`BCP_RB_UNITS_WITH_SIDE * `BCP_REG_DATA_W)'(unit_data) << (32 * unit_index);
      end else begin
        s_reg_ack   <= '0;
        s_reg_err   <= '0;
        s_reg_rdata <= '0;
      end

      model.step(s_timing_valid, s_timing_bcr, s_timing_ecr, s_timing_accept, s_rx_error,
                 s_align_error, s_strip_enable, s_align_latency, s_release, s_release_seq,
                 s_readout_error, s_readout_busy, s_readout_margin_short, s_commit_done,
                 s_side_keep, s_side_error, s_side_delay_change, s_side_commit_done,
                 s_readout_side_too_many, access, write, addr, wdata, err, rdata);

      // the record of this cycle, which a restarting strobe in the same cycle drops
      if (m_xing_valid !== model.record_valid) begin
        $error("cycle %0d: m_xing_valid %0b, expected %0b ", cycle, m_xing_valid,
               model.record_valid);
        mismatches++;
      end else if (model.record_valid) begin
        if (m_xing_bunch != model.record_bunch || m_xing_seq != model.record_seq
            || m_xing_accept != model.record_accept || m_xing_commit != model.record_commit
            || (model.record_accept && m_xing_event != model.record_event)) begin
          $error(
              "cycle %0d: record bunch %0d seq %0d accept %0b event %0d commit %0b, expected %0d %0d %0b %0d %0b",
              cycle, m_xing_bunch, m_xing_seq, m_xing_accept, m_xing_event, m_xing_commit,
              model.record_bunch, model.record_seq, model.record_accept, model.record_event,
              model.record_commit);
          mismatches++;
        end
      end
      if (m_bcr_recover !== model.bcr_recover) begin
        $error("cycle %0d: m_bcr_recover %0b, expected %0b", cycle, m_bcr_recover,
               model.bcr_recover);
        mismatches++;
      end
      if (access) begin
        answer = '{
            write: write,
            addr: addr,
            resp: err ? 2'b10 : 2'b00,
            data: rdata,
            earliest: cycle + 1
        };
        answers.push_back(answer);
      end

      // responses
      if ((s_axil_bvalid && s_axil_bready) || (s_axil_rvalid && s_axil_rready)) begin
        if (answers.size() == 0) begin
          $error("cycle %0d: response without a transfer", cycle);
          mismatches++;
        end else begin
          answer = answers.pop_front();
          if (s_axil_bvalid != answer.write) begin
            $error("cycle %0d: %s response for a %s of %05h", cycle,
                   s_axil_bvalid ? "write" : "read", answer.write ? "write" : "read", answer.addr);
            mismatches++;
          end else if (answer.write && s_axil_bresp != answer.resp) begin
            $error("cycle %0d: write %05h bresp %0d, expected %0d", cycle, answer.addr,
                   s_axil_bresp, answer.resp);
            mismatches++;
          end else if (!answer.write && (s_axil_rresp != answer.resp
                       || (answer.resp == 2'b00 && s_axil_rdata != answer.data))) begin
            $error("cycle %0d: read %05h rresp %0d data %08h, expected %0d %08h", cycle,
                   answer.addr, s_axil_rresp, s_axil_rdata, answer.resp, answer.data);
            mismatches++;
          end
          if (cycle < answer.earliest) begin
            $error("cycle %0d: response to %05h before cycle %0d", cycle, answer.addr,
                   answer.earliest);
            mismatches++;
          end
        end
      end
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles in test %s", cycle, test_name);
  end

  // AXI4-Lite master
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  `include "bcp_axil_master.svh"

  // write and read presented in the same cycle; the write must be taken first
  task automatic axi_write_read(bit [17:0] waddr, bit [31:0] wdata, bit [17:0] raddr,
                                output bit [31:0] rdata);
    bit write_taken = 0;
    bit read_taken = 0;
    bit got_b = 0;
    bit got_r = 0;
    longint start = cycle;

    #1;
    s_axil_awaddr  <= waddr;
    s_axil_wdata   <= wdata;
    s_axil_araddr  <= raddr;
    s_axil_awvalid <= 1;
    s_axil_wvalid  <= 1;
    s_axil_arvalid <= 1;
    s_axil_bready  <= 1;
    s_axil_rready  <= 1;
    model.hit("write_read_same_cycle");
    while (!(got_b && got_r)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) begin
        write_taken = 1;
        s_axil_awvalid <= 0;
        s_axil_wvalid  <= 0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        if (!write_taken) begin
          $error("cycle %0d: read of %05h taken before the write of %05h", cycle, raddr, waddr);
          mismatches++;
        end
        read_taken = 1;
        s_axil_arvalid <= 0;
      end
      if (s_axil_bvalid) got_b = 1;
      if (s_axil_rvalid) begin
        got_r = 1;
        rdata = s_axil_rdata;
      end
      if (cycle - start > 300) $fatal(1, "write and read not finished");
    end
    s_axil_bready <= 0;
    s_axil_rready <= 0;
  endtask

  task automatic bus_idle();
    s_axil_awvalid <= 0;
    s_axil_wvalid  <= 0;
    s_axil_arvalid <= 0;
    s_axil_bready  <= 0;
    s_axil_rready  <= 0;
  endtask

  task automatic expect_word(string what, bit [31:0] seen, bit [31:0] expected);
    if (seen !== expected) begin
      $error("%s: read %08h, expected %08h", what, seen, expected);
      mismatches++;
    end
  endtask

  task automatic expect_resp(string what, bit [1:0] seen, bit [1:0] expected);
    if (seen !== expected) begin
      $error("%s: response %0d, expected %0d", what, seen, expected);
      mismatches++;
    end
  endtask

  task automatic apply_reset(int length);
    bus_idle();
    rst_n <= 0;
    wait_cycles(length);
    rst_n <= 1;
  endtask

  // return just after the edge before a cycle of the given phase, so that
  // strobe_plan[cycle + 1] lands on it
  task automatic wait_phase(int phase);
    int guard = 0;
    do begin
      @(posedge clk);
      #1;
      guard++;
      if (guard > 200) $fatal(1, "phase %0d never reached", phase);
    end while (!(model.phase_set && model.phase == (phase + 9) % 10));
  endtask

  task automatic require(string names[]);
    foreach (names[i]) begin
      if (model.seen(names[i]) == 0) begin
        $error("test %s never reached case %s", test_name, names[i]);
        mismatches++;
      end
    end
  endtask

  task automatic quiet_inputs();
    strobe_auto = 0;
    error_per_mille = 0;
    busy_per_mille = 0;
    stray_per_mille = 0;
  endtask

  task automatic regular_strobes();
    strobe_auto = 1;
    strobe_ok_per_mille = 1000;
    stray_per_mille = 0;
  endtask

  // read back the counters and status so that the model compares them
  task automatic observe();
    bit [17:0] addrs[] = '{18'h00C, 18'h010, 18'h014, 18'h018, 18'h028, 18'h02C, 18'h034};
    bit [31:0] data;
    bit [ 1:0] resp;
    foreach (addrs[i]) axi_read(addrs[i], data, resp);
  endtask

  // random register traffic over the whole map
  task automatic random_access();
    bit [17:0] addr;
    bit [31:0] data;
    bit [ 1:0] resp;
    int        pick = test_rng.range(0, 99);
    int        offset;

    data = 32'(test_rng.next());
    if (strip_traffic && pick < 12) begin
      // strip enables through the aligner, strip status and masks, strip mapper
      case (test_rng.range(
          0, 3
      ))
        0: addr = 18'h02010;
        1: addr = test_rng.chance(500) ? 18'h00040 : 18'h00044;
        2: addr = 18'h06000 + 18'(test_rng.range(0, 1023) * 4);
        default:
        addr = 18'h01300 + 18'(test_rng.range(0, 11) * 64) + 18'(test_rng.range(0, 15) * 4);
      endcase
      if (addr == 18'h02010 && test_rng.chance(900)) data = 32'(data[9:0]);
      if (test_rng.chance(400)) axi_read(addr, data, resp);
      else axi_write(addr, data, resp);
    end else if (pick < 35) begin
      addr = 18'(test_rng.range(0, 16) * 4);
      if (test_rng.chance(100)) addr = 18'(test_rng.range(0, 1023) * 4);
      if (test_rng.chance(500)) axi_read(addr, data, resp);
      else begin
        if (addr == 18'h008 && !test_rng.chance(100)) data[0] = 0;
        if (addr == 18'h024) data = test_rng.range(0, 3);
        axi_write(addr, data, resp);
      end
    end else if (pick < 50) begin
      offset = (int'(model.last_bunch) + test_rng.range(0, 12) + 3564 - 2) % 3564;
      if (test_rng.chance(50)) offset = test_rng.range(3560, 4095);
      axi_write(18'h020, offset, resp);
      axi_write(18'h024, test_rng.chance(800) ? 1 : test_rng.range(0, 3), resp);
    end else if (pick < 55) begin
      axi_write(18'h024, 2, resp);
    end else if (pick < 60) begin
      addr = 18'(test_rng.range(0, 16) * 4);
      axi_write_read(addr, data, test_rng.chance(500) ? addr : 18'(test_rng.range(0, 16) * 4),
                     data);
    end else begin
      case (test_rng.range(
          0, 9
      ))
        0: addr = 18'h01000 + 18'(test_rng.range(0, 63) * 64) + 18'(test_rng.range(0, 15) * 4);
        1: addr = 18'h02000 + 18'(test_rng.range(0, 1023) * 4);
        2: addr = 18'h04000 + 18'(test_rng.range(0, 2047) * 4);
        3:
        addr = test_rng.chance(250) ? 18'h07000 + 18'(test_rng.range(0, 1023) * 4) :
            18'h08000 + 18'(test_rng.range(0, 2047) * 4);
        4: addr = 18'h0A000 + 18'(test_rng.range(0, 1023) * 4);
        5: begin
          addr = 18'(test_rng.range(0, 65535) * 4);
          if (addr[17:16] != 2'b00) addr[17:16] = 2'b11;
        end
        6: addr = test_rng.chance(500) ? 18'h02000 : 18'h0A00C;
        7: addr = 18'h048FC + 18'(test_rng.range(0, 2) * 4);
        8: addr = 18'h05034 + 18'(test_rng.range(0, 2) * 4);
        default: addr = 18'h0A0FC + 18'(test_rng.range(0, 1) * 4);
      endcase
      if (test_rng.chance(500)) axi_read(addr, data, resp);
      else axi_write(addr, data, resp);
    end
    wait_cycles(test_rng.range(0, 4));
  endtask

  // tests
  task automatic test_reset_values();
    reg_t regs[] = '{
        '{18'h000, "ID", "RO", 32'h42435031, 0},
        '{18'h004, "VERSION", "RO", 32'h00010400, 0},
        '{18'h008, "CONTROL", "WO", 0, 0},
        '{18'h00C, "STATUS", "RO", 0, 0},
        '{18'h010, "BUNCH", "RO", 0, 0},
        '{18'h014, "EVENT", "RO", 0, 0},
        '{18'h018, "TIMING_ERRORS", "CLR", 0, 0},
        '{18'h01C, "LINK_RESYNC", "WO", 0, 0},
        '{18'h020, "COMMIT_TARGET", "RW", 0, 32'h00000FFF},
        '{18'h024, "COMMIT_CTRL", "WO", 0, 0},
        '{18'h028, "COMMIT_STATUS", "RO", 0, 0},
        '{18'h02C, "ERROR_STATUS", "W1C", 0, 0},
        '{18'h030, "IRQ_ENABLE", "RW", 0, 32'h0FFF001F},
        '{18'h034, "ACCEPT_COUNT", "RO", 0, 0},
        '{18'h03C, "SCRATCH", "RW", 0, 32'hFFFFFFFF},
        '{18'h040, "STRIP_ERROR_STATUS", "W1C", 0, 0},
        '{18'h044, "STRIP_IRQ_ENABLE", "RW", 0, 32'h00000FFF}
    };
    bit [17:0] unlisted[] = '{18'h038, 18'h048, 18'h100, 18'h800, 18'hFFC};
    bit [31:0] data;
    bit [1:0] resp;
    bit [31:0] pattern;

    quiet_inputs();
    s_readout_busy <= 0;
    apply_reset(3);
    foreach (regs[i]) begin
      axi_read(regs[i].addr, data, resp);
      expect_resp({regs[i].name, " reset read"}, resp, 2'b00);
      expect_word({regs[i].name, " reset value"}, data, regs[i].reset);
    end
    foreach (regs[i]) begin
      pattern = 32'(test_rng.next()) | 32'h1;
      case (regs[i].access)
        "RO": begin
          axi_write(regs[i].addr, pattern, resp);
          expect_resp({regs[i].name, " write"}, resp, 2'b10);
          axi_read(regs[i].addr, data, resp);
          expect_word({regs[i].name, " after refused write"}, data, regs[i].reset);
        end
        "WO": begin
          axi_write(regs[i].addr, 0, resp);
          expect_resp({regs[i].name, " write"}, resp, 2'b00);
          axi_read(regs[i].addr, data, resp);
          expect_word({regs[i].name, " read"}, data, 0);
        end
        "RW": begin
          axi_write(regs[i].addr, pattern, resp);
          expect_resp({regs[i].name, " write"}, resp, 2'b00);
          axi_read(regs[i].addr, data, resp);
          expect_word({regs[i].name, " read back"}, data, pattern & regs[i].mask);
          axi_write(regs[i].addr, ~pattern, resp);
          axi_read(regs[i].addr, data, resp);
          expect_word({regs[i].name, " read back"}, data, ~pattern & regs[i].mask);
        end
        default: begin
          axi_write(regs[i].addr, 32'hFFFFFFFF, resp);
          expect_resp({regs[i].name, " write"}, resp, 2'b00);
          axi_read(regs[i].addr, data, resp);
          expect_word({regs[i].name, " after clear"}, data, 0);
        end
      endcase
    end
    foreach (unlisted[i]) begin
      axi_read(unlisted[i], data, resp);
      expect_resp("unlisted read", resp, 2'b10);
      axi_write(unlisted[i], 32'hFFFFFFFF, resp);
      expect_resp("unlisted write", resp, 2'b10);
    end

    // the error and interrupt path
    axi_write(18'h030, 32'hFFFFFFFF, resp);
    error_plan[cycle+3] = 46'h1 << 24;
    wait_cycles(5);
    axi_read(18'h02C, data, resp);
    expect_word("ERROR_STATUS after a truncated event", data, 32'h8);
    if (!irq) begin
      $error("irq low with an enabled error");
      mismatches++;
    end
    axi_write(18'h02C, 32'h8, resp);
    axi_read(18'h02C, data, resp);
    expect_word("ERROR_STATUS after W1C", data, 0);
  endtask

  // one access of a region check; playback and spy answer inside the unit with no request
  task automatic check_route(route_t route, bit write);
    bit [31:0] data;
    bit [31:0] wdata;
    bit [ 1:0] resp;
    last_unit = UNIT_NONE;
    last_sel  = 0;
    if (write) begin
      wdata = 32'(test_rng.next());
      axi_write(route.addr, wdata, resp);
    end else begin
      axi_read(route.addr, data, resp);
    end
    if (route.unit == UNIT_PLAY) begin
      if (last_unit != UNIT_NONE || resp != play_idle_resp(route.addr, write, wdata)) begin
        $error("%s of %05h went to unit %0d with response %0d, expected no request and %0d",
               write ? "write" : "read", route.addr, last_unit, resp, play_idle_resp(
               route.addr, write, wdata));
        mismatches++;
      end
      if (route.addr[17:16] == 2'b10)
        model.hit(resp == 2'b00 ? "strip_play_okay" : "strip_play_refused");
    end else if (last_unit != route.unit || (resp == 2'b00) != (route.unit >= 0)) begin
      $error("%s of %05h went to unit %0d with response %0d, expected unit %0d",
             write ? "write" : "read", route.addr, last_unit, resp, route.unit);
      mismatches++;
    end
  endtask

  task automatic test_regions();
    route_t routes[] = '{
        '{18'h01000, `BCP_RB_RX},
        '{18'h012FC, `BCP_RB_RX},
        '{18'h012C0, `BCP_RB_RX},
        '{18'h01300, `BCP_RB_RX},
        '{18'h0157C, `BCP_RB_RX},
        '{18'h01580, `BCP_RB_RX},
        '{18'h015FC, `BCP_RB_RX},
        '{18'h01600, UNIT_NONE},
        '{18'h01FFC, UNIT_NONE},
        '{18'h02000, `BCP_RB_ALIGN},
        '{18'h02FFC, `BCP_RB_ALIGN},
        '{18'h03000, `BCP_RB_SIDE_ALIGN},
        '{18'h03FFC, `BCP_RB_SIDE_ALIGN},
        '{18'h04000, `BCP_RB_MAP},
        '{18'h05FFC, `BCP_RB_MAP},
        '{18'h06000, `BCP_RB_STRIP_MAP},
        '{18'h06FFC, `BCP_RB_STRIP_MAP},
        '{18'h07000, `BCP_RB_PILEUP},
        '{18'h07FFC, `BCP_RB_PILEUP},
        '{18'h08000, `BCP_RB_DEC},
        '{18'h09FFC, `BCP_RB_DEC},
        '{18'h0A000, `BCP_RB_PIPE},
        '{18'h0A0FC, `BCP_RB_PIPE},
        '{18'h0A100, `BCP_RB_DERAND},
        '{18'h0AFFC, `BCP_RB_DERAND},
        '{18'h0B000, UNIT_NONE},
        '{18'h0FFFC, UNIT_NONE},
        '{18'h10008, UNIT_PLAY},
        '{18'h1010C, UNIT_PLAY},
        '{18'h1A000, UNIT_PLAY},
        '{18'h1FFFC, UNIT_PLAY},
        '{18'h20000, UNIT_PLAY},
        '{18'h2FFFC, UNIT_PLAY},
        '{18'h30000, UNIT_PLAY},
        '{18'h34000, UNIT_PLAY},
        '{18'h3FFFC, UNIT_PLAY}
    };
    bit [31:0] data;
    bit [1:0] resp;

    regular_strobes();
    silent_per_mille = 0;
    unit_err_per_mille = 0;
    late_per_mille = 0;
    foreach (routes[i]) begin
      for (int write = 0; write < 2; write++) check_route(routes[i], write);
    end

    // unit errors, late answers and no answer at all
    silent_per_mille = 150;
    unit_err_per_mille = 200;
    late_per_mille = 200;
    repeat (300) begin
      bit [17:0] addr = 18'(test_rng.range(0, 65535) * 4);
      if (addr[17:16] != 2'b00) addr[17:16] = 2'b11;
      if (test_rng.chance(500)) axi_read(addr, data, resp);
      else axi_write(addr, 32'(test_rng.next()), resp);
    end
    require('{"timeout", "unit_error", "late_answer", "unmapped", "rx_link_refused",
            "strip_play_refused", "pileup"});
  endtask

  task automatic arm_commit(int distance, int done_delay);
    bit [1:0] resp;
    done_delay_min = done_delay;
    done_delay_max = done_delay;
    @(posedge clk iff m_xing_valid);
    #1;
    axi_write(18'h020, (int'(model.last_bunch) + distance) % 3564, resp);
    @(posedge clk iff m_xing_valid);
    axi_write(18'h024, 1, resp);
    expect_resp("ARM", resp, 2'b00);
  endtask

  task automatic test_shadow();
    bit [17:0] shadows[] = '{
        18'h02000,
        18'h02004,
        18'h04000,
        18'h04480,
        18'h048FC,
        18'h05000,
        18'h05034,
        18'h07000,
        18'h070E0,
        18'h08000,
        18'h08F04,
        18'h09000,
        18'h09FFC,
        18'h0A000,
        18'h0A00C
    };
    bit [17:0] plain[] = '{
        18'h02008,
        18'h02100,
        18'h04900,
        18'h05038,
        18'h05100,
        18'h0A010,
        18'h0A100,
        18'h012FC
    };
    bit [31:0] data;
    bit [1:0] resp;

    regular_strobes();
    silent_per_mille   = 0;
    unit_err_per_mille = 0;
    wait_cycles(30);
    arm_commit(6, 600);
    foreach (shadows[i]) begin
      last_unit = UNIT_NONE;
      axi_write(shadows[i], 32'(test_rng.next()), resp);
      expect_resp("shadow write while pending", resp, 2'b10);
      if (last_unit != UNIT_NONE) begin
        $error("shadow write to %05h forwarded while pending", shadows[i]);
        mismatches++;
      end
      axi_read(shadows[i], data, resp);
      expect_resp("shadow read while pending", resp, 2'b00);
    end
    foreach (plain[i]) begin
      axi_write(plain[i], 32'(test_rng.next()), resp);
      expect_resp("plain write while pending", resp, 2'b00);
    end
    axi_write(18'h020, 5, resp);
    expect_resp("COMMIT_TARGET while pending", resp, 2'b10);
    @(posedge clk iff !m_commit_pending);
    foreach (shadows[i]) begin
      axi_write(shadows[i], 32'(test_rng.next()), resp);
      expect_resp("shadow write after commit", resp, 2'b00);
    end
    require('{"shadow_refused", "commit_target", "commit_done"});
  endtask

  task automatic test_arm();
    int        beyond       [] = '{3564, 4095, 3600};
    bit [ 1:0] resp;
    bit [31:0] data;
    bit [31:0] count_before;

    quiet_inputs();
    axi_write(18'h020, 10, resp);
    axi_write(18'h024, 1, resp);
    expect_resp("ARM before the phase is set", resp, 2'b10);
    axi_write(18'h024, 2, resp);
    expect_resp("CANCEL with nothing pending", resp, 2'b00);
    axi_write(18'h024, 3, resp);
    expect_resp("ARM and CANCEL together", resp, 2'b10);
    regular_strobes();
    wait_cycles(40);
    foreach (beyond[i]) begin
      axi_write(18'h020, beyond[i], resp);
      axi_write(18'h024, 1, resp);
      expect_resp("ARM beyond 3563", resp, 2'b10);
    end
    for (int distance = 0; distance < 4; distance++) begin
      for (int attempt = 0; attempt < 3; attempt++) begin
        @(posedge clk iff m_xing_valid);
        #1;
        axi_write(18'h020, (int'(model.last_bunch) + distance) % 3564, resp);
        @(posedge clk iff m_xing_valid);
        axi_write(18'h024, 1, resp);
        if (resp == 2'b00) begin
          axi_write(18'h024, 1, resp);
          expect_resp("ARM while pending", resp, 2'b10);
          axi_write(18'h024, 2, resp);
        end
      end
    end
    // the target record, cancel after it and completion
    @(posedge clk iff !m_commit_pending);
    axi_read(18'h028, count_before, resp);
    arm_commit(8, 120);
    @(posedge clk iff (m_xing_valid && m_xing_commit));
    axi_write(18'h024, 2, resp);
    expect_resp("CANCEL after the target crossing", resp, 2'b10);
    axi_read(18'h028, data, resp);
    expect_word("COMMIT_STATUS while completing", data & 32'h3, 32'h2);
    @(posedge clk iff !m_commit_pending);
    wait_cycles(2);
    axi_read(18'h028, data, resp);
    expect_word("COMMIT_STATUS after completion", data, {16'd0, count_before[15:8] + 8'd1, 8'd0});
    // CANCEL swept across the closing and record cycles of the target crossing
    done_delay_min = 30;
    done_delay_max = 40;
    for (int delay = 0; delay < 16; delay++) begin
      int target;
      @(posedge clk iff m_xing_valid);
      target = (int'(m_xing_bunch) + 4) % 3564;
      axi_write(18'h020, target, resp);
      axi_write(18'h024, 1, resp);
      @(posedge clk iff (m_xing_valid && m_xing_bunch == (target + 3563) % 3564));
      wait_cycles(delay % 12);
      axi_write(18'h024, 2, resp);
      if (m_commit_pending) @(posedge clk iff !m_commit_pending);
    end
    require('{"cancel_at_close", "cancel_in_record_cycle"});
    require('{"arm_refused_phase", "arm_refused_range", "arm_refused_near", "arm_refused_pending",
            "arm", "cancel", "cancel_idle", "cancel_refused", "commit_both_refused",
            "commit_target", "commit_done"});
  endtask

  // the bunch counter runs through 3563 to 0 once
  task automatic test_wrap();
    bit [1:0] resp;

    regular_strobes();
    bcr_per_mille  = 0;
    done_delay_min = 50;
    done_delay_max = 90;
    @(posedge clk iff (m_xing_valid && m_xing_bunch == 3560));
    axi_write(18'h020, 0, resp);
    @(posedge clk iff m_xing_valid);
    axi_write(18'h024, 1, resp);
    expect_resp("ARM of bunch 0 at 3561", resp, 2'b00);
    axi_write(18'h024, 2, resp);
    expect_resp("CANCEL of bunch 0", resp, 2'b00);
    @(posedge clk iff (m_xing_valid && m_xing_bunch == 3563));
    axi_write(18'h024, 1, resp);
    expect_resp("ARM of bunch 0 at 3563", resp, 2'b10);
    axi_write(18'h020, 5, resp);
    axi_write(18'h024, 1, resp);
    expect_resp("ARM of bunch 5 after the wrap", resp, 2'b00);
    @(posedge clk iff (m_xing_valid && m_xing_commit));
    if (m_xing_bunch != 5) begin
      $error("target record at bunch %0d, expected 5", m_xing_bunch);
      mismatches++;
    end
    @(posedge clk iff !m_commit_pending);
    require('{"arm_refused_near_wrap", "arm_wrap", "bunch_wrap", "commit_target", "commit_done"});
  endtask

  task automatic test_strobes();
    bit [1:0] resp;

    regular_strobes();
    axi_write(18'h030, 32'hFFFFFFFF, resp);
    accept_per_mille = 500;
    bcr_per_mille = 200;
    ecr_per_mille = 200;
    wait_cycles(25);
    for (int phase = 1; phase < 10; phase++) begin
      repeat (3) begin
        wait_phase(phase);
        strobe_plan[cycle+1] = 3'(test_rng.next());
        wait_cycles(12);
        observe();
        axi_write(18'h02C, 32'hFFFFFFFF, resp);
      end
    end
    // one strobe late at 4 or 5 or early at 6 or 7 in place of the phase-0 strobe
    for (int phase = 4; phase < 8; phase++) begin
      repeat (3) begin
        wait_phase(1);
        strobe_skip[cycle+10] = 1;
        strobe_plan[cycle+((phase<6)?10+phase : phase)] = 3'(test_rng.next());
        wait_cycles(25);
        observe();
      end
    end
    repeat (4) begin
      wait_phase(1);
      strobe_skip[cycle+10] = 1;
      wait_cycles(15);
      observe();
    end
    // random strays
    stray_per_mille = 60;
    strobe_ok_per_mille = 850;
    repeat (40) begin
      wait_cycles(75);
      observe();
    end
    require('{"strobe_phase1", "strobe_phase2", "strobe_phase3", "strobe_phase4", "strobe_phase5",
            "strobe_phase6", "strobe_phase7", "strobe_phase8", "strobe_phase9", "missing_strobe",
            "two_strobes", "accept_bcr", "accept_ecr"});
  endtask

  task automatic test_resync();
    bit [1:0] resp;

    regular_strobes();
    bcr_per_mille = 300;
    ecr_per_mille = 300;
    axi_write(18'h030, 32'h1, resp);
    accept_per_mille = 300;
    wait_cycles(25);
    for (int phase = 0; phase < 10; phase++) begin
      repeat (2) begin
        axi_write(18'h008, 32'h1, resp);
        expect_resp("CONTROL resync", resp, 2'b00);
        strobe_auto = 0;
        wait_phase(phase);
        strobe_plan[cycle+1] = 3'(test_rng.next());
        strobe_offset = int'((cycle + 1) % 10);
        strobe_auto = 1;
        wait_cycles(30);
        observe();
      end
    end
    // the bits of a crossing ended by the resync are dropped with it
    repeat (12) begin
      wait_phase(0);
      strobe_plan[cycle+1] = 3'b111;
      strobe_auto = 0;
      axi_write(18'h008, 32'h1, resp);
      strobe_plan[cycle+2] = 3'(test_rng.next());
      strobe_offset = int'((cycle + 2) % 10);
      strobe_auto = 1;
      wait_cycles(30);
      observe();
    end
    // a resync with strobes still arriving at the old phase
    axi_write(18'h008, 32'h1, resp);
    wait_cycles(100);
    require('{"resync_phase0", "resync_phase1", "resync_phase5", "resync_phase6", "resync_phase9",
            "resync_ended_crossing", "resync_dropped_bits"});
  endtask

  // restart with the strobe in phase 6, whose crossing then has no record
  task automatic resync_in_phase6(bit [2:0] bits);
    bit [1:0] resp;
    wait_phase(1);
    strobe_auto = 0;
    axi_write(18'h008, 32'h1, resp);
    expect_resp("CONTROL resync", resp, 2'b00);
    wait_phase(6);
    strobe_plan[cycle+1] = bits;
    strobe_offset = int'((cycle + 1) % 10);
    strobe_auto = 1;
  endtask

  task automatic test_resync_phase6();
    bit [1:0] resp;
    int target;

    regular_strobes();
    axi_write(18'h030, 32'h1, resp);
    accept_per_mille = 500;
    ecr_per_mille = 200;
    wait_cycles(25);
    repeat (12) begin
      resync_in_phase6(3'(test_rng.range(0, 3)));
      wait_cycles(30);
      observe();
    end

    // a restart in phase 6 of every crossing leaves no record at all
    repeat (6) begin
      resync_in_phase6(3'(test_rng.range(0, 3)));
      wait_cycles(2);
    end
    wait_cycles(30);
    observe();

    // the target crossing of an armed commit is dropped and the new crossing takes its bunch.
    // The resync is written a crossing early with the strobes held, because the bus answer can
    // take longer than the five cycles between phase 1 and phase 6.
    arm_commit(5, 20);
    target = model.target;
    while (model.last_bunch != (target + 3562) % 3564) @(posedge clk);
    wait_phase(1);
    strobe_auto = 0;
    axi_write(18'h008, 32'h1, resp);
    expect_resp("CONTROL resync", resp, 2'b00);
    while (model.last_bunch != (target + 3563) % 3564) @(posedge clk);
    wait_phase(6);
    strobe_plan[cycle+1] = 3'b000;
    strobe_offset = int'((cycle + 1) % 10);
    strobe_auto = 1;
    @(posedge clk iff (m_xing_valid && m_xing_commit));
    if (m_xing_bunch != target) begin
      $error("target record at bunch %0d, expected %0d", m_xing_bunch, target);
      mismatches++;
    end
    wait_cycles(60);
    observe();

    // a bcr in the dropped crossing is counted at its close, as for any moved count
    strobe_auto = 0;
    wait_phase(0);
    strobe_plan[cycle+1] = 3'b100;
    resync_in_phase6(3'b000);
    wait_cycles(30);
    observe();
    require('{"resync_phase6", "resync_dropped_record", "resync_dropped_accept",
            "resync_dropped_target", "resync_dropped_bits"});
  endtask

  task automatic test_same_cycle();
    bit [31:0] data;
    bit [31:0] value;
    bit [ 1:0] resp;

    regular_strobes();
    silent_per_mille   = 0;
    unit_err_per_mille = 0;
    for (int i = 0; i < 20; i++) begin
      value = 32'(test_rng.next());
      axi_write_read(18'h03C, value, 18'h03C, data);
      expect_word("SCRATCH read with its write", data, value);
      value = 32'(test_rng.next());
      axi_write_read(18'h02100 + 18'(i * 4), value, 18'h02100 + 18'(i * 4), data);
      expect_word("aligner read with its write", data, value);
      axi_write_read(18'h030, value, 18'h000, data);
      expect_word("ID read with a write", data, 32'h42435031);
    end
  endtask

  // write and read presented together in the first cycle after reset
  task automatic test_reset_same_cycle();
    bit [31:0] data;
    bit [31:0] value;

    regular_strobes();
    silent_per_mille   = 0;
    unit_err_per_mille = 0;
    for (int i = 0; i < 8; i++) begin
      wait_cycles(test_rng.range(5, 20));
      apply_reset(test_rng.range(1, 4));
      value = 32'(test_rng.next());
      axi_write_read(18'h03C, value, 18'h03C, data);
      expect_word("SCRATCH read with its write right after reset", data, value);
    end
  endtask

  // reset while a transfer is at each of its stages
  task automatic test_reset_mid();
    bit [31:0] data;
    bit [ 1:0] resp;

    regular_strobes();
    silent_per_mille = 0;
    unit_err_per_mille = 0;
    late_per_mille = 1000;
    for (int stage = 0; stage < 4; stage++) begin
      for (int write = 0; write < 2; write++) begin
        wait_cycles(test_rng.range(20, 40));
        if (write) begin
          s_axil_awaddr  <= 18'h02100;
          s_axil_wdata   <= 32'(test_rng.next());
          s_axil_awvalid <= (stage != 3);
          s_axil_wvalid  <= 1;
        end else begin
          s_axil_araddr  <= (stage == 2) ? 18'h0A104 : 18'h0003C;
          s_axil_arvalid <= 1;
        end
        s_axil_bready <= 0;
        s_axil_rready <= 0;
        case (stage)
          0: wait_cycles(1);
          1: @(posedge clk iff (s_axil_bvalid || s_axil_rvalid));
          2: @(posedge clk iff (m_reg_write || m_reg_read));
          default: wait_cycles(2);
        endcase
        if (stage == 2) model.hit("reset_while_unit_answers");
        rst_n <= 0;
        @(posedge clk);
        bus_idle();
        wait_cycles(test_rng.range(1, 4));
        // a transfer in the first cycle after reset
        rst_n <= 1;
        if (write) begin
          s_axil_awaddr  <= 18'h0003C;
          s_axil_wdata   <= 32'h600D0000 + stage;
          s_axil_awvalid <= 1;
          s_axil_wvalid  <= 1;
          s_axil_bready  <= 1;
          @(posedge clk iff (s_axil_awvalid && s_axil_awready));
          s_axil_awvalid <= 0;
          s_axil_wvalid  <= 0;
          @(posedge clk iff s_axil_bvalid);
          expect_resp("write right after reset", s_axil_bresp, 2'b00);
          s_axil_bready <= 0;
          axi_read(18'h0003C, data, resp);
          expect_word("SCRATCH written right after reset", data, 32'h600D0000 + stage);
        end else begin
          s_axil_araddr  <= 18'h00000;
          s_axil_arvalid <= 1;
          s_axil_rready  <= 1;
          @(posedge clk iff (s_axil_arvalid && s_axil_arready));
          s_axil_arvalid <= 0;
          @(posedge clk iff s_axil_rvalid);
          expect_word("ID read right after reset", s_axil_rdata, 32'h42435031);
          s_axil_rready <= 0;
        end
      end
    end
    late_per_mille = 0;
    require('{"reset_while_unit_answers"});
  endtask

  // clears in the same cycle as a new count or error
  task automatic test_clear_race();
    bit [ 1:0] resp;
    bit [31:0] data;

    regular_strobes();
    axi_write(18'h030, 32'h0FFF001E, resp);
    for (int offset = 1; offset < 7; offset++) begin
      repeat (4) begin
        wait_cycles(test_rng.range(3, 9));
        strobe_plan[cycle+offset+1] = 0;
        axi_write(18'h018, 0, resp);
        error_plan[cycle+offset+1] = 46'(26'(test_rng.next()) | 26'h1);
        axi_write(18'h02C, 32'hFFFFFFFF, resp);
        axi_read(18'h018, data, resp);
        axi_read(18'h02C, data, resp);
      end
    end
    require('{"clear_and_count", "clear_and_set"});
  endtask

  // the timing-error count stops at 0xFFFF
  task automatic test_saturate();
    bit [31:0] data;
    bit [ 1:0] resp;

    regular_strobes();
    stray_per_mille = 1000;
    wait_cycles(75000);
    axi_read(18'h018, data, resp);
    expect_word("TIMING_ERRORS after 75000 cycles of strobes", data, 32'h0000FFFF);
    stray_per_mille = 0;
    axi_write(18'h018, 0, resp);
    axi_read(18'h018, data, resp);
    if (data > 2) begin
      $error("TIMING_ERRORS %0d after clear", data);
      mismatches++;
    end
  endtask

  // set the release latency through a commit, as the aligner would apply it
  task automatic commit_latency(int latency);
    bit [1:0] resp;
    axi_write(18'h02000, latency, resp);
    expect_resp("LATENCY write", resp, 2'b00);
    arm_commit(5, align_active + 37);
    @(posedge clk iff !m_commit_pending);
    wait_cycles(3);
  endtask

  // plant a bcr on the strobe of the next crossing and check the resync cycle directly
  task automatic bcr_next_crossing(int latency);
    longint record_cycle;
    int     delay = (latency - 22 > 6) ? latency - 22 : 6;
    wait_phase(0);
    strobe_plan[cycle+1] = 3'b100;
    @(posedge clk iff m_xing_valid);
    record_cycle = cycle;
    // record in P0 + 6, resync pulse in P0 + D + 1
    while (cycle < record_cycle + delay - 5) begin
      @(posedge clk);
      if (m_link_resync != 0 && cycle != record_cycle + delay - 5) begin
        $error("cycle %0d: link resync %0d cycles after the record, expected %0d", cycle,
               cycle - record_cycle, delay - 5);
        mismatches++;
      end
    end
    if (m_link_resync != 24'h3FFFFF) begin
      $error("cycle %0d: no link resync %0d cycles after the record of a moved bcr", cycle,
             delay - 5);
      mismatches++;
    end
  endtask

  task automatic test_bcr_move();
    int       latencies[] = '{40, 8, 28, 29, 57, 255};
    bit [1:0] resp;

    regular_strobes();
    release_drive = 1;
    accept_per_mille = 100;
    axi_write(18'h030, 32'h1, resp);
    wait_cycles(40);
    foreach (latencies[i]) begin
      if (latencies[i] != 40) commit_latency(latencies[i]);
      // early in the orbit, twice in a row, then at the count it had
      repeat (2) begin
        wait_cycles(30 + test_rng.range(0, 40));
        bcr_next_crossing(latencies[i]);
        wait_cycles(latencies[i] + 20);
        observe();
      end
      // a stray strobe with bcr in the closing cycle counts twice
      wait_phase(5);
      strobe_plan[cycle+1] = 3'b100;
      wait_cycles(latencies[i] + 30);
      observe();
      axi_write(18'h02C, 32'hFFFFFFFF, resp);
    end
    // a second moved bcr while the first resync waits, and one in its firing cycle
    wait_phase(0);
    strobe_plan[cycle+1]  = 3'b100;
    strobe_plan[cycle+61] = 3'b100;
    wait_cycles(300);
    commit_latency(57);
    wait_phase(0);
    strobe_plan[cycle+1]  = 3'b100;
    strobe_plan[cycle+31] = 3'b100;
    wait_cycles(120);
    observe();
    // a bcr with the first strobe after reset and with a restarting strobe
    repeat (2) begin
      strobe_auto = 0;
      apply_reset(3);
      strobe_plan[cycle+3] = 3'b100;
      strobe_offset = int'((cycle + 3) % 10);
      strobe_auto = 1;
      wait_cycles(100);
      observe();
      axi_write(18'h008, 32'h1, resp);
      strobe_auto = 0;
      wait_phase(test_rng.range(0, 9));
      strobe_plan[cycle+1] = 3'b100;
      strobe_offset = int'((cycle + 1) % 10);
      strobe_auto = 1;
      wait_cycles(80);
      observe();
    end
    // late in the orbit and at its end
    @(posedge clk iff (m_xing_valid && m_xing_bunch == 3555));
    bcr_next_crossing(40);
    wait_cycles(60);
    observe();
    @(posedge clk iff (m_xing_valid && m_xing_bunch == 3563));
    wait_phase(0);
    strobe_plan[cycle+1] = 3'b100;
    wait_cycles(80);
    observe();
    require('{"bcr_move", "bcr_move_after_restart", "bcr_first_crossing", "bcr_orbit_end",
            "bcr_move_with_stray", "bcr_move_replaces", "bcr_move_at_resync",
            "bcr_move_early_orbit", "bcr_move_late_orbit", "bcr_move_short_latency",
            "bcr_move_long_latency", "bcr_recovery_resync", "latency_written", "commit_done"});
  endtask

  // a bcr in crossing n = x + k, x being the token crossing of a commit from one latency to
  // another, checked against the latency with which the stand-in aligner released crossing
  // n - 2: the links resync as by a handshake in P0(n) + max(6, L - 22), or, when n - 2 was
  // skipped, in P0(n) + max(6, L' - 22, R(x) + 2 - P0(n))
  function automatic bit settled(int seq);
    return release_cycle.exists(seq) || skip_cycle.exists(seq);
  endfunction

  task automatic bcr_after_token(int from, int to, int k);
    bit     [1:0] resp;
    int           base;
    longint       p0;
    longint       resync = -1;
    int           seq_n;
    int           seq_old;
    int           expected;
    int           guard;
    string        direction;

    if (align_active != from) commit_latency(from);
    axi_write(18'h02000, to, resp);
    expect_resp("LATENCY write", resp, 2'b00);
    done_delay_min = from + 10 * k + 60;
    done_delay_max = done_delay_min;
    @(posedge clk iff m_xing_valid);
    base = int'(m_xing_bunch);
    if (base > 3500) $fatal(1, "bcr case too close to the orbit end");
    // the token crossing is base + 6, or the bcr crossing itself when it takes bunch 0
    axi_write(18'h020, (k == 0) ? 0 : base + 6, resp);
    axi_write(18'h024, 1, resp);
    expect_resp("ARM", resp, 2'b00);
    @(posedge clk iff (m_xing_valid && m_xing_bunch == base + 5));
    p0 = cycle + 4 + 10 * k;
    strobe_plan[p0] = 3'b100;

    // the handshake cycle is the one before the resync pulse
    guard = 0;
    while (resync < 0) begin
      @(posedge clk);
      if (cycle == p0 + 6) seq_n = int'(m_xing_seq);
      if (cycle > p0 + 6 && m_link_resync == 24'h3FFFFF) resync = cycle - 1;
      if (++guard > 10 * k + 400) $fatal(1, "no link resync after a bcr");
    end
    seq_old = (seq_n + 1022) % 1024;
    guard   = 0;
    // wait for the release or skip of crossing n - 2
    forever begin
      if (settled(seq_old)) break;
      @(posedge clk);
      if (++guard > 400) $fatal(1, "crossing n - 2 neither released nor skipped");
    end
    if (release_cycle.exists(seq_old)) begin
      expected = (release_latency[seq_old] - 22 > 6) ? release_latency[seq_old] - 22 : 6;
      if (release_latency[seq_old] != from) model.hit("bcr_n2_new_latency");
    end else begin
      expected = 6;
      if (to - 22 > expected) expected = to - 22;
      if (token_release + 2 - p0 > expected) expected = int'(token_release + 2 - p0);
      model.hit("bcr_n2_skipped");
      if (token_release + 2 - p0 > 6 && token_release + 2 - p0 > to - 22)
        model.hit("bcr_n2_skipped_late_change");
    end
    if (token_release >= p0 + 5) model.hit("bcr_token_release_after_p4");
    direction = "lowered";
    if (to > from) direction = "raised";
    model.hit($sformatf("bcr_token_n%0d_%s", (k > 3) ? 3 : k, direction));
    if (resync - p0 != expected) begin
      $error(
          "latency %0d to %0d, bcr %0d crossings after the token: resync in P0 + %0d, expected P0 + %0d",
          from, to, k, resync - p0, expected);
      mismatches++;
    end
    @(posedge clk iff !m_commit_pending);
    wait_cycles(30);
    observe();
  endtask

  task automatic test_bcr_commit();
    regular_strobes();
    release_drive = 1;
    accept_per_mille = 100;
    wait_cycles(40);
    // the last cycle of the old latency and the first of the new one, up and down
    bcr_after_token(44, 100, 4);
    bcr_after_token(43, 100, 4);
    bcr_after_token(44, 30, 4);
    bcr_after_token(43, 30, 4);
    // inside the window up to completion
    bcr_after_token(60, 150, 9);
    bcr_after_token(120, 8, 13);
    bcr_after_token(8, 255, 4);
    require('{"bcr_move", "bcr_move_latency_new_in_p4", "bcr_move_latency_new_in_p5",
            "bcr_move_commit_pending", "bcr_recovery_resync", "commit_done"});
  endtask

  // token crossing n - 2, n - 1 and n and earlier, raised and lowered, with crossing n - 2
  // released before P0(n) + 5, after it and skipped
  task automatic test_bcr_latency();
    regular_strobes();
    release_drive = 1;
    accept_per_mille = 100;
    wait_cycles(40);
    // token n: crossing n - 2 always at the old latency
    bcr_after_token(40, 100, 0);
    bcr_after_token(100, 8, 0);
    bcr_after_token(8, 255, 0);
    // token n - 1
    bcr_after_token(10, 80, 1);
    bcr_after_token(80, 30, 1);
    // token n - 2, released in P0(n) + 0, + 4 and + 5
    bcr_after_token(20, 60, 2);
    bcr_after_token(24, 100, 2);
    bcr_after_token(25, 100, 2);
    bcr_after_token(60, 20, 2);
    // token n - 3 and earlier, released in P0(n) + 4 and + 5 and long before
    bcr_after_token(34, 64, 3);
    bcr_after_token(35, 100, 3);
    bcr_after_token(44, 64, 4);
    bcr_after_token(8, 255, 3);
    bcr_after_token(60, 52, 4);
    // crossing n - 2 skipped, the change active before P0(n) + 5 and after it
    bcr_after_token(30, 8, 3);
    bcr_after_token(40, 8, 5);
    bcr_after_token(60, 30, 4);
    bcr_after_token(100, 60, 5);
    bcr_after_token(255, 8, 20);
    require('{"bcr_token_n0_raised", "bcr_token_n0_lowered", "bcr_token_n1_raised",
            "bcr_token_n1_lowered", "bcr_token_n2_raised", "bcr_token_n2_lowered",
            "bcr_token_n3_raised", "bcr_token_n3_lowered", "bcr_n2_new_latency", "bcr_n2_skipped",
            "bcr_n2_skipped_late_change", "bcr_token_release_after_p4", "bcr_move_released",
            "bcr_move_released_latency_new", "bcr_recovery_resync"});
  endtask

  // ARM against the derandomizer's margin check, held and toggling around the handshake
  task automatic test_arm_margin();
    bit [1:0] resp;

    regular_strobes();
    wait_cycles(40);
    for (int attempt = 0; attempt < 4; attempt++) begin
      s_readout_margin_short <= attempt[0];
      @(posedge clk iff m_xing_valid);
      #1;
      axi_write(18'h020, (int'(model.last_bunch) + 6) % 3564, resp);
      axi_write(18'h024, 1, resp);
      expect_resp("ARM against the margin", resp, attempt[0] ? 2'b10 : 2'b00);
      if (resp == 2'b00) axi_write(18'h024, 2, resp);
    end
    margin_per_mille = 400;
    repeat (60) begin
      @(posedge clk iff m_xing_valid);
      #1;
      axi_write(18'h020, (int'(model.last_bunch) + test_rng.range(3, 8)) % 3564, resp);
      axi_write(18'h024, 1, resp);
      wait_cycles(test_rng.range(0, 30));
      if (test_rng.chance(500)) axi_write(18'h024, 2, resp);
      else if (m_commit_pending) @(posedge clk iff !m_commit_pending);
    end
    margin_per_mille = 0;
    require('{"arm_refused_margin", "arm", "cancel", "commit_target", "commit_done"});
  endtask

  // receiver and lane errors of the side inputs in STRIP_ERROR_STATUS 11:10 and ERROR_STATUS
  task automatic test_side_errors();
    bit [31:0] data;
    bit [ 1:0] resp;
    bit [ 1:0] enables[] = '{2'b00, 2'b01, 2'b10, 2'b11, 2'b00};

    regular_strobes();
    silent_per_mille   = 0;
    unit_err_per_mille = 0;
    late_per_mille     = 0;
    wait_cycles(30);
    foreach (enables[i]) begin
      s_side_keep <= enables[i];
      wait_cycles(3);
      for (int input_k = 0; input_k < 2; input_k++) begin
        for (int kind = 0; kind < 2; kind++) begin
          side_error_plan[cycle+2] = 4'h1 << (2 * kind + input_k);
          wait_cycles(4);
          axi_read(18'h040, data, resp);
          axi_read(18'h02C, data, resp);
          if (data[2:1] != (enables[i][input_k] ? (kind ? 2'b10 : 2'b01) : 2'b00)) begin
            $error("ERROR_STATUS %08h after a %s error of side input %0d with SIDE_ENABLE %0d",
                   data, kind ? "lane" : "receiver", input_k, enables[i]);
            mismatches++;
          end
          axi_write(18'h040, 32'hFFF, resp);
          axi_write(18'h02C, 32'hFFFFFFFF, resp);
        end
        // the interrupt from bit 10 or 11 alone
        axi_write(18'h030, 0, resp);
        axi_write(18'h044, 32'h400 << input_k, resp);
        side_error_plan[cycle+2] = 4'h1 << input_k;
        wait_cycles(4);
        if (irq !== enables[i][input_k]) begin
          $error("irq %0b after a receiver error of side input %0d with SIDE_ENABLE %0d", irq,
                 input_k, enables[i]);
          mismatches++;
        end
        axi_write(18'h044, 32'h3FF, resp);
        wait_cycles(2);
        axi_write(18'h040, 32'hFFF, resp);
        axi_write(18'h02C, 32'hFFFFFFFF, resp);
      end
      // W1C in the cycle of new errors, and random errors on everything
      axi_write(18'h044, 32'hFFFFFFFF, resp);
      side_error_per_mille = 60;
      error_per_mille = 20;
      repeat (40) begin
        wait_cycles(test_rng.range(1, 9));
        axi_write(18'h040, 32'(test_rng.next()), resp);
        axi_read(18'h040, data, resp);
        axi_read(18'h02C, data, resp);
      end
      side_error_per_mille = 0;
      error_per_mille = 0;
      wait_cycles(5);
      axi_write(18'h040, 32'hFFF, resp);
      axi_write(18'h02C, 32'hFFFFFFFF, resp);
      axi_write(18'h044, 0, resp);
    end
    require('{"side_error_enabled", "side_error_disabled", "side_clear_and_set"});
  endtask

  // side errors around the side release that opens or closes the lanes at SIDE_DELAY 511, long
  // after the active SIDE_ENABLE has changed; errors are {lane B, lane A, rx B, rx A}
  task automatic window_error(int offset, bit [3:0] errors);
    while (cycle < side_token_release + offset - 3) wait_cycles(1);
    if (cycle > side_token_release + offset - 2)
      $fatal(1, "error planned for R + %0d in cycle %0d, too late", offset, cycle);
    side_error_plan[side_token_release+offset] = errors;
  endtask

  task automatic window_check(int offset, bit [3:0] errors);
    bit [31:0] data;
    bit [ 1:0] resp;
    window_error(offset, errors);
    wait_cycles(3);
    axi_read(18'h040, data, resp);
    axi_read(18'h02C, data, resp);
    axi_write(18'h040, 32'hFFF, resp);
    axi_write(18'h02C, 32'hFFFFFFFF, resp);
  endtask

  task automatic side_window_commit(bit [17:0] addr, bit [31:0] value);
    bit [1:0] resp;
    longint previous;
    int guard = 0;
    while (m_commit_pending) wait_cycles(1);
    axi_write(addr, value, resp);
    expect_resp("side table write", resp, 2'b00);
    previous = side_token_release;
    arm_commit(4, 60);
    while (side_token_release == previous) begin
      wait_cycles(1);
      if (++guard > 500) $fatal(1, "token crossing never released");
    end
  endtask

  task automatic test_side_error_window();
    regular_strobes();
    silent_per_mille   = 0;
    unit_err_per_mille = 0;
    late_per_mille     = 0;
    side_auto          = 1;
    side_done_extra    = 520;
    wait_cycles(30);
    side_window_commit(18'h03004, 511);
    for (int round = 0; round < 4; round++) begin
      bit enable = !round[0];
      side_window_commit(18'h03000, enable ? 32'd3 : 32'd0);
      // S = R + 550; the lanes change in S + 1, the receiver's output of port cycle S - 1
      window_check(2, 4'b0001);
      window_check(60, 4'b0001);
      window_check(200, 4'b0010);
      if (!enable) window_check(300, round[1] ? 4'b1000 : 4'b0100);
      window_check(491, 4'b0001);
      window_error(550, 4'b0001);
      window_check(551, 4'b0010);
      window_check(600, enable ? 4'b0111 : 4'b1011);
    end
    side_auto       = 0;
    side_done_extra = 0;
    require('{"side_error_enabled", "side_error_disabled", "side_error_lane_apart"});
  endtask

  // a commit that changes SIDE_DELAY completes on side_commit_done, any other on commit_done
  task automatic test_side_commit();
    bit [31:0] data;
    bit [1:0] resp;
    int extras[] = '{0, 40, 400, -20, 5, 1};

    regular_strobes();
    silent_per_mille   = 0;
    unit_err_per_mille = 0;
    late_per_mille     = 0;
    wait_cycles(30);
    for (int round = 0; round < 24; round++) begin
      side_done_extra = extras[round%6];
      s_side_delay_change <= round[0] ^ round[2];
      arm_commit(test_rng.range(3, 6), test_rng.range(40, 90));
      // the level may change after the ARM without effect
      wait_cycles(test_rng.range(1, 30));
      s_side_delay_change <= test_rng.chance(500);
      while (m_commit_pending) begin
        wait_cycles(test_rng.range(1, 12));
        axi_read(18'h028, data, resp);
        // side shadow writes are refused until the commit completes
        axi_write(test_rng.chance(500) ? 18'h03004 : 18'h0A01C, 32'(test_rng.range(0, 5)), resp);
      end
      axi_write(18'h03004, 32'(test_rng.range(0, 511)), resp);
      axi_read(18'h028, data, resp);
    end
    side_done_extra = 0;
    s_side_delay_change <= 0;
    require('{"arm_side_delay_change", "commit_done_side", "commit_done",
            "commit_done_ignored_for_side", "side_done_ignored", "shadow_refused"});
  endtask

  // ARM refused while the shadow SIDE_SLICES is above the shadow RESULT_SLICES
  task automatic test_side_too_many();
    bit [1:0] resp;

    regular_strobes();
    wait_cycles(40);
    for (int attempt = 0; attempt < 6; attempt++) begin
      s_readout_side_too_many <= attempt[0];
      s_readout_margin_short  <= attempt[2];
      @(posedge clk iff m_xing_valid);
      #1;
      axi_write(18'h020, (int'(model.last_bunch) + 6) % 3564, resp);
      axi_write(18'h024, 1, resp);
      expect_resp("ARM against the side slices", resp, (attempt[0] || attempt[2]) ? 2'b10 : 2'b00);
      if (resp == 2'b00) axi_write(18'h024, 2, resp);
    end
    s_readout_margin_short <= 0;
    side_many_per_mille = 300;
    repeat (60) begin
      @(posedge clk iff m_xing_valid);
      #1;
      axi_write(18'h020, (int'(model.last_bunch) + test_rng.range(3, 8)) % 3564, resp);
      axi_write(18'h024, 1, resp);
      wait_cycles(test_rng.range(0, 30));
      if (test_rng.chance(500)) axi_write(18'h024, 2, resp);
      else if (m_commit_pending) @(posedge clk iff !m_commit_pending);
    end
    side_many_per_mille = 0;
    s_readout_side_too_many <= 0;
    require('{"arm_refused_side_slices", "arm_refused_margin", "arm", "cancel", "commit_done"});
  endtask

  // the recovery pulse of every moved bcr, commanded or not, checked by the pulse monitor
  task automatic test_bcr_recover();
    test_bcr_move();
    if (bcr_pulses == 0) begin
      $error("no bcr recovery pulse seen");
      mismatches++;
    end
    require('{"bcr_move", "bcr_move_after_restart", "bcr_first_crossing"});
  endtask

  // STRIP_ENABLE through the stand-in aligner: written, committed, active from R + 1 of the token
  task automatic commit_strip_enable(bit [9:0] value);
    bit [1:0] resp;
    int       guard = 0;
    axi_write(18'h02010, 32'(value), resp);
    expect_resp("STRIP_ENABLE write", resp, 2'b00);
    arm_commit(5, 60);
    while (s_strip_enable !== value) begin
      @(posedge clk);
      guard++;
      if (guard > 2000) $fatal(1, "STRIP_ENABLE %03h never became active", value);
    end
    @(posedge clk iff !m_commit_pending);
  endtask

  // one receiver or aligner error of a strip link, with the status words it must leave
  task automatic strip_error_once(int link, bit aligner, bit enabled);
    bit [31:0] data;
    bit [1:0] resp;
    string what = $sformatf("%s error of strip link %0d", aligner ? "aligner" : "receiver", link);
    error_plan[cycle+2] = 46'h1 << ((aligner ? 36 : 26) + link);
    wait_cycles(4);
    axi_read(18'h040, data, resp);
    expect_word({"STRIP_ERROR_STATUS after ", what}, data, enabled ? 32'h1 << link : 32'h0);
    axi_read(18'h02C, data, resp);
    expect_word({"ERROR_STATUS after ", what}, data, enabled ? (aligner ? 32'h4 : 32'h2) : 32'h0);
    axi_write(18'h040, 32'h3FF, resp);
    axi_write(18'h02C, 32'hFFFFFFFF, resp);
  endtask

  task automatic test_strip_errors();
    bit [31:0] data;
    bit [ 1:0] resp;
    bit [ 9:0] enables[] = '{10'h155, 10'h3FF, 10'h000};

    regular_strobes();
    silent_per_mille   = 0;
    unit_err_per_mille = 0;
    late_per_mille     = 0;
    wait_cycles(30);

    // every strip link is disabled after reset
    for (int link = 0; link < 10; link++) begin
      strip_error_once(link, 0, 0);
      strip_error_once(link, 1, 0);
    end

    foreach (enables[i]) begin
      commit_strip_enable(enables[i]);
      for (int link = 0; link < 10; link++) begin
        strip_error_once(link, 0, enables[i][link]);
        strip_error_once(link, 1, enables[i][link]);
      end

      // the interrupt from the strip status alone, and a mask that leaves it low
      axi_write(18'h030, 0, resp);
      for (int link = 0; link < 10; link++) begin
        axi_write(18'h044, 32'h1 << link, resp);
        error_plan[cycle+2] = 46'h1 << (26 + link);
        wait_cycles(4);
        if (irq !== enables[i][link]) begin
          $error("irq %0b after a receiver error of strip link %0d with STRIP_ENABLE %03h", irq,
                 link, enables[i]);
          mismatches++;
        end
        axi_write(18'h044, 32'h1 << ((link + 1) % 10), resp);
        wait_cycles(2);
        if (irq !== 1'b0) begin
          $error("irq high with strip link %0d masked", link);
          mismatches++;
        end
        axi_write(18'h040, 32'h3FF, resp);
        axi_write(18'h02C, 32'hFFFFFFFF, resp);
      end

      // W1C in the cycle of a new error
      axi_write(18'h044, 32'hFFFFFFFF, resp);
      for (int offset = 1; offset < 7; offset++) begin
        repeat (3) begin
          wait_cycles(test_rng.range(3, 9));
          error_plan[cycle+offset+1] = {20'(strip_rng.next()) | 20'h1, 26'd0};
          axi_write(18'h040, 32'h3FF, resp);
          axi_read(18'h040, data, resp);
          axi_read(18'h02C, data, resp);
        end
      end

      // random errors on every link
      axi_write(18'h030, 32'h0FFF001F, resp);
      error_per_mille = 30;
      repeat (6) begin
        wait_cycles(test_rng.range(10, 60));
        axi_read(18'h040, data, resp);
        observe();
        axi_write(18'h040, 32'(test_rng.next()), resp);
        axi_write(18'h02C, 32'(test_rng.next()), resp);
      end
      error_per_mille = 0;
      wait_cycles(5);
      axi_write(18'h040, 32'h3FF, resp);
      axi_write(18'h02C, 32'hFFFFFFFF, resp);
      axi_write(18'h044, 0, resp);
    end
    require('{"strip_error_enabled", "strip_error_disabled", "strip_clear_and_set", "strip_irq",
            "strip_enable_changed", "commit_done"});
  endtask

  // LINK_RESYNC of the strip links and side inputs, and the bcr recovery of links 0 to 21
  task automatic resync_once(bit [31:0] value);
    bit [1:0] resp;
    // after the edge, so that the collector's own update of this edge is not lost
    #1;
    resync_seen = 0;
    axi_write(18'h01C, value, resp);
    expect_resp("LINK_RESYNC write", resp, 2'b00);
    wait_cycles(2);
    expect_word($sformatf("links resynced by LINK_RESYNC %08h", value), 32'(resync_seen),
                value & 32'h00FFFFFF);
  endtask

  task automatic test_strip_resync();
    regular_strobes();
    release_drive = 1;
    wait_cycles(30);
    for (int link = 12; link < 22; link++) resync_once(32'h1 << link);
    resync_once(32'h003FF000);
    resync_once(32'hFFFFFFFF);
    resync_once(32'h00000FFF);
    resync_once(32'hFFC00000);
    resync_once(32'h00400000);
    resync_once(32'h00800000);
    resync_once(32'h00C00000);
    repeat (10) resync_once(32'(test_rng.next()));
    wait_cycles(30);
    bcr_next_crossing(40);
    wait_cycles(60);
    commit_latency(57);
    bcr_next_crossing(57);
    wait_cycles(80);
    commit_latency(8);
    bcr_next_crossing(8);
    wait_cycles(40);
    require('{"link_resync_strip", "link_resync_side", "bcr_recovery_resync", "bcr_move"});
  endtask

  // receiver region of the strip links, strip mapper select, shadowed strip registers
  task automatic test_strip_regions();
    route_t routes[$];
    bit [17:0] shadows[] = '{
        18'h02010,
        18'h06000,
        18'h06140,
        18'h0627C,
        18'h09040,
        18'h0907C,
        18'h09400,
        18'h09BFC,
        18'h0A018,
        18'h03000,
        18'h03004,
        18'h03008,
        18'h0A01C
    };
    bit [17:0] plain[] = '{
        18'h06280,
        18'h06400,
        18'h06FFC,
        18'h0200C,
        18'h02014,
        18'h0A010,
        18'h0A020,
        18'h0300C,
        18'h03100,
        18'h01300,
        18'h0157C
    };
    bit [31:0] data;
    bit [1:0] resp;

    for (int link = 12; link < 22; link++) begin
      routes.push_back('{18'h01000 + 18'(64 * link), `BCP_RB_RX});
      routes.push_back('{18'h0103C + 18'(64 * link), `BCP_RB_RX});
    end
    for (int link = 22; link < 24; link++) begin
      routes.push_back('{18'h01000 + 18'(64 * link), `BCP_RB_RX});
      routes.push_back('{18'h0103C + 18'(64 * link), `BCP_RB_RX});
    end
    for (int link = 24; link < 64; link++)
      routes.push_back('{18'h01000 + 18'(64 * link) + 18'(4 * (link % 16)), UNIT_NONE});
    foreach (plain[i])
      if (plain[i][17:12] == 6'h06) routes.push_back('{plain[i], `BCP_RB_STRIP_MAP});
    routes.push_back('{18'h06000, `BCP_RB_STRIP_MAP});
    routes.push_back('{18'h0627C, `BCP_RB_STRIP_MAP});
    routes.push_back('{18'h02010, `BCP_RB_ALIGN});
    routes.push_back('{18'h0A018, `BCP_RB_PIPE});
    routes.push_back('{18'h20000, UNIT_PLAY});
    routes.push_back('{18'h20040, UNIT_PLAY});
    routes.push_back('{18'h24000, UNIT_PLAY});
    routes.push_back('{18'h2A000, UNIT_PLAY});
    routes.push_back('{18'h20008, UNIT_PLAY});
    routes.push_back('{18'h20064, UNIT_PLAY});
    routes.push_back('{18'h20068, UNIT_PLAY});
    routes.push_back('{18'h200A4, UNIT_PLAY});
    routes.push_back('{18'h200A8, UNIT_PLAY});
    routes.push_back('{18'h20100, UNIT_PLAY});
    routes.push_back('{18'h28FFC, UNIT_PLAY});
    routes.push_back('{18'h29000, UNIT_PLAY});
    routes.push_back('{18'h2EFFC, UNIT_PLAY});
    routes.push_back('{18'h2F000, UNIT_PLAY});
    routes.push_back('{18'h30000, UNIT_NONE});

    regular_strobes();
    silent_per_mille   = 0;
    unit_err_per_mille = 0;
    late_per_mille     = 0;
    foreach (routes[i]) begin
      for (int write = 0; write < 2; write++) begin
        check_route(routes[i], write);
        if (routes[i].unit == `BCP_RB_STRIP_MAP && last_sel != `BCP_RB_UNITS_WITH_SIDE'(9'h100)) begin
          $error("%s of %05h raised select %b, expected bit 8 only", write ? "write" : "read",
                 routes[i].addr, last_sel);
          mismatches++;
        end
      end
    end

    // shadowed strip registers refused while a commit is pending, neighbours forwarded
    wait_cycles(30);
    arm_commit(6, 600);
    foreach (shadows[i]) begin
      last_unit = UNIT_NONE;
      axi_write(shadows[i], 32'(test_rng.next()), resp);
      expect_resp("shadow write while pending", resp, 2'b10);
      if (last_unit != UNIT_NONE) begin
        $error("shadow write to %05h forwarded while pending", shadows[i]);
        mismatches++;
      end
      axi_read(shadows[i], data, resp);
      expect_resp("shadow read while pending", resp, 2'b00);
    end
    foreach (plain[i]) begin
      last_unit = UNIT_NONE;
      axi_write(plain[i], 32'(test_rng.next()), resp);
      expect_resp("plain write while pending", resp, 2'b00);
      if (last_unit == UNIT_NONE) begin
        $error("write to %05h not forwarded while pending", plain[i]);
        mismatches++;
      end
    end
    if (!m_commit_pending) begin
      $error("commit completed before the shadowed writes were tried");
      mismatches++;
    end
    @(posedge clk iff !m_commit_pending);
    foreach (shadows[i]) begin
      axi_write(shadows[i], 32'(test_rng.next()) & 32'h3FF, resp);
      expect_resp("shadow write after commit", resp, 2'b00);
    end
    require('{"rx_strip_link", "rx_link_refused", "strip_map", "shadow_refused", "commit_done",
            "strip_play_okay", "strip_play_refused"});
  endtask

  // pile-up region on select bit 9, shadowed as a whole, playback and spy kept off the bus
  task automatic test_pileup_regions();
    route_t routes[$];
    bit [17:0] shadows[] = '{
        18'h07000,
        18'h07060,
        18'h07080,
        18'h070E0,
        18'h070E4,
        18'h07100,
        18'h07FFC
    };
    bit [17:0] plain[] = '{18'h06FFC, 18'h06400, 18'h0A010, 18'h02008, 18'h0157C};
    bit [31:0] data;
    bit [1:0] resp;

    foreach (shadows[i]) routes.push_back('{shadows[i], `BCP_RB_PILEUP});
    routes.push_back('{18'h06FFC, `BCP_RB_STRIP_MAP});
    routes.push_back('{18'h08000, `BCP_RB_DEC});
    routes.push_back('{18'h10008, UNIT_PLAY});
    routes.push_back('{18'h1A000, UNIT_PLAY});
    routes.push_back('{18'h2A000, UNIT_PLAY});

    regular_strobes();
    silent_per_mille   = 0;
    unit_err_per_mille = 0;
    late_per_mille     = 0;
    axi_read(18'h004, data, resp);
    expect_word("VERSION", data, 32'h00010400);
    foreach (routes[i]) begin
      for (int write = 0; write < 2; write++) begin
        check_route(routes[i], write);
        if (routes[i].unit == `BCP_RB_PILEUP && last_sel != `BCP_RB_UNITS_WITH_SIDE'(10'h200)) begin
          $error("%s of %05h raised select %b, expected bit 9 only", write ? "write" : "read",
                 routes[i].addr, last_sel);
          mismatches++;
        end
      end
    end

    // the unit refuses an unlisted offset itself, and control passes the refusal on
    unit_err_per_mille = 1000;
    for (int write = 0; write < 2; write++) begin
      last_unit = UNIT_NONE;
      if (write != 0) axi_write(18'h070E4, 32'(test_rng.next()), resp);
      else axi_read(18'h070E4, data, resp);
      expect_resp("refused by the pile-up unit", resp, 2'b10);
      if (last_unit != `BCP_RB_PILEUP) begin
        $error("access to 070E4 not forwarded to the pile-up unit");
        mismatches++;
      end
    end
    unit_err_per_mille = 0;

    // every write to the region refused while a commit is pending, reads and neighbours forwarded
    wait_cycles(30);
    arm_commit(6, 600);
    foreach (shadows[i]) begin
      last_unit = UNIT_NONE;
      axi_write(shadows[i], 32'(test_rng.next()), resp);
      expect_resp("pile-up write while pending", resp, 2'b10);
      if (last_unit != UNIT_NONE) begin
        $error("pile-up write to %05h forwarded while pending", shadows[i]);
        mismatches++;
      end
      axi_read(shadows[i], data, resp);
      expect_resp("pile-up read while pending", resp, 2'b00);
      if (last_unit != `BCP_RB_PILEUP) begin
        $error("pile-up read of %05h not forwarded while pending", shadows[i]);
        mismatches++;
      end
    end
    foreach (plain[i]) begin
      last_unit = UNIT_NONE;
      axi_write(plain[i], 32'(test_rng.next()), resp);
      expect_resp("plain write while pending", resp, 2'b00);
      if (last_unit == UNIT_NONE) begin
        $error("write to %05h not forwarded while pending", plain[i]);
        mismatches++;
      end
    end
    if (!m_commit_pending) begin
      $error("commit completed before the pile-up writes were tried");
      mismatches++;
    end
    @(posedge clk iff !m_commit_pending);
    foreach (shadows[i]) begin
      last_unit = UNIT_NONE;
      axi_write(shadows[i], 32'(test_rng.next()), resp);
      expect_resp("pile-up write after commit", resp, 2'b00);
      if (last_unit != `BCP_RB_PILEUP) begin
        $error("pile-up write to %05h not forwarded after the commit", shadows[i]);
        mismatches++;
      end
    end
    require('{"pileup", "shadow_refused", "commit_done", "unit_error"});
  endtask

  task automatic test_random(int operations);
    regular_strobes();
    strobe_ok_per_mille = 950;
    stray_per_mille = 8;
    accept_per_mille = 300;
    bcr_per_mille = 3;
    ecr_per_mille = 5;
    error_per_mille = 2;
    busy_per_mille = 20;
    margin_per_mille = 20;
    silent_per_mille = 20;
    unit_err_per_mille = 50;
    late_per_mille = 20;
    done_delay_min = 40;
    done_delay_max = 150;
    repeat (operations) begin
      random_access();
      if (test_rng.chance(3)) begin
        apply_reset(test_rng.range(1, 5));
        strobe_offset = test_rng.range(0, 9);
      end
    end
    wait_cycles(200);
  endtask

  initial begin
    int operations;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ops=%d", operations)) operations = 1500;
    strip_traffic = $test$plusargs("strips");
    bus_rng    = new(64'(seed) * 5 + 1);
    unit_rng   = new(64'(seed) * 5 + 2);
    timing_rng = new(64'(seed) * 5 + 3);
    input_rng  = new(64'(seed) * 5 + 4);
    margin_rng = new(64'(seed) * 5 + 6);
    test_rng   = new(64'(seed) * 5 + 5);
    strip_rng  = new(64'(seed) * 5 + 7);
    side_rng   = new(64'(seed) * 7 + 5 + 64'h51DE_0000_0000);
    model = new();
    cycle = 0;
    model_ready = 0;
    mismatches = 0;
    commit_done_cycle = -1;
    last_unit = UNIT_NONE;

    strobe_auto = 0;
    strobe_offset = test_rng.range(0, 9);
    strobe_ok_per_mille = 1000;
    stray_per_mille = 0;
    accept_per_mille = 200;
    bcr_per_mille = 0;
    ecr_per_mille = 0;
    error_per_mille = 0;
    busy_per_mille = 10;
    margin_per_mille = 0;
    silent_per_mille = 0;
    unit_err_per_mille = 0;
    late_per_mille = 0;
    done_delay_min = 40;
    done_delay_max = 80;

    rst_n = 0;
    s_axil_awaddr = 0;
    s_axil_awvalid = 0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    s_axil_wvalid = 0;
    s_axil_bready = 0;
    s_axil_araddr = 0;
    s_axil_arvalid = 0;
    s_axil_rready = 0;
    s_readout_busy = 0;
    s_readout_margin_short = 0;
    s_align_latency = 40;
    s_strip_enable = 0;
    s_side_keep = 0;
    s_side_error = 0;
    s_side_delay_change = 0;
    s_side_commit_done = 0;
    s_readout_side_too_many = 0;
    s_release = 0;
    s_release_seq = 0;
    s_reg_ack = 0;
    s_reg_err = 0;
    s_reg_rdata = 0;
    side_error_per_mille = 0;
    side_many_per_mille = 0;
    side_done_extra = 0;
    side_done_cycle = -1;
    side_auto = 0;
    bcr_pulses = 0;
    wait_cycles(4);
    rst_n <= 1;
    wait_cycles(1);

    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "reset_values":      test_reset_values();
      "regions":           test_regions();
      "shadow":            test_shadow();
      "arm":               test_arm();
      "wrap":              test_wrap();
      "strobes":           test_strobes();
      "resync":            test_resync();
      "resync_phase6":     test_resync_phase6();
      "same_cycle":        test_same_cycle();
      "reset_mid":         test_reset_mid();
      "reset_same_cycle":  test_reset_same_cycle();
      "clear_race":        test_clear_race();
      "saturate":          test_saturate();
      "bcr_move":          test_bcr_move();
      "bcr_commit":        test_bcr_commit();
      "bcr_latency":       test_bcr_latency();
      "arm_margin":        test_arm_margin();
      "side_errors":       test_side_errors();
      "side_error_window": test_side_error_window();
      "side_commit":       test_side_commit();
      "side_too_many":     test_side_too_many();
      "bcr_recover":       test_bcr_recover();
      "strip_errors":      test_strip_errors();
      "strip_resync":      test_strip_resync();
      "strip_regions":     test_strip_regions();
      "pileup_regions":    test_pileup_regions();
      "random":            test_random(operations);
      default:             $fatal(1, "unknown test %s", test_name);
    endcase
    wait_cycles(20);

    foreach (model.cover_count[name]) $display("  case %s %0d", name, model.cover_count[name]);
    if (mismatches == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", mismatches);
    $finish;
  end

endmodule
