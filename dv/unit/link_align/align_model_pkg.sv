package align_model_pkg;

  localparam int TOWER_LINKS = 12;
  localparam int STRIP_LINKS = 10;
  localparam int LINKS = TOWER_LINKS + STRIP_LINKS;
  localparam int WORDS = 10;
  localparam int BUNCHES = 3564;
  localparam int NEVER = -1000000;

  localparam int PRESENT = 0;
  localparam int CRC_OK = 1;
  localparam int BCN_OK = 2;
  localparam int UNDERFLOW = 3;
  localparam int MISSING = 4;
  localparam int DROPPED = 5;
  localparam int RESTART = 6;

  class rng;
    bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h85ebca6b, seed} ^ 64'h9e3779b97f4a7c15;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next() % limit);
    endfunction

    function int range(int low, int high);
      return low + int'(below(high - low + 1));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // receiver-side view of one link in one cycle
  typedef struct {
    bit        valid;
    bit [63:0] data;
    bit        first;
    bit        last;
    bit [11:0] tag;
    bit        crc_ok;
    bit        bcn_ok;
    bit        abort;
    bit        lock_lost;
  } rx_beat_t;

  typedef struct {
    bit        valid;
    bit [11:0] bunch;
    bit [9:0]  seq;
    bit        commit;
  } record_t;

  typedef struct {
    int        arrival;
    bit [11:0] bunch;
    bit [9:0]  seq;
    bit        commit;
  } pending_t;

  class frame_c;
    int        tag;
    bit        crc_ok;
    bit        bcn_ok;
    bit [63:0] data      [WORDS];
    int        written_at[WORDS];
    int        count;
  endclass

  // one expected word of the aligned output
  typedef struct {
    bit [3:0]    index;
    bit [1407:0] data;
    bit [11:0]   bunch;
    bit [9:0]    seq;
    bit          token;
    bit [175:0]  status;
    bit [9:0]    strip_enable;
  } aligned_t;

  // a released crossing as the bench records it
  typedef struct {
    int        release_cycle;
    bit [11:0] bunch;
    bit [9:0]  seq;
    bit        token;
    bit [7:0]  status[LINKS];
    bit [9:0]  strip_enable;
  } release_t;

  // one link buffer as the specification describes it: frames in arrival order
  class lane_model;
    frame_c        frames     [    $];
    bit            discard;
    bit            restart;
    bit            reading;
    int            next_word;
    bit     [ 7:0] status;
    bit     [63:0] words      [WORDS];
    int            tag_errors;
    int            underflows;
    int            overflows;
    int            aborts;

    function new();
      reset();
    endfunction

    function void reset();
      frames.delete();
      discard    = 1;
      restart    = 0;
      reading    = 0;
      next_word  = 0;
      status     = 0;
      tag_errors = 0;
      underflows = 0;
      overflows  = 0;
      aborts     = 0;
    endfunction

    function int held();
      int total;
      total = 0;
      foreach (frames[i]) total += frames[i].count;
      if (reading) total -= next_word;
      return total;
    endfunction
  endclass

  function automatic int bump(int count);
    return (count >= 65535) ? 65535 : count + 1;
  endfunction

  // newer when (tag - bunch) mod 3564 is 1 to 1781
  function automatic int compare_tag(int tag, int bunch);
    int difference;
    difference = ((tag % BUNCHES) - bunch + BUNCHES) % BUNCHES;
    if (difference == 0) return 0;
    if (difference <= 1781) return 1;
    return -1;
  endfunction

  class align_model;
    lane_model             lanes            [LINKS];
    pending_t              records          [    $];
    int                    latency_shadow;
    int                    latency_active;
    int                    latency_previous;
    int                    skew_shadow;
    int                    skew_active;
    int                    limit;
    bit                    releasing;
    int                    last_release;
    bit                    token_pending;
    bit                    flush_pending;
    int                    release_start;
    bit        [     11:0] release_bunch;
    bit        [      9:0] release_seq;
    bit                    release_token;
    aligned_t              expected[int];
    bit        [LINKS-1:0] error_next;

    // STRIP_ENABLE: a shadow and the active copy; a lane takes its port from input_from on
    bit        [      9:0] strip_shadow;
    bit        [      9:0] strip_active;
    bit        [      9:0] release_strip;
    int                    input_from       [LINKS];

    // what happened, for directed checks and the summary
    int                    skipped;
    int                    flushes;
    int                    seen[string];
    bit                    trace;
    int                    now;
    int                    lane_now;

    function new();
      foreach (lanes[i]) lanes[i] = new();
      reset();
    endfunction

    function void reset();
      foreach (lanes[i]) lanes[i].reset();
      records.delete();
      expected.delete();
      latency_shadow   = 40;
      latency_active   = 40;
      latency_previous = 40;
      skew_shadow      = 64;
      skew_active      = 64;
      limit            = 88;
      releasing        = 0;
      last_release     = NEVER;
      token_pending    = 0;
      flush_pending    = 0;
      release_start    = NEVER;
      error_next       = 0;
      strip_shadow     = 0;
      strip_active     = 0;
      release_strip    = 0;
      foreach (input_from[i]) input_from[i] = NEVER;
    endfunction

    function bit enabled(int i);
      return i < TOWER_LINKS || strip_active[i-TOWER_LINKS];
    endfunction

    function void note(string what);
      if (trace) $display("model %0d link %0d: %s", now, lane_now, what);
      if (seen.exists(what)) seen[what]++;
      else seen[what] = 1;
    endfunction

    function bit [31:0] read(int word);
      int link;
      int register;
      if (word == 0) return latency_shadow;
      if (word == 1) return skew_shadow;
      if (word == 2)
        return {2'b0, strip_active, 3'b0, releasing, 1'b0, 7'(skew_active), 8'(latency_active)};
      if (word == 4) return {22'b0, strip_shadow};
      link     = (word - 'h40) / 8;
      register = (word - 'h40) % 8;
      if (word < 'h40 || link >= LINKS) return 0;
      case (register)
        0: return lanes[link].tag_errors;
        1: return lanes[link].underflows;
        2: return lanes[link].overflows;
        3: return lanes[link].aborts;
        default: return 0;
      endcase
    endfunction

    // 0 okay, 1 refused; applies the write
    function bit write(int word, bit [31:0] value, ref bit [LINKS-1:0] clear);
      int link;
      int register;
      clear = 0;
      if (word == 0) begin
        if (value < 8 || value > 255) return 1;
        latency_shadow = value;
        return 0;
      end
      if (word == 1) begin
        if (value > 64) return 1;
        skew_shadow = value;
        return 0;
      end
      if (word == 4) begin
        strip_shadow = value[9:0];
        return 0;
      end
      link     = (word - 'h40) / 8;
      register = (word - 'h40) % 8;
      if (word < 'h40 || link >= LINKS || register != 4) return 1;
      clear[link] = 1;
      return 0;
    endfunction

    function bit refused_read(int word);
      int link;
      int register;
      if (word <= 2 || word == 4) return 0;
      link     = (word - 'h40) / 8;
      register = (word - 'h40) % 8;
      return word < 'h40 || link >= LINKS || register > 4;
    endfunction

    // one cycle of the aligner inputs
    function void step(int cycle, rx_beat_t beats[LINKS], record_t record, bit resync,
                       bit [LINKS-1:0] clear);
      bit                   go;
      bit                   flush;
      bit                   due;
      pending_t             due_record;
      int                   detect_latency;
      int                   since;
      bit       [LINKS-1:0] errors;
      int                   skew_before;

      skew_before = skew_active;
      now = cycle;
      lane_now = -1;

      // records that are due now under the latency of the previous cycle
      detect_latency = latency_previous;
      latency_previous = latency_active;
      due = 0;
      while (records.size() > 0 && records[0].arrival + detect_latency - 6 <= cycle) begin
        pending_t head;
        head = records.pop_front();
        if (head.arrival + detect_latency - 6 == cycle) begin
          due        = 1;
          due_record = head;
        end else begin
          skipped++;
          if (head.commit) token_pending = 1;
          note("passed over");
        end
      end

      since = cycle - last_release;
      go    = due && since >= 10 && !resync;
      flush = (flush_pending || resync) && since >= 10;
      if (due && !go) begin
        if (due_record.commit) token_pending = 1;
        skipped++;
        note(resync ? "cancelled" : "skipped");
      end
      if (resync) begin
        foreach (records[i]) if (records[i].commit) token_pending = 1;
        records.delete();
      end
      if (record.valid && !resync)
        records.push_back('{arrival: cycle, bunch: record.bunch, seq: record.seq,
                          commit: record.commit});
      if (flush) begin
        flushes++;
        flush_pending = 0;
        note("flush");
      end else if (resync) begin
        flush_pending = 1;
      end

      if (go) begin
        bit token;
        token         = due_record.commit || token_pending;
        token_pending = 0;
        releasing     = 1;
        last_release  = cycle;
        release_start = cycle;
        release_bunch = due_record.bunch;
        release_seq   = due_record.seq;
        release_token = token;
        note("release");
        if (token) begin
          if (latency_shadow != latency_active) begin
            flush_pending = 1;
            note("latency change");
            if (trace)
              $display("model %0d: latency %0d to %0d", cycle, latency_active, latency_shadow);
          end
          latency_active = latency_shadow;
          skew_active    = skew_shadow;
          // the token crossing is released with the new STRIP_ENABLE
          for (int j = 0; j < STRIP_LINKS; j++) begin
            if (strip_shadow[j] && !strip_active[j]) begin
              input_from[TOWER_LINKS+j] = cycle + 1;
              note("strip enabled");
            end
            if (!strip_shadow[j] && strip_active[j]) note("strip disabled");
          end
          strip_active = strip_shadow;
        end
        release_strip = strip_active;
      end
      errors = 0;
      for (int i = 0; i < LINKS; i++) begin
        if (enabled(i)) errors[i] = step_lane(i, cycle, beats[i], go, flush, clear[i]);
        else errors[i] = step_off(i, go, clear[i]);
      end

      // aligned word of this cycle's read leaves two cycles later
      if (cycle - release_start >= 0 && cycle - release_start < WORDS) begin
        aligned_t out;
        int       w;
        w                = cycle - release_start;
        out.index        = w;
        out.bunch        = release_bunch;
        out.seq          = release_seq;
        out.token        = release_token;
        out.strip_enable = release_strip;
        for (int i = 0; i < LINKS; i++) begin
          out.data[64*i+:64] = lanes[i].words[w];
          out.status[8*i+:8] = lanes[i].status;
        end
        expected[cycle+2] = out;
      end

      limit      = (skew_before + 24 > 127) ? 127 : skew_before + 24;
      error_next = errors;
    endfunction

    // a disabled strip link keeps no word and counts nothing; it releases zeros with status 0
    function bit step_off(int i, bit go, bit clear);
      lane_model lane;
      lane = lanes[i];
      if (clear) begin
        lane.tag_errors = 0;
        lane.underflows = 0;
        lane.overflows  = 0;
        lane.aborts     = 0;
      end
      lane.frames.delete();
      lane.reading = 0;
      lane.discard = 1;
      lane.restart = 0;
      if (go) begin
        lane.status = 0;
        for (int k = 0; k < WORDS; k++) lane.words[k] = 0;
      end
      return 0;
    endfunction

    function bit step_lane(int i, int cycle, rx_beat_t beat, bit go, bit flush, bit clear);
      lane_model lane;
      bit        head;
      int        order;
      bit        match;
      bit        dropped;
      bit        read_now;
      bit        word_ok;
      bit        underflow;
      bit        continuing;
      bit        overflow;
      bit        external;
      bit        cut;
      bit        pop;
      int        w;
      int        held;
      bit        error;
      error = 0;
      lane_now = i;
      lane = lanes[i];
      held = lane.held();

      // a newly enabled strip link keeps words presented from R(x) - 1 on, written a cycle after R(x)
      if (cycle < input_from[i]) beat = '{default: 0};
      if (clear) begin
        lane.tag_errors = 0;
        lane.underflows = 0;
        lane.overflows  = 0;
        lane.aborts     = 0;
      end

      // tag match at the release
      match   = 0;
      dropped = 0;
      if (go) begin
        head = lane.frames.size() > 0 && !flush;
        order = head ? compare_tag(lane.frames[0].tag, release_bunch) : 1;
        match = head && order == 0;
        dropped = head && order < 0;
        lane.status = 0;
        lane.status[PRESENT] = match;
        lane.status[MISSING] = !match && !dropped;
        lane.status[DROPPED] = dropped;
        lane.status[RESTART] = lane.restart || flush || dropped || cycle + 1 == input_from[i];
        lane.restart = 0;
        for (int k = 0; k < WORDS; k++) lane.words[k] = 0;
        if (head && order != 0) begin
          lane.tag_errors = bump(lane.tag_errors);
          error = 1;
          note(dropped ? "dropped" : "newer");
        end
        if (!head) note("missing");
        if (match) begin
          lane.reading   = 1;
          lane.next_word = 0;
        end
      end

      // read of the next word, from what was written before this cycle
      read_now   = lane.reading;
      w          = lane.next_word;
      word_ok    = read_now && lane.frames[0].count > w && lane.frames[0].written_at[w] < cycle;
      underflow  = read_now && !word_ok;
      continuing = read_now && w < WORDS - 1;
      pop        = read_now && word_ok && w == WORDS - 1;
      if (word_ok) lane.words[w] = lane.frames[0].data[w];
      if (underflow) begin
        lane.underflows = bump(lane.underflows);
        error = 1;
        lane.status[UNDERFLOW] = 1;
        lane.status[RESTART] = 1;
        lane.reading = 0;
        note("underflow");
      end else if (read_now) begin
        lane.next_word++;
      end
      if (pop) begin
        lane.status[CRC_OK] = lane.frames[0].crc_ok;
        lane.status[BCN_OK] = lane.frames[0].bcn_ok;
      end

      // events that empty the buffer
      overflow = beat.valid && (beat.first || !lane.discard) && !flush && !dropped && !underflow &&
          held >= limit;
      external = flush || beat.lock_lost || beat.abort || overflow;
      cut = continuing && word_ok && external;
      if (pop) begin
        void'(lane.frames.pop_front());
        lane.reading = 0;
      end
      if (overflow) begin
        lane.overflows = bump(lane.overflows);
        error = 1;
        note("overflow");
      end
      if (beat.abort) begin
        lane.aborts = bump(lane.aborts);
        error = 1;
        note("abort");
      end
      if (cut) begin
        lane.status[UNDERFLOW] = 1;
        lane.status[RESTART] = 1;
        lane.reading = 0;
        lane.underflows = bump(lane.underflows);
        error = 1;
        note("cut");
      end
      if (external && !cut && !(go && flush)) lane.restart = 1;
      if (external || dropped || underflow) begin
        lane.frames.delete();
        lane.reading = 0;
        lane.discard = 1;
      end

      if (trace && beat.valid && beat.first)
        $display(
            "model %0d link %0d: word 0 tag %0d discard %0d", cycle, i, beat.tag, lane.discard
        );

      // write of this cycle's word
      if (beat.valid && (beat.first || !lane.discard)) begin
        if (beat.first) begin
          frame_c frame;
          frame       = new();
          frame.tag   = beat.tag % BUNCHES;
          frame.count = 0;
          lane.frames.push_back(frame);
          lane.discard = 0;
        end
        begin
          frame_c frame;
          frame                         = lane.frames[$];
          frame.data[frame.count]       = beat.data;
          frame.written_at[frame.count] = cycle;
          frame.count++;
          if (beat.last) begin
            frame.crc_ok = beat.crc_ok;
            frame.bcn_ok = beat.bcn_ok;
          end
        end
      end
      return error;
    endfunction
  endclass

endpackage
