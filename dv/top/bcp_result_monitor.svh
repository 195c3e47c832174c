class bcp_result_frame;
  bcp_word_t words[10];
  longint unsigned word0_cycle;
endclass

class bcp_result_monitor;
  virtual bcp_dut_if vif;
  bcp_result_frame frames[$];
  bcp_result_frame current;
  int count;
  longint unsigned last_cycle;

  function new(virtual bcp_dut_if vif);
    this.vif = vif;
  endfunction

  function void reset();
    current = null;
    frames.delete();
  endfunction

  function void sample (longint unsigned now);
    if (current != null && !vif.m_result_valid) begin
      bcp_error(
          $sformatf(
          "result frame of cycle %0d: valid dropped after %0d words", current.word0_cycle, count));
      current = null;
    end
    if (!vif.m_result_valid) begin
      if (vif.m_result_sof) bcp_error($sformatf("cycle %0d: result sof without valid", now));
      return;
    end
    if (vif.m_result_sof) begin
      if (current != null)
        bcp_error($sformatf(
                  "cycle %0d: result sof after %0d words of the previous frame", now, count));
      current = new();
      current.word0_cycle = now;
      count = 0;
    end else if (current == null) begin
      bcp_error($sformatf("cycle %0d: result word without a frame", now));
      return;
    end
    current.words[count] = vif.m_result_data;
    count++;
    if (count == 10) begin
      frames.push_back(current);
      current = null;
    end
  endfunction
endclass
