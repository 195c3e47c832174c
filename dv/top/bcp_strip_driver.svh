typedef enum int {
  STRIPS_ZERO,
  STRIPS_RANDOM,
  STRIPS_SHOWERS,
  STRIPS_IMAGE
} bcp_strip_mode_e;

// xorshift64*, so the strip links draw nothing from the streams of the tower links and the tests
class bcp_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
  endfunction

  function int unsigned next();
    bit [63:0] product;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  function int unsigned range(int unsigned high, int unsigned low = 0);
    return low + next() % (high - low + 1);
  endfunction
endclass

class bcp_strip_gen;
  bcp_rng rng;
  bcp_strip_mode_e mode = STRIPS_ZERO;
  int occupancy_per_mille = 200;
  int max_value = 120;
  int showers = 6;
  int saturated_per_mille = 0;
  bit [7:0] image[BCP_STRIP_POSITIONS][4];
  int group_of_pos[BCP_STRIP_POSITIONS];

  function new(bcp_rng rng);
    this.rng = rng;
    foreach (group_of_pos[q]) group_of_pos[q] = q;
    clear_image();
  endfunction

  function void set_map(bit enable[160], int pos[160]);
    foreach (group_of_pos[q]) group_of_pos[q] = -1;
    foreach (enable[g]) if (enable[g] && pos[g] < BCP_STRIP_POSITIONS) group_of_pos[pos[g]] = g;
  endfunction

  function void clear_image();
    foreach (image[q, k]) image[q][k] = 0;
  endfunction

  function void set_strips(int phi, int eta, bit [7:0] s0, bit [7:0] s1, bit [7:0] s2,
                           bit [7:0] s3);
    image[9*phi+eta] = '{s0, s1, s2, s3};
  endfunction

  // the profile s(0) to s(7) of window (p, e), in row p alone up to 254 and split over both rows
  // above
  function void set_profile(int phi, int eta, int unsigned profile[8]);
    for (int k = 0; k < 8; k++) begin
      int q = 9 * phi + eta + k / 4;
      image[q][k%4]   = profile[k] > 254 ? (profile[k] + 1) / 2 : profile[k];
      image[q+9][k%4] = profile[k] > 254 ? profile[k] / 2 : 0;
    end
  endfunction

  function void make_image();
    case (mode)
      STRIPS_ZERO: clear_image();
      STRIPS_RANDOM:
      foreach (image[q, k])
      image[q][k] = rng.range(999) < occupancy_per_mille ? rng.range(max_value, 1) : 0;
      STRIPS_SHOWERS: begin
        clear_image();
        for (int n = 0; n < showers; n++) begin
          int q = rng.range(BCP_STRIP_POSITIONS - 1);
          int k = rng.range(3);
          int peak = rng.range(max_value, 10);
          image[q][k] = peak;
          if (k > 0) image[q][k-1] = rng.range(peak);
          if (k < 3) image[q][k+1] = rng.range(peak);
          if (q + 9 < BCP_STRIP_POSITIONS) image[q+9][k] = rng.range(peak);
          // a tie beside the peak now and then, for the peak rules
          if (k < 3 && rng.range(3) == 0) image[q][k+1] = peak;
        end
      end
      default: ;
    endcase
    if (mode != STRIPS_IMAGE && saturated_per_mille > 0)
      foreach (image[q, k]) if (rng.range(999) < saturated_per_mille) image[q][k] = 255;
  endfunction

  // groups that feed no position carry noise, which must never reach a window
  function void fill(ref bit [31:0] groups[10][16]);
    make_image();
    foreach (groups[j, n]) groups[j][n] = mode == STRIPS_ZERO ? 0 : rng.next();
    foreach (group_of_pos[q])
    if (group_of_pos[q] >= 0)
      groups[group_of_pos[q]/16][group_of_pos[q]%16] = {
        image[q][3], image[q][2], image[q][1], image[q][0]
      };
  endfunction
endclass

