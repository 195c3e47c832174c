typedef struct {
  bit [15:0] addr;
  bit [1:0]  resp;
  bit [31:0] data;
} bcp_pulse_answer;

// one pulse processor: its sample source, its register port, its model and the check of its link
class bcp_pulse_lane;
  int link;
  virtual bcp_pulse_lane_if vif;
  virtual bcp_dut_if timing_vif;
  bcp_timing_driver timing;
  bcp_link_driver links;
  bcp_pulse_pkg::pulse_model model;
  bit trace;

  // sample source, planned per nominal crossing of the shared timing
  int sample_phase;
  int next_phase = -1;
  int switch_bunch = -1;
  int planned;
  longint unsigned last_planned_p0;
  int unsigned planned_bunch[int];
  longint unsigned planned_p0[int];
  int drawn;
  int amplitude[longint];
  int missing_word[int];
  bit [64:0] sample_plan[longint];
  bit pulses_on;
  int pulse_per_mille = 30;
  int max_amplitude = 700;
  int saturated_per_mille = 30;
  int pedestal_level = 32;
  bit [63:0] next_data;
  bit next_valid, next_sof;

  // link words the model expects in the current cycle
  bit [63:0] expected_data;
  bit expected_valid, expected_sof;
  bit checking;
  bit frame_clean;
  int unsigned frames_checked, frames_marked, mismatches;
  int unsigned max_reports = 10;

  // register port
  bcp_pulse_answer write_answers[$], read_answers[$];
  longint unsigned last_write_cycle;

  function new(int link, virtual bcp_pulse_lane_if vif, virtual bcp_dut_if timing_vif, bcp_env env);
    this.link = link;
    this.vif = vif;
    this.timing_vif = timing_vif;
    timing = env.timing;
    links = env.links;
    model = new();
  endfunction

  function void report(string text);
    mismatches++;
    if (mismatches <= max_reports) bcp_error($sformatf("pulse processor %0d: %s", link, text));
    else bcp_error_count++;
  endfunction

  static function longint key(int index, int channel);
    return longint'(index) * 64 + channel;
  endfunction

  function void add_pulse(int index, int channel, int value);
    if (amplitude.exists(key(index, channel))) amplitude[key(index, channel)] += value;
    else amplitude[key(index, channel)] = value;
  endfunction

  // random pulses of the fixed shape, drawn two crossings ahead of their first sample
  function void draw_pulses(int up_to);
    for (; drawn <= up_to; drawn++) begin
      if (!pulses_on) continue;
      for (int channel = 0; channel < 48; channel++) begin
        if ($urandom_range(999) >= pulse_per_mille) continue;
        if ($urandom_range(999) < saturated_per_mille)
          add_pulse(drawn, channel, $urandom_range(1800, 1000));
        else add_pulse(drawn, channel, $urandom_range(max_amplitude, 1));
      end
    end
  endfunction

  function int sample (int index, int channel);
    int value = pedestal_level;
    for (int k = -2; k <= 3; k++)
    if (amplitude.exists(key(index - k, channel)))
      value += amplitude[key(index-k, channel)] * bcp_pulse_pkg::shape(k) / 64;
    return value > 1023 ? 1023 : value;
  endfunction

  function void plan_crossing(bcp_nominal n);
    int index = planned;
    planned++;
    planned_bunch[index] = n.bunch;
    planned_p0[index] = n.p0_cycle;
    if (switch_bunch >= 0 && n.bunch == switch_bunch) begin
      sample_phase = next_phase;
      switch_bunch = -1;
    end
    draw_pulses(index + 2);
    for (int w = 0; w < 8; w++) begin
      bit [63:0] word = {$urandom(), $urandom()};
      if (missing_word.exists(index) && missing_word[index] == w) continue;
      for (int j = 0; j < 6; j++) word[10*j+:10] = sample (index, 6 * w + j);
      sample_plan[n.p0_cycle+sample_phase+w] = {w == 0, word};
    end
  endfunction

  // called at the falling edge of cycle now: check the outputs, step the model, prepare cycle now + 1
  function void step(longint unsigned now);
    bit rst_n = timing_vif.rst_n === 1'b1;
    bit write = rst_n && vif.s_axil_awvalid && vif.s_axil_awready && vif.s_axil_wvalid &&
        vif.s_axil_wready;
    bit read = rst_n && vif.s_axil_arvalid && vif.s_axil_arready;
    bit [1:0] wresp, rresp;
    bit [31:0] rdata;

    if (checking) compare(now);
    model.step(now, rst_n, timing_vif.s_timing_valid === 1'b1, timing_vif.s_timing_bcr === 1'b1,
               vif.s_sample_data, vif.s_sample_valid, vif.s_sample_sof, write, vif.s_axil_awaddr,
               vif.s_axil_wdata, read, vif.s_axil_araddr, wresp, rresp, rdata);
    if (!rst_n) begin
      write_answers.delete();
      read_answers.delete();
      checking = 1;
    end
    if (write) begin
      write_answers.push_back('{addr: vif.s_axil_awaddr, resp: wresp, data: vif.s_axil_wdata});
      last_write_cycle = now;
    end
    if (read) read_answers.push_back('{addr: vif.s_axil_araddr, resp: rresp, data: rdata});
    check_answers();

    model.predict(now + 1, expected_data, expected_valid, expected_sof);
    if (expected_valid) begin
      bcp_link_word word = new();
      word.data = expected_data;
      word.sof = expected_sof;
      word.first = expected_sof;
      word.earliest = now + 1;
      if (links.queue[link].size() != 0) report("testbench: link words of the model left over");
      links.queue[link].push_back(word);
    end

    while (timing.nominal_q.size() > 0 &&
           timing.nominal_q[timing.nominal_q.size()-1].p0_cycle > last_planned_p0) begin
      bcp_nominal next = null;
      foreach (timing.nominal_q[i])
      if (next == null && timing.nominal_q[i].p0_cycle > last_planned_p0)
        next = timing.nominal_q[i];
      last_planned_p0 = next.p0_cycle;
      plan_crossing(next);
    end
    next_valid = sample_plan.exists(now + 1);
    if (next_valid) begin
      {next_sof, next_data} = sample_plan[now+1];
      sample_plan.delete(now + 1);
    end else begin
      next_sof  = $urandom_range(1);
      next_data = {$urandom(), $urandom()};
    end
  endfunction

  function void compare(longint unsigned now);
    if (vif.m_link_valid !== expected_valid || vif.m_link_sof !== expected_sof ||
        vif.m_link_data !== expected_data) begin
      report($sformatf(
             "cycle %0d: link valid %b sof %b data %016h, expected %b %b %016h",
             now,
             vif.m_link_valid,
             vif.m_link_sof,
             vif.m_link_data,
             expected_valid,
             expected_sof,
             expected_data
             ));
      frame_clean = 0;
    end
    if (expected_sof) frame_clean = vif.m_link_data === expected_data;
    if (expected_valid && model.out_start + 9 == now && frame_clean) begin
      frames_checked++;
      if (expected_data[31:0] != bcp_crc9(model.out_frame)) frames_marked++;
    end
  endfunction

  function void check_answers();
    bcp_pulse_answer answer;
    if (timing_vif.rst_n !== 1'b1) return;
    if (vif.s_axil_bvalid && vif.s_axil_bready) begin
      if (write_answers.size() == 0) report("write response without a write");
      else begin
        answer = write_answers.pop_front();
        if (vif.s_axil_bresp !== answer.resp)
          report($sformatf(
                 "write %04h = %08h answered %0d, expected %0d",
                 answer.addr,
                 answer.data,
                 vif.s_axil_bresp,
                 answer.resp
                 ));
      end
    end
    if (vif.s_axil_rvalid && vif.s_axil_rready) begin
      if (read_answers.size() == 0) report("read response without a read");
      else begin
        answer = read_answers.pop_front();
        if (vif.s_axil_rresp !== answer.resp ||
            (answer.resp == 2'b00 && vif.s_axil_rdata !== answer.data))
          report($sformatf(
                 "read %04h answered %0d data %08h, expected %0d %08h",
                 answer.addr,
                 vif.s_axil_rresp,
                 vif.s_axil_rdata,
                 answer.resp,
                 answer.data
                 ));
      end
    end
  endfunction

  // called at the rising edge that begins the cycle prepared by step
  function void drive();
    vif.s_sample_data  <= next_data;
    vif.s_sample_valid <= next_valid;
    vif.s_sample_sof   <= next_sof;
  endfunction

  function void idle();
    vif.s_sample_data  <= '0;
    vif.s_sample_valid <= 1'b0;
    vif.s_sample_sof   <= 1'b0;
    vif.s_axil_awaddr  <= '0;
    vif.s_axil_awvalid <= 1'b0;
    vif.s_axil_wdata   <= '0;
    vif.s_axil_wstrb   <= 4'hF;
    vif.s_axil_wvalid  <= 1'b0;
    vif.s_axil_bready  <= 1'b1;
    vif.s_axil_araddr  <= '0;
    vif.s_axil_arvalid <= 1'b0;
    vif.s_axil_rready  <= 1'b1;
  endfunction

  task write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp);
    @(posedge vif.clk);
    vif.s_axil_awaddr  <= addr;
    vif.s_axil_wdata   <= data;
    vif.s_axil_awvalid <= 1'b1;
    vif.s_axil_wvalid  <= 1'b1;
    do @(negedge vif.clk); while (!(vif.s_axil_awready && vif.s_axil_wready));
    @(posedge vif.clk);
    vif.s_axil_awvalid <= 1'b0;
    vif.s_axil_wvalid  <= 1'b0;
    do @(negedge vif.clk); while (!vif.s_axil_bvalid);
    resp = vif.s_axil_bresp;
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    @(posedge vif.clk);
    vif.s_axil_araddr  <= addr;
    vif.s_axil_arvalid <= 1'b1;
    do @(negedge vif.clk); while (!vif.s_axil_arready);
    @(posedge vif.clk);
    vif.s_axil_arvalid <= 1'b0;
    do @(negedge vif.clk); while (!vif.s_axil_rvalid);
    data = vif.s_axil_rdata;
    resp = vif.s_axil_rresp;
  endtask
endclass
