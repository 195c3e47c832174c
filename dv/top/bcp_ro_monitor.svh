typedef class bcp_ro_scoreboard;

class bcp_ro_seen_event;
  bcp_word_t words[$];
  longint unsigned header_cycle;
  longint unsigned trailer_cycle;
endclass

class bcp_ro_sample;
  longint unsigned cycle;
  bit in_reset;
  bit reset_first;
  bit transfer;
  bit trailer;
  bit valid;
  bit ready;
  bit busy;
  bcp_ro_seen_event finished;
  bit side_driven;
  bit side_done;
  bcp_word_t side_words[10];
  longint unsigned side_start;
  string side_problem;
endclass

class bcp_ro_monitor;
  virtual bcp_dut_if vif;
  bcp_ro_scoreboard scoreboard;

  // tready withdrawal
  int unsigned withdraw_percent;
  int unsigned burst_per_mille;
  int unsigned burst_min, burst_max;
  int unsigned burst_left;
  bit hold_off;

  // port state, cycle numbered like the environment's loop
  longint unsigned cycle;
  bcp_word_t current[$];
  longint unsigned header_cycle;
  bit stalled;
  bcp_word_t stalled_data;
  bit stalled_last;
  bit was_in_reset;

  // side port
  bcp_word_t side_words[10];
  int side_count;
  longint unsigned side_start;

  // counts
  int unsigned events_seen, words_seen, cut_events, protocol_errors;

  function new(virtual bcp_dut_if vif);
    this.vif = vif;
    withdraw_percent = 0;
    burst_per_mille = 0;
    burst_min = 1;
    burst_max = 1;
  endfunction

  function void set_backpressure(int unsigned percent, int unsigned bursts_per_mille = 0,
                                 int unsigned shortest = 1, int unsigned longest = 1);
    withdraw_percent = percent;
    burst_per_mille = bursts_per_mille;
    burst_min = shortest;
    burst_max = longest;
    burst_left = 0;
  endfunction

  function bit next_ready();
    if (hold_off) return 0;
    if (burst_left > 0) begin
      burst_left--;
      return 0;
    end
    if (burst_per_mille > 0 && $urandom_range(999) < burst_per_mille) begin
      burst_left = $urandom_range(burst_max, burst_min) - 1;
      return 0;
    end
    return $urandom_range(99) >= withdraw_percent;
  endfunction

  function void protocol_error(string msg);
    protocol_errors++;
    bcp_error($sformatf("readout port, cycle %0d: %s", cycle, msg));
  endfunction

  // side frames as the side rows take them: ten valid words, start-of-frame with word 0 only
  function void sample_side(bcp_ro_sample s);
    bit valid = vif.m_side_valid === 1'b1;
    bit sof = vif.m_side_sof === 1'b1;
    s.side_driven  = !$isunknown(vif.m_side_valid);
    s.side_problem = "";
    if (s.in_reset) begin
      if (was_in_reset && valid) s.side_problem = " side frame word during reset;";
      side_count = 0;
      return;
    end
    if (side_count > 0 && (!valid || sof)) begin
      s.side_problem =
          $sformatf(" side frame cut after %0d words in cycle %0d;", side_count, cycle);
      side_count = 0;
    end
    if (valid && side_count == 0 && !sof) begin
      s.side_problem = {
        s.side_problem, $sformatf(" side word without a frame in cycle %0d;", cycle)
      };
      return;
    end
    if (!valid) return;
    if (sof) side_start = cycle;
    side_words[side_count] = vif.m_side_data;
    side_count++;
    if (side_count == 10) begin
      s.side_done  = 1;
      s.side_words = side_words;
      s.side_start = side_start;
      side_count   = 0;
    end
  endfunction

  // tready is driven after the rising edge and the port is sampled at the falling edge
  task run();
    forever begin
      bcp_ro_sample s = new();
      @(posedge vif.clk);
      cycle++;
      vif.m_readout_tready <= next_ready();

      @(negedge vif.clk);
      s.cycle = cycle;
      s.valid = vif.m_readout_tvalid === 1'b1;
      s.ready = vif.m_readout_tready === 1'b1;
      s.busy = vif.readout_busy === 1'b1;
      s.in_reset = vif.rst_n !== 1'b1;
      sample_side(s);

      if (s.in_reset) begin
        s.reset_first = !was_in_reset;
        if (current.size() > 0) cut_events++;
        current.delete();
        stalled = 0;
      end else begin
        if ($isunknown(vif.m_readout_tvalid)) protocol_error("tvalid unknown");
        if (stalled) begin
          if (!s.valid) protocol_error("tvalid dropped while stalled");
          else if (vif.m_readout_tdata !== stalled_data || vif.m_readout_tlast !== stalled_last)
            protocol_error($sformatf(
                           "tdata/tlast changed while stalled: %h/%0d then %h/%0d",
                           stalled_data,
                           stalled_last,
                           vif.m_readout_tdata,
                           vif.m_readout_tlast
                           ));
        end
        if (s.valid && $isunknown({vif.m_readout_tdata, vif.m_readout_tlast}))
          protocol_error("tdata or tlast unknown with tvalid");
        stalled = s.valid && !s.ready;
        stalled_data = vif.m_readout_tdata;
        stalled_last = vif.m_readout_tlast;

        s.transfer = s.valid && s.ready;
        if (s.transfer) begin
          words_seen++;
          if (current.size() == 0) header_cycle = cycle;
          current.push_back(vif.m_readout_tdata);
          if (vif.m_readout_tlast === 1'b1) begin
            s.trailer = 1;
            s.finished = new();
            s.finished.words = current;
            s.finished.header_cycle = header_cycle;
            s.finished.trailer_cycle = cycle;
            current.delete();
            events_seen++;
          end
        end
      end
      was_in_reset = s.in_reset;

      if (scoreboard != null) scoreboard.on_cycle(s);
    end
  endtask
endclass
