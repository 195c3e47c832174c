typedef class bcp_nominal;

typedef enum int {
  FAULT_NONE,
  FAULT_CRC,
  FAULT_HEADER_CORRUPT,
  FAULT_WRONG_BUNCH,
  FAULT_REPEAT_HEADER,
  FAULT_SOF_MISPLACED,
  FAULT_SOF_MISSING,
  FAULT_STOP
} bcp_fault_e;

typedef enum int {
  TOWERS_ZERO,
  TOWERS_RANDOM,
  TOWERS_CLUSTERED,
  TOWERS_PLATEAU,
  TOWERS_SATURATED,
  TOWERS_IMAGE
} bcp_tower_mode_e;

class bcp_link_word;
  bcp_word_t data;
  bit sof;
  bit first;
  longint unsigned earliest;
endclass

class bcp_tower_gen;
  bcp_tower_mode_e mode = TOWERS_RANDOM;
  int occupancy_per_mille = 150;
  int max_value = 200;
  int clusters = 6;
  int saturated_per_mille = 2;
  bit [9:0] image[418];
  int slot_of_pos[418];

  function new();
    foreach (slot_of_pos[p]) slot_of_pos[p] = p;
  endfunction

  // keep the inverse map in step with the slot table the towers are meant for
  function void set_map(bit enable[576], int pos[576]);
    foreach (slot_of_pos[p]) slot_of_pos[p] = -1;
    foreach (enable[s]) if (enable[s] && pos[s] < 418) slot_of_pos[pos[s]] = s;
  endfunction

  function void clear_image();
    foreach (image[p]) image[p] = 0;
  endfunction

  function void set_tower(int layer, int phi, int eta, bit [9:0] value);
    image[(layer*19+phi)*11+eta] = value;
  endfunction

  function void add_block(int layer, int phi, int eta, int height, int width, bit [9:0] value);
    for (int p = phi; p < phi + height; p++)
    for (int e = eta; e < eta + width; e++)
    if (p >= 0 && p < 19 && e >= 0 && e < 11) set_tower(layer, p, e, value);
  endfunction

  function void make_image();
    case (mode)
      TOWERS_ZERO: clear_image();
      TOWERS_RANDOM, TOWERS_SATURATED: begin
        foreach (image[p])
        image[p] = ($urandom_range(999) < occupancy_per_mille) ? $urandom_range(max_value, 1) : 0;
        if (mode == TOWERS_SATURATED)
          foreach (image[p]) if ($urandom_range(999) < saturated_per_mille) image[p] = 1023;
      end
      TOWERS_CLUSTERED: begin
        foreach (image[p]) image[p] = ($urandom_range(99) < 5) ? $urandom_range(8) : 0;
        for (int c = 0; c < clusters; c++) begin
          int phi = $urandom_range(18);
          int eta = $urandom_range(10);
          int peak = $urandom_range(max_value * 3, 20);
          set_tower(0, phi, eta, peak > 1022 ? 1022 : peak);
          add_block(0, phi - 1 + $urandom_range(1), eta, 1, 1, $urandom_range(peak / 2));
          add_block(0, phi, eta + 1, 1, 1, $urandom_range(peak / 2));
          add_block(1, phi, eta, 2, 2, $urandom_range(peak / 4));
        end
      end
      TOWERS_PLATEAU: begin
        clear_image();
        for (int c = 0; c < clusters; c++) begin
          int value = 10 * $urandom_range(20, 1);
          add_block($urandom_range(1), $urandom_range(17), $urandom_range(9), $urandom_range(4, 2),
                    $urandom_range(4, 2), value);
        end
      end
      default: ;
    endcase
  endfunction

  function void fill(ref bit [9:0] towers[12][48]);
    make_image();
    foreach (towers[l, s]) towers[l][s] = (mode == TOWERS_ZERO) ? 0 : $urandom_range(1023);
    foreach (slot_of_pos[p])
    if (slot_of_pos[p] >= 0) towers[slot_of_pos[p]/48][slot_of_pos[p]%48] = image[p];
  endfunction
endclass

class bcp_link_driver;
  virtual bcp_dut_if vif;
  bcp_tower_gen towers;
  bcp_link_word queue[12][$];
  int skew[12];
  int skew_cap[12];
  int gap_per_mille[12];
  int header_shift[12];
  int stopped[12];
  bcp_fault_e fault[12];
  int fault_value[12];
  bit enabled = 1;
  int unsigned frames_sent;
  bit trace;

  function new(virtual bcp_dut_if vif);
    this.vif = vif;
    towers   = new();
    foreach (skew[i]) begin
      skew[i] = 0;
      skew_cap[i] = 0;
      gap_per_mille[i] = 0;
      fault[i] = FAULT_NONE;
    end
  endfunction

  // a link can only move earlier by dropping frames it has not started, because it never runs faster
  // than one word a cycle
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
    foreach (queue[i]) queue[i].delete();
  endfunction

  static function void build_frame(int unsigned header, bit [9:0] slots[48],
                                   output bcp_word_t words[10]);
    words[0] = header;
    for (int w = 1; w <= 8; w++) begin
      words[w] = 0;
      for (int j = 0; j < 6; j++) words[w][10*j+:10] = slots[6*(w-1)+j];
    end
    words[9] = 0;
    words[9][31:0] = bcp_crc9(words);
  endfunction

  // frames of one nominal crossing, queued behind whatever the link still has to send
  function void add_crossing(bcp_nominal n);
    bit [9:0] image[12][48];
    if (!enabled) return;
    towers.fill(image);
    for (int link = 0; link < 12; link++) begin
      bcp_word_t words[10];
      bit [9:0] slots[48];
      int sof_word = 0;
      bit sof_missing = 0;
      int unsigned header;
      if (stopped[link] > 0) begin
        stopped[link]--;
        continue;
      end
      foreach (slots[j]) slots[j] = image[link][j];
      if (fault[link] == FAULT_REPEAT_HEADER) header_shift[link]--;
      header = bcp_bunch_add(n.bunch, header_shift[link]);
      if (fault[link] == FAULT_WRONG_BUNCH)
        header = bcp_bunch_add(header, fault_value[link] == 0 ? 7 : fault_value[link]);
      build_frame(header, slots, words);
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
        $display(
            "link %0d: %s (%0d) on the frame of bunch %0d, header %0d",
            link,
            fault[link].name(),
            fault_value[link],
            n.bunch,
            header
        );
      fault[link] = FAULT_NONE;
    end
  endfunction

  // one cycle of every link; a gap is taken only while the link stays within its skew cap
  function void drive(longint unsigned now, output bcp_word_t data[12], output bit [11:0] valid,
                      output bit [11:0] sof);
    bit [767:0] bus = '0;
    valid = 0;
    sof   = 0;
    for (int link = 0; link < 12; link++) begin
      data[link] = 0;
      if (queue[link].size() == 0) continue;
      if (queue[link][0].earliest > now) continue;
      if (gap_per_mille[link] > 0 && now + 1 - queue[link][0].earliest <= skew_cap[link] - skew[link] &&
          $urandom_range(
              999
          ) < gap_per_mille[link])
        continue;
      data[link] = queue[link][0].data;
      valid[link] = 1;
      sof[link] = queue[link][0].sof;
      bus[64*link+:64] = data[link];
      void'(queue[link].pop_front());
    end
    vif.s_link_data  <= bus;
    vif.s_link_valid <= valid;
    vif.s_link_sof   <= sof;
  endfunction

  function void idle();
    vif.s_link_data  <= '0;
    vif.s_link_valid <= '0;
    vif.s_link_sof   <= '0;
  endfunction
endclass
