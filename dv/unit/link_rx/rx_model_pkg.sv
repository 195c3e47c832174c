package rx_model_pkg;

  localparam int WORDS = 10;
  localparam int BUNCHES = 3564;

  // seeded generator so that runs repeat on every simulator
  class rng;
    bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h9e3779b9, seed} ^ 64'h2545f4914f6cdd1d;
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

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // byte-wise reflected crc-32 over words 0 to 8, little-endian bytes
  function automatic bit [31:0] frame_crc(bit [63:0] words[WORDS]);
    bit [31:0] crc;
    crc = 32'hffffffff;
    for (int w = 0; w < 9; w++) begin
      for (int b = 0; b < 8; b++) begin
        crc ^= 32'(words[w][8*b+:8]);
        for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hedb88320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic int next_bunch(int bunch);
    return (bunch >= BUNCHES - 1) ? 0 : bunch + 1;
  endfunction

  typedef struct {
    bit        valid;
    bit [63:0] data;
    bit        first;
    bit        last;
    bit [11:0] tag;
    bit        crc_ok;
    bit        bcn_ok;
    bit        abort;
    bit        locked;
    bit        lock_lost;
    bit        error;
  } rx_out_t;

  // receiver behaviour as the interface specification states it, one port word at a time
  class rx_model;
    bit locked;
    int since_sof;  // valid words since the last start-of-frame while hunting, -1 for none
    int position;  // index of the next word while locked
    bit [63:0] words[WORDS];
    bit have_expected;
    int expected;
    bit last_mismatched;
    bit [11:0] tag;
    int crc_errors;
    int bcn_errors;
    int lock_losses;

    // what the bench saw, for the end-of-run summary
    int seen_locks;
    int seen_aborts;
    int seen_crc_errors;
    int seen_bcn_errors;
    int seen_reloads;
    int seen_frames;

    function new();
      reset();
    endfunction

    function void reset();
      locked          = 0;
      since_sof       = -1;
      position        = 0;
      have_expected   = 0;
      expected        = 0;
      last_mismatched = 0;
      tag             = 0;
      crc_errors      = 0;
      bcn_errors      = 0;
      lock_losses     = 0;
    endfunction

    function int saturate(int count);
      return (count >= 65535) ? 65535 : count + 1;
    endfunction

    function void lose_lock(ref rx_out_t out);
      out.lock_lost = 1;
      out.abort     = (position != 0);
      locked        = 0;
      have_expected = 0;
    endfunction

    function void hunt(bit sof);
      if (sof) begin
        if (since_sof == WORDS) begin
          locked   = 1;
          position = 0;
          seen_locks++;
        end else begin
          since_sof = 1;
        end
      end else if (since_sof >= 0) begin
        since_sof = (since_sof == WORDS) ? -1 : since_sof + 1;
      end
    endfunction

    // word as seen one cycle after the port with the resync of that cycle; outputs one cycle later
    function rx_out_t step(bit valid, bit sof, bit [63:0] data, bit resync, bit clear);
      rx_out_t out;
      bit      just_locked;
      out = '{default: 0};
      if (clear) begin
        crc_errors  = 0;
        bcn_errors  = 0;
        lock_losses = 0;
      end

      if (resync) begin
        if (locked) lose_lock(out);
        since_sof = -1;
      end

      if (valid) begin
        just_locked = 0;
        if (locked) begin
          if (sof != (position == 0)) begin
            lose_lock(out);
            out.error   = 1;
            lock_losses = saturate(lock_losses);
            since_sof   = sof ? 1 : -1;
          end
        end else begin
          hunt(sof);
          just_locked = locked;
        end

        if (locked) begin
          out.valid = 1;
          out.data = data;
          words[position] = data;
          if (position == 0) begin
            out.first = 1;
            if (just_locked) have_expected = 0;
            tag = have_expected ? 12'(expected) : data[11:0];
          end
          if (position == WORDS - 1) begin
            bit        good;
            bit [11:0] header;
            header     = words[0][11:0];
            good       = (frame_crc(words) == data[31:0]);
            out.last   = 1;
            out.crc_ok = good;
            out.bcn_ok = (header == tag);
            seen_frames++;
            if (!good) begin
              crc_errors = saturate(crc_errors);
              out.error  = 1;
              seen_crc_errors++;
              if (have_expected) expected = next_bunch(int'(tag));
              last_mismatched = 0;
            end else if (!have_expected) begin
              have_expected   = 1;
              expected        = next_bunch(int'(header));
              last_mismatched = 0;
            end else if (header == tag) begin
              expected        = next_bunch(int'(tag));
              last_mismatched = 0;
            end else begin
              bcn_errors = saturate(bcn_errors);
              out.error  = 1;
              seen_bcn_errors++;
              if (last_mismatched) begin
                expected        = next_bunch(int'(header));
                last_mismatched = 0;
                seen_reloads++;
              end else begin
                expected        = next_bunch(int'(tag));
                last_mismatched = 1;
              end
            end
          end
          position = (position == WORDS - 1) ? 0 : position + 1;
        end
      end
      if (out.abort) seen_aborts++;
      out.tag    = tag;
      out.locked = locked;
      return out;
    endfunction

    function bit [31:0] read(int offset);
      case (offset)
        0: return {4'b0, have_expected ? 12'(expected) : 12'd0, 14'b0, have_expected, locked};
        1: return 32'(crc_errors);
        2: return 32'(bcn_errors);
        3: return 32'(lock_losses);
        default: return 0;
      endcase
    endfunction
  endclass

endpackage
