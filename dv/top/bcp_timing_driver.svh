class bcp_nominal;
  longint unsigned p0_cycle;
  int unsigned bunch;
  bit bcr, ecr, accept;
  int offset;
  bit missing;
endclass

class bcp_timing_driver;
  virtual bcp_dut_if vif;

  // strobe source
  bit running;
  longint unsigned next_p0;
  int unsigned source_bunch;
  bit source_started;
  int unsigned accept_requests;
  int unsigned min_accept_spacing = 1;
  longint unsigned last_accept_index;
  bit accepted_once;
  longint unsigned nominal_index;
  int accept_per_mille;
  int accept_one_in;
  int random_strobe_per_mille;
  bit pending_bcr, pending_ecr;
  int pending_offset;
  bit pending_missing;
  int pending_shift;
  int pending_skip;
  int skip_next;
  int gap_plan[$];
  bit restart_due;
  longint unsigned restart_cycle;
  bcp_nominal nominal_q[$];
  bcp_nominal strobe_q[$];

  // local timing as specified
  bit phase_set;
  int unsigned phase;
  bit cur_open;
  bit cur_recorded;
  bit cur_assigned;
  bit cur_bcr, cur_ecr, cur_accept;
  longint unsigned cur_p0;
  bit next_assigned;
  bit next_bcr, next_ecr, next_accept;
  int unsigned next_seq;
  int unsigned last_bunch;
  bit have_bunch;
  int unsigned event_counter;
  int unsigned timing_errors;
  int unsigned accept_count;
  bit resync_armed;
  longint unsigned resync_cycle;
  bit resync_seen;
  bcp_xing records[$];

  // bcr inside the orbit: the phase-0 cycle of every crossing that moved the count
  longint unsigned bcr_moves[$];
  bit cur_after_resync;
  int unsigned bcr_moved_count, bcr_moved_after_resync, bcr_first_crossing;
  int unsigned bcr_from_low_half, bcr_from_high_half, bcr_in_a_row;
  bit last_bcr_moved;

  // timing resync: the handshake cycle, and where the strobes fell around it
  longint unsigned resync_handshake;
  longint unsigned last_strobe;
  int unsigned strobe_in_handshake, strobe_after_handshake;

  function new(virtual bcp_dut_if vif);
    this.vif = vif;
  endfunction

  function void reset_model();
    phase_set = 0;
    phase = 0;
    cur_open = 0;
    cur_recorded = 0;
    next_assigned = 0;
    {next_bcr, next_ecr, next_accept} = 0;
    next_seq = 0;
    have_bunch = 0;
    last_bunch = 0;
    event_counter = 0;
    timing_errors = 0;
    accept_count = 0;
    resync_armed = 0;
    resync_seen = 0;
    records.delete();
    bcr_moves.delete();
    cur_after_resync = 0;
  endfunction

  // the source restarts its own crossing count with the first strobe after reset
  function void start(longint unsigned first_p0);
    running = 1;
    next_p0 = first_p0;
    source_started = 0;
    nominal_q.delete();
    strobe_q.delete();
    accepted_once = 0;
    nominal_index = 0;
  endfunction

  function void stop();
    running = 0;
    strobe_q.delete();
  endfunction

  function void restart_numbering(longint unsigned from_cycle);
    restart_due   = 1;
    restart_cycle = from_cycle;
  endfunction

  function void request_accept(int unsigned count = 1);
    accept_requests += count;
  endfunction

  function void request_bcr();
    pending_bcr = 1;
  endfunction

  function void request_ecr();
    pending_ecr = 1;
  endfunction

  // next strobe leaves offset cycles from its phase 0 (-4 to 5 keeps its crossing)
  function void next_strobe_offset(int offset);
    pending_offset = offset;
  endfunction

  function void next_strobe_missing();
    pending_missing = 1;
  endfunction

  // move the source schedule: the crossing after the next one comes shift cycles late and skip bunch
  // numbers later, which is how a source follows a resync that ends crossings
  function void shift_schedule(int shift, int skip = 0);
    pending_shift = shift;
    pending_skip  = skip;
  endfunction

  // cycles from each planned crossing to the next one, from the next crossing planned on
  function void plan_gaps(int gaps[$]);
    gap_plan = gaps;
  endfunction

  // called after the model has stepped the handshake cycle, so a strobe in that cycle kept the old phase
  function void arm_resync(longint unsigned now);
    resync_armed = 1;
    resync_handshake = now;
    if (phase_set && last_strobe == now) strobe_in_handshake++;
  endfunction

  // source side: plan each nominal crossing five cycles ahead so early strobes can lead it
  function bcp_nominal plan(longint unsigned now);
    bcp_nominal n;
    if (!running || now + 5 != next_p0) return null;
    n = new();
    n.p0_cycle = next_p0;
    n.bcr = pending_bcr;
    n.ecr = pending_ecr;
    n.offset = pending_offset;
    n.missing = pending_missing;
    if (accept_requests > 0 && (!accepted_once || nominal_index - last_accept_index >= min_accept_spacing))
    begin
      n.accept = 1;
      accept_requests--;
      accepted_once = 1;
      last_accept_index = nominal_index;
    end else if (accept_per_mille > 0 && $urandom_range(
            999
        ) < accept_per_mille &&
            (!accepted_once || nominal_index - last_accept_index >= min_accept_spacing)) begin
      n.accept = 1;
      accepted_once = 1;
      last_accept_index = nominal_index;
    end else if (accept_one_in > 0 &&
                 (!accepted_once || nominal_index - last_accept_index >= min_accept_spacing)) begin
      if ($urandom_range(accept_one_in - 1) == 0) begin
        n.accept = 1;
        accepted_once = 1;
        last_accept_index = nominal_index;
      end
    end
    if (restart_due && n.p0_cycle >= restart_cycle) begin
      restart_due = 0;
      source_started = 0;
    end
    if (!source_started || n.bcr) n.bunch = 0;
    else n.bunch = bcp_bunch_add(source_bunch, 1 + skip_next);
    // a gap of 17 to 19 cycles lets the local crossing in between be recorded, so its bunch number
    // is skipped
    if (gap_plan.size() > 0) begin
      int gap = gap_plan.pop_front();
      pending_shift = gap - 10;
      pending_skip  = gap >= 17;
    end
    skip_next = pending_skip;
    pending_skip = 0;
    source_bunch = n.bunch;
    source_started = 1;
    pending_bcr = 0;
    pending_ecr = 0;
    pending_offset = 0;
    pending_missing = 0;
    nominal_index++;
    next_p0 = next_p0 + longint'(10 + pending_shift);
    pending_shift = 0;
    if (!n.missing) strobe_q.push_back(n);
    nominal_q.push_back(n);
    if (nominal_q.size() > 64) void'(nominal_q.pop_front());
    return n;
  endfunction

  // drive the strobe of this cycle and return it for the model
  function bit drive(longint unsigned now, output bit bcr, output bit ecr, output bit accept);
    bit strobe = 0;
    bcr = 0;
    ecr = 0;
    accept = 0;
    foreach (strobe_q[i]) begin
      if (longint'(strobe_q[i].p0_cycle) + strobe_q[i].offset == longint'(now)) begin
        strobe = 1;
        bcr = strobe_q[i].bcr;
        ecr = strobe_q[i].ecr;
        accept = strobe_q[i].accept;
        strobe_q.delete(i);
        break;
      end
    end
    if (!strobe && random_strobe_per_mille > 0 && $urandom_range(
            999
        ) < random_strobe_per_mille) begin
      strobe = 1;
    end
    vif.s_timing_valid <= strobe;
    vif.s_timing_bcr <= bcr;
    vif.s_timing_ecr <= ecr;
    vif.s_timing_accept <= accept;
    return strobe;
  endfunction

  function void idle();
    vif.s_timing_valid <= 1'b0;
    vif.s_timing_bcr <= 1'b0;
    vif.s_timing_ecr <= 1'b0;
    vif.s_timing_accept <= 1'b0;
  endfunction

  function void open_crossing(longint unsigned now, bit assigned, bit bcr, bit ecr, bit accept);
    cur_open = 1;
    cur_recorded = 0;
    cur_p0 = now;
    cur_assigned = assigned;
    cur_bcr = bcr;
    cur_ecr = ecr;
    cur_accept = accept;
    cur_after_resync = 0;
  endfunction

  function void count_error();
    if (timing_errors < 16'hFFFF) timing_errors++;
  endfunction

  function void record(longint unsigned now);
    bcp_xing x = new();
    x.seq = next_seq;
    next_seq++;
    if (cur_bcr && !have_bunch) bcr_first_crossing++;
    if (cur_bcr && have_bunch && last_bunch != 3563) begin
      // a commanded restart counts no timing error
      if (cur_after_resync) bcr_moved_after_resync++;
      else count_error();
      bcr_moved_count++;
      if (last_bcr_moved) bcr_in_a_row++;
      if (last_bunch >= 1782) bcr_from_high_half++;
      else bcr_from_low_half++;
      last_bcr_moved = 1;
      bcr_moves.push_back(cur_p0);
    end else last_bcr_moved = 0;
    x.bunch = (!have_bunch || cur_bcr) ? 0 : bcp_bunch_add(last_bunch, 1);
    last_bunch = x.bunch;
    have_bunch = 1;
    x.bcr = cur_bcr;
    x.ecr = cur_ecr;
    if (cur_ecr) event_counter = 0;
    x.accept = cur_accept;
    if (cur_accept) begin
      x.event_number = event_counter;
      event_counter  = (event_counter + 1) % (1 << 24);
      accept_count++;
    end
    x.p0_cycle = cur_p0;
    if (!cur_assigned) count_error();
    cur_recorded = 1;
    records.push_back(x);
  endfunction

  // model side: the specified local timing, stepped every cycle after reset
  function void step(longint unsigned now, bit strobe, bit bcr, bit ecr, bit accept);
    resync_seen = 0;
    if (strobe) last_strobe = now;
    if (!phase_set) begin
      if (strobe) begin
        phase_set = 1;
        phase = 0;
        open_crossing(now, 1, bcr, ecr, accept);
      end
    end else if (strobe && resync_armed) begin
      resync_armed = 0;
      resync_seen = 1;
      resync_cycle = now;
      if (now == resync_handshake + 1) strobe_after_handshake++;
      phase = 0;
      next_assigned = 0;
      {next_bcr, next_ecr, next_accept} = 0;
      open_crossing(now, 1, bcr, ecr, accept);
      cur_after_resync = 1;
    end else begin
      phase = (phase + 1) % 10;
      if (phase == 0) begin
        open_crossing(now, next_assigned, next_bcr, next_ecr, next_accept);
        next_assigned = 0;
        {next_bcr, next_ecr, next_accept} = 0;
      end
      if (strobe) begin
        if (phase != 0) count_error();
        if (phase <= 5) begin
          cur_assigned = 1;
          cur_bcr |= bcr;
          cur_ecr |= ecr;
          cur_accept |= accept;
        end else begin
          next_assigned = 1;
          next_bcr |= bcr;
          next_ecr |= ecr;
          next_accept |= accept;
        end
      end
    end
    if (phase_set && phase == 6 && !cur_recorded) record(now);
  endfunction
endclass
