// timing and sample drivers, working from plans keyed by cycle

localparam int FAULT_NONE = 0;
localparam int FAULT_MISSING = 1;
localparam int FAULT_SHORT = 2;
localparam int FAULT_DOUBLED = 3;
localparam int FAULT_LATE = 4;
localparam int FAULT_EARLY = 5;
localparam int FAULT_SOF = 6;

bit [2:0] strobe_plan[longint];
bit [64:0] sample_plan[longint];
bit strobe_hold;

// source crossings: amplitudes of pulses peaking there and fixed samples, both keyed by
// index * 64 + channel
bit feeding;
longint next_p0;
int next_index;
int source_sp;
int sp_switch_index = -1;
int sp_switch_value;
int pedestal_level = 32;
int noise = 0;
int amp[longint];
int fixed[longint];
int fault_kind[int];
int fault_word[int];
bit bcr_plan[int];
longint source_p0[int];

function automatic longint key(int index, int channel);
  return longint'(index) * 64 + channel;
endfunction

function automatic void add_pulse(int index, int channel, int amplitude);
  if (amp.exists(key(index, channel))) amp[key(index, channel)] += amplitude;
  else amp[key(index, channel)] = amplitude;
endfunction

function automatic void set_samples(int index, int channel, int values[$]);
  foreach (values[i]) fixed[key(index+i, channel)] = values[i];
endfunction

function automatic int source_sample(int index, int channel);
  int value = pedestal_level;
  if (fixed.exists(key(index, channel))) return fixed[key(index, channel)];
  for (int k = -2; k <= 3; k++) begin
    if (amp.exists(key(index - k, channel))) value += amp[key(index-k, channel)] * shape(k) / 64;
  end
  if (noise > 0) value += int'(noise_rng.range(0, 2 * noise)) - noise;
  if (value < 0) value = 0;
  if (value > 1023) value = 1023;
  return value;
endfunction

function automatic void put_word(longint at, bit sof, bit [63:0] data);
  sample_plan[at] = {sof, data};
endfunction

function automatic void plan_crossing(int index, longint p0, int sp);
  bit [63:0] words[8];
  int kind = fault_kind.exists(index) ? fault_kind[index] : FAULT_NONE;
  int which = fault_word.exists(index) ? fault_word[index] : 0;
  longint at;

  strobe_plan[p0]  = {bcr_plan.exists(index) && bcr_plan[index], 2'(test_rng.next())};
  source_p0[index] = p0;
  for (int w = 0; w < 8; w++) begin
    words[w] = 0;
    words[w][63:60] = 4'(test_rng.next());
    for (int j = 0; j < 6; j++) words[w][10*j+:10] = 10'(source_sample(index, 6 * w + j));
  end
  for (int w = 0; w < 8; w++) begin
    at = p0 + sp + w;
    case (kind)
      FAULT_MISSING: if (w != which) put_word(at, w == 0, words[w]);
      FAULT_SHORT: if (w < which) put_word(at, w == 0, words[w]);
      FAULT_DOUBLED: begin
        put_word(at, w == 0, words[w]);
        if (w == 7) put_word(at + 1, 0, words[w]);
      end
      FAULT_LATE: put_word(at + 1, w == 0, words[w]);
      FAULT_EARLY: put_word(at - 1, w == 0, words[w]);
      FAULT_SOF: put_word(at, w == which, words[w]);
      default: put_word(at, w == 0, words[w]);
    endcase
  end
endfunction

function automatic void feed_step();
  int sp;
  if (!feeding || cycle + 6 < next_p0) return;
  sp = source_sp;
  if (sp_switch_index >= 0 && next_index >= sp_switch_index) begin
    sp = sp_switch_value;
    source_sp = sp;
    sp_switch_index = -1;
  end
  plan_crossing(next_index, next_p0, sp);
  next_index++;
  next_p0 += 10;
endfunction

// drive the inputs of cycle t
function automatic void drive(longint t);
  bit [64:0] word;
  bit strobe = strobe_plan.exists(t) && !strobe_hold;
  s_timing_valid  <= strobe;
  s_timing_bcr    <= strobe ? strobe_plan[t][2] : 1'(test_rng.next());
  s_timing_ecr    <= strobe ? strobe_plan[t][1] : 1'b0;
  s_timing_accept <= strobe ? strobe_plan[t][0] : 1'b0;
  if (strobe_plan.exists(t)) strobe_plan.delete(t);
  if (sample_plan.exists(t)) begin
    word = sample_plan[t];
    sample_plan.delete(t);
    s_sample_valid <= 1;
    s_sample_sof   <= word[64];
    s_sample_data  <= word[63:0];
  end else begin
    s_sample_valid <= 0;
    s_sample_sof   <= 1'(test_rng.next());
    s_sample_data  <= test_rng.next();
  end
endfunction

// regular strobes from the next cycle that is at least `lead` ahead
task automatic start_feeding(int sp, int lead = 3);
  source_sp = sp;
  next_p0   = cycle + lead;
  feeding   = 1;
endtask

// the source's next crossing index whose strobe is not yet planned
function automatic int planned_index();
  return next_index;
endfunction

// a timing resync whose restarting strobe comes in the given phase of the local timing; the
// strobes are held from before the write until the restart, so no strobe can restart early
task automatic resync_in_phase(int phase, bit with_bcr = 0);
  bit [1:0] resp;
  longint base;
  longint restart;
  longint stale[$];

  strobe_hold = 1;
  axi_write(CONTROL, 32'h1, resp);
  base = next_p0 - 10;
  while (base < cycle + 3) base += 10;
  restart = base + phase;
  foreach (strobe_plan[at]) if (at >= cycle) stale.push_back(at);
  foreach (stale[i]) strobe_plan.delete(stale[i]);
  stale.delete();
  foreach (sample_plan[at]) if (at >= restart) stale.push_back(at);
  foreach (stale[i]) sample_plan.delete(stale[i]);
  next_p0 = restart;
  if (with_bcr) bcr_plan[next_index] = 1;
  @(posedge clk);
  strobe_hold = 0;
  while (cycle <= restart + 1) @(posedge clk);
endtask

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic wait_crossings(int count);
  repeat (10 * count) @(posedge clk);
endtask

// until the model has recorded the crossing with this local index
task automatic wait_record(int index);
  while (model.xing.size() <= index) @(posedge clk);
endtask
