class bcp_jet_monitor;
  virtual bcp_dut_if vif;
  bcp_result_frame frames[$];
  bcp_result_frame current;
  int count;
  int unsigned cycles_apart;
  int unsigned words_seen;

  function new(virtual bcp_dut_if vif);
    this.vif = vif;
  endfunction

  function void reset();
    current = null;
    frames.delete();
  endfunction

  // the jet port follows the result port cycle by cycle, and frames are collected like result frames
  function void sample (longint unsigned now);
    if (vif.m_jet_valid !== vif.m_result_valid || vif.m_jet_sof !== vif.m_result_sof) begin
      cycles_apart++;
      bcp_error($sformatf(
                "cycle %0d: jet valid %b sof %b, result valid %b sof %b",
                now,
                vif.m_jet_valid,
                vif.m_jet_sof,
                vif.m_result_valid,
                vif.m_result_sof
                ));
    end
    if (current != null && vif.m_jet_valid !== 1'b1) begin
      bcp_error($sformatf(
                "jet frame of cycle %0d: valid dropped after %0d words", current.word0_cycle, count
                ));
      current = null;
    end
    if (vif.m_jet_valid !== 1'b1) begin
      if (vif.m_jet_sof !== 1'b0)
        bcp_error($sformatf("cycle %0d: jet sof %b without valid", now, vif.m_jet_sof));
      return;
    end
    words_seen++;
    if (vif.m_jet_sof) begin
      if (current != null)
        bcp_error($sformatf("cycle %0d: jet sof after %0d words of the previous frame", now, count
                  ));
      current = new();
      current.word0_cycle = now;
      count = 0;
    end else if (current == null) begin
      bcp_error($sformatf("cycle %0d: jet word without a frame", now));
      return;
    end
    current.words[count] = vif.m_jet_data;
    count++;
    if (count == 10) begin
      frames.push_back(current);
      current = null;
    end
  endfunction

  // the frame in progress, 0 when the port is between frames
  function int words_in_frame();
    return current == null ? 0 : count;
  endfunction
endclass