class bcp_strip_driver;
  virtual bcp_dut_if vif;
  bcp_rng rng;
  bcp_strip_gen strips;
  bcp_link_word queue[10][$];
  int skew[10];
  int skew_cap[10];
  int gap_per_mille[10];
  int stopped[10];
  bcp_fault_e fault[10];
  int fault_value[10];
  bit active[10];
  int unsigned frames_sent;
  bit trace;

  function new(virtual bcp_dut_if vif, int unsigned seed);
    this.vif = vif;
    rng = new({32'h5354_5250, seed});
    strips = new(rng);
    foreach (skew[j]) begin
      skew[j] = 0;
      skew_cap[j] = 0;
      gap_per_mille[j] = 0;
      stopped[j] = 0;
      fault[j] = FAULT_NONE;
      active[j] = 0;
    end
  endfunction

  // a silent link sends nothing; skews work as on the tower links
  function void set_active(bit [9:0] links);
    foreach (active[j]) active[j] = links[j];
  endfunction

  function bit [9:0] active_mask();
    bit [9:0] links = 0;
    foreach (active[j]) links[j] = active[j];
    return links;
  endfunction

  function void set_skew(int link, int base, int cap = -1, int gaps = 0);
    if (base < skew[link])
      foreach (queue[link][i])
      if (queue[link][i].first) begin
        if (i == 0) queue[link].delete();
        else queue[link] = queue[link][0:i-1];
        break;
      end
    skew[link] = base;
    skew_cap[link] = cap < base ? base : cap;
    gap_per_mille[link] = gaps;
  endfunction

  function void inject(int link, bcp_fault_e kind, int value = 0);
    fault[link] = kind;
    fault_value[link] = value;
  endfunction

  function void flush();
    foreach (queue[j]) queue[j].delete();
  endfunction

  static function void build_frame(int unsigned header, bit [31:0] groups[16],
                                   output bcp_word_t words[10]);
    words[0] = header;
    for (int w = 1; w <= 8; w++) words[w] = {groups[2*w-1], groups[2*w-2]};
    words[9] = 0;
    words[9][31:0] = bcp_crc9(words);
  endfunction

  function void add_crossing(bcp_nominal n);
    bit [31:0] groups[10][16];
    strips.fill(groups);
    for (int link = 0; link < 10; link++) begin
      bcp_word_t words[10];
      int sof_word = 0;
      bit sof_missing = 0;
      int unsigned header = n.bunch;
      if (!active[link]) continue;
      if (stopped[link] > 0) begin
        stopped[link]--;
        continue;
      end
      if (fault[link] == FAULT_WRONG_BUNCH)
        header = bcp_bunch_add(header, fault_value[link] == 0 ? 7 : fault_value[link]);
      build_frame(header, groups[link], words);
      case (fault[link])
        FAULT_CRC: words[9][fault_value[link]%32] ^= 1'b1;
        FAULT_HEADER_CORRUPT:
        words[0][11:0] ^= (fault_value[link] == 0 ? 12'h0A5 : fault_value[link]);
        FAULT_SOF_MISPLACED: sof_word = fault_value[link] == 0 ? 5 : fault_value[link];
        FAULT_SOF_MISSING: sof_missing = 1;
        FAULT_STOP: stopped[link] = fault_value[link] - 1;
        default: ;
      endcase
      if (fault[link] != FAULT_STOP) begin
        for (int w = 0; w < 10; w++) begin
          bcp_link_word lw = new();
          lw.data = words[w];
          lw.sof = (w == 0 && !sof_missing) || (sof_word != 0 && w == sof_word);
          lw.first = w == 0;
          lw.earliest = n.p0_cycle + skew[link] + w;
          queue[link].push_back(lw);
        end
        frames_sent++;
      end
      if (trace && fault[link] != FAULT_NONE)
        $display("strip link %0d: %s (%0d) on the frame of bunch %0d", link, fault[link].name(),
                 fault_value[link], n.bunch);
      fault[link] = FAULT_NONE;
    end
  endfunction

  function void drive(longint unsigned now, output bcp_word_t data[10], output bit [9:0] valid,
                      output bit [9:0] sof);
    bit [639:0] bus = '0;
    valid = 0;
    sof   = 0;
    for (int link = 0; link < 10; link++) begin
      data[link] = 0;
      if (queue[link].size() == 0) continue;
      if (queue[link][0].earliest > now) continue;
      if (gap_per_mille[link] > 0 && now + 1 - queue[link][0].earliest <= skew_cap[link] - skew[link] &&
          rng.range(999) < gap_per_mille[link])
        continue;
      data[link] = queue[link][0].data;
      valid[link] = 1;
      sof[link] = queue[link][0].sof;
      bus[64*link+:64] = data[link];
      void'(queue[link].pop_front());
    end
    vif.s_strip_data  <= bus;
    vif.s_strip_valid <= valid;
    vif.s_strip_sof   <= sof;
  endfunction

  function void idle();
    vif.s_strip_data  <= '0;
    vif.s_strip_valid <= '0;
    vif.s_strip_sof   <= '0;
  endfunction
endclass
