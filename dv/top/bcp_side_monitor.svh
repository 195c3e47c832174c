class bcp_side_frame;
  bcp_word_t words[10];
  longint unsigned word0_cycle;
endclass

class bcp_side_monitor;
  virtual bcp_dut_if vif;
  bcp_side_frame frames[$];
  bcp_side_frame current;
  int count;
  int unsigned idle_data_errors;
  string name = "side";

  function new(virtual bcp_dut_if vif);
    this.vif = vif;
  endfunction

  function void reset();
    current = null;
    frames.delete();
  endfunction

  function void sample (longint unsigned now);
    if (current != null && !vif.m_side_valid) begin
      bcp_error(
          $sformatf(
          "%s frame of cycle %0d: valid dropped after %0d words", name, current.word0_cycle, count
          ));
      current = null;
    end
    if (!vif.m_side_valid) begin
      if (vif.m_side_sof) bcp_error($sformatf("cycle %0d: %s sof without valid", now, name));
      if (vif.m_side_data !== '0) begin
        idle_data_errors++;
        if (idle_data_errors <= 10)
          bcp_error($sformatf("cycle %0d: %s data %016h between frames", now, name, vif.m_side_data
                    ));
        else bcp_error_count++;
      end
      return;
    end
    if (vif.m_side_sof) begin
      if (current != null)
        bcp_error($sformatf(
                  "cycle %0d: %s sof after %0d words of the previous frame", now, name, count));
      current = new();
      current.word0_cycle = now;
      count = 0;
    end else if (current == null) begin
      bcp_error($sformatf("cycle %0d: %s word without a frame", now, name));
      return;
    end
    current.words[count] = vif.m_side_data;
    count++;
    if (count == 10) begin
      frames.push_back(current);
      current = null;
    end
  endfunction

  function void check_reset(longint unsigned now);
    if (vif.m_side_valid !== 1'b0 || vif.m_side_sof !== 1'b0 || vif.m_side_data !== '0)
      bcp_error($sformatf(
                "cycle %0d: side port valid %b sof %b data %016h during reset",
                now,
                vif.m_side_valid,
                vif.m_side_sof,
                vif.m_side_data
                ));
  endfunction
endclass
