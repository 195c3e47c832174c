// what one crossing's jet frame showed, for coverage and the directed tests
class bcp_jet_info;
  int unsigned seq;
  int unsigned bunch;
  bit token;
  bit set_hit[8];
  bit size_hit[8][2];
  bit bin_hit[25];
  int ex_sign, ey_sign;
  bit overflow;
  int jets;
  int rows_with_towers;
  int unsigned cases[string];

  function void count(string name, int unsigned n = 1);
    if (cases.exists(name)) cases[name] += n;
    else cases[name] = n;
  endfunction
endclass

class bcp_jet_model;

  static function string jet_text(bit [31:0] jet);
    if (jet[29:22] == 0) return "none";
    return $sformatf(
        "(p %0d, e %0d) et %0d hits %02h sat %0d err %0d",
        jet[3:0],
        jet[6:4],
        jet[21:7],
        jet[29:22],
        jet[30],
        jet[31]
    );
  endfunction

  static function string energy_text(bcp_word_t word);
    int ex = int'(signed'(word[37:18]));
    int ey = int'(signed'(word[57:38]));
    return $sformatf("ET %0d Ex %0d Ey %0d sat %0d", word[17:0], ex, ey, word[58]);
  endfunction

  static function bit [31:0] jet_of(bcp_word_t frame[10], int i);
    return frame[2+i/2][32*(i%2)+:32];
  endfunction

  // the jet frame of one crossing from its corrected and raw images and the tables active for it
  function bcp_jet_info compute(bcp_tables t, int unsigned bunch, int unsigned seq,
                                bit [9:0] image[418], bit [9:0] raw[418], bit fed_by_zeroed[418],
                                bit [11:0] zeroed, output bcp_word_t frame[10]);
    bcp_jet_info info = new();
    int unsigned roi[-1:16][-1:8], rroi[-1:16][-1:8];
    bit local_max[16][8];
    int unsigned jet_et[16][8];
    bit sat[16][8], link_err[16][8];
    bit [7:0] hits[16][8];
    int unsigned mult[8];
    int group_jet[32];
    int order[$];
    int unsigned row[16];
    int unsigned et = 0;
    longint sum_x = 0, sum_y = 0;
    longint ex, ey;
    bit energy_sat = 0;
    info.seq   = seq;
    info.bunch = bunch;

    bcp_rt_model::window_roi(image, roi);
    bcp_rt_model::window_roi(raw, rroi);
    bcp_rt_model::local_maxima(rroi, local_max);

    // jet windows and their hits
    foreach (mult[j]) mult[j] = 0;
    for (int p = 0; p < 16; p++)
    for (int e = 0; e < 8; e++) begin
      int bin = t.col_bin[e];
      bit core_sat = 0, ring_sat = 0;
      jet_et[p][e] = 0;
      sat[p][e] = 0;
      link_err[p][e] = 0;
      for (int dp = -1; dp <= 2; dp++)
      for (int de = -1; de <= 2; de++)
      for (int layer = 0; layer < 2; layer++) begin
        int pos = bcp_rt_model::env_pos(layer, p + 1 + dp, e + 1 + de);
        bit in_core = dp >= 0 && dp <= 1 && de >= 0 && de <= 1;
        jet_et[p][e] += image[pos];
        if (image[pos] == 1023) begin
          sat[p][e] = 1;
          if (in_core) core_sat = 1;
          else ring_sat = 1;
        end
        if (fed_by_zeroed[pos]) link_err[p][e] = 1;
      end
      hits[p][e] = 0;
      for (int j = 0; j < 8; j++) begin
        int unsigned compared = t.jet_size[j] ? roi[p][e] : jet_et[p][e];
        bit pass = sat[p][e] || compared > t.jet_thr[j][bin];
        if (pass && local_max[p][e]) begin
          hits[p][e][j] = 1;
          if (mult[j] < 7) mult[j]++;
          info.set_hit[j] = 1;
          info.size_hit[j][t.jet_size[j]] = 1;
          info.bin_hit[bin] = 1;
          if (!sat[p][e] && compared == t.jet_thr[j][bin] + 1) info.count("threshold_edge");
        end else if (local_max[p][e] && !sat[p][e] && compared == t.jet_thr[j][bin])
          info.count("threshold_equal");
      end
      if (hits[p][e] != 0) begin
        if (core_sat) info.count("sat_core");
        if (ring_sat && !core_sat) info.count("sat_ring_only");
        if (link_err[p][e]) info.count("link_error");
        if (hits[p][e] != 8'hFF && !sat[p][e]) info.count("partial_hits");
      end
    end

    // one jet per group at most
    for (int g = 0; g < 32; g++) begin
      int i = g % 8;
      int j = g / 8;
      group_jet[g] = -1;
      for (int dp = 0; dp < 2; dp++)
      for (int de = 0; de < 2; de++)
      if (hits[2*i+dp][2*j+de] != 0) begin
        if (group_jet[g] >= 0) bcp_error($sformatf("jet model: two jets in group %0d", g));
        group_jet[g] = (2 * i + dp) * 8 + 2 * j + de;
      end
      if (group_jet[g] >= 0) order.push_back(g);
    end
    info.jets = order.size();
    info.overflow = order.size() > 8;
    count_plateaus(rroi, hits, group_jet, info);
    count_edge_plateaus(rroi, local_max, info);

    // largest key first, the lower group first among equals
    for (int a = 1; a < order.size(); a++) begin
      int g = order[a];
      int b = a - 1;
      while (b >= 0 && jet_key(
          order[b], group_jet, jet_et, sat
      ) < jet_key(
          g, group_jet, jet_et, sat
      )) begin
        order[b+1] = order[b];
        b--;
      end
      order[b+1] = g;
    end
    for (int a = 1; a < order.size(); a++)
    if (jet_key(order[a], group_jet, jet_et, sat) == jet_key(order[a-1], group_jet, jet_et, sat))
      info.count("key_tie");

    // energy sums over the core towers that pass their noise cut
    for (int p = 0; p < 16; p++) begin
      row[p] = 0;
      for (int e = 0; e < 8; e++) begin
        int bin = t.col_bin[e];
        for (int layer = 0; layer < 2; layer++) begin
          int unsigned tower = image[bcp_rt_model::env_pos(layer, p+1, e+1)];
          int unsigned cut = layer ? t.noise_had[bin] : t.noise_em[bin];
          if (tower == 1023) energy_sat = 1;
          if (tower >= cut) row[p] += tower;
          if (tower > 0 && tower == cut) info.count(layer ? "had_at_cut" : "em_at_cut");
          if (tower + 1 == cut) info.count(layer ? "had_below_cut" : "em_below_cut");
          if (cut == 1023 && tower == 1023) info.count("cut_1023_counted");
          if (cut == 0 && tower == 0) info.count("cut_0");
          if (cut == 1 && tower == 1) info.count("cut_1_counted");
        end
      end
      et += row[p];
      sum_x += longint'(t.weight_cos[p]) * longint'(row[p]);
      sum_y += longint'(t.weight_sin[p]) * longint'(row[p]);
      if (row[p] >= 8192 && (t.weight_cos[p] < 0 || t.weight_sin[p] < 0))
        info.count("negative_weight_big_row");
      if (row[p] > 0) info.rows_with_towers++;
    end
    ex = sum_x >>> 10;
    ey = sum_y >>> 10;
    if (sum_x < 0 && sum_x % 1024 != 0) info.count("floor_below_zero");
    if (sum_y < 0 && sum_y % 1024 != 0) info.count("floor_below_zero");
    if (ex < -(1 << 19) || ex >= (1 << 19) || ey < -(1 << 19) || ey >= (1 << 19))
      bcp_error($sformatf("jet model: Ex %0d or Ey %0d beyond 20 bits", ex, ey));
    info.ex_sign = ex < 0 ? -1 : ex > 0;
    info.ey_sign = ey < 0 ? -1 : ey > 0;
    if (energy_sat) info.count("energy_sat");
    if (ex == -523776 || ey == -523776) info.count("sum_most_negative");
    if (ex == 523520 || ey == 523520) info.count("sum_most_positive");

    // the frame
    foreach (frame[w]) frame[w] = 0;
    frame[0][11:0] = bunch;
    for (int j = 0; j < 8; j++) frame[0][12+3*j+:3] = mult[j];
    frame[0][36] = order.size() > 8;
    frame[0][48:37] = zeroed;
    frame[0][63:56] = 8'h1E;
    frame[1][17:0] = et;
    frame[1][37:18] = ex[19:0];
    frame[1][57:38] = ey[19:0];
    frame[1][58] = energy_sat;
    for (int n = 0; n < 8 && n < order.size(); n++) begin
      int w = group_jet[order[n]];
      int p = w / 8;
      int e = w % 8;
      bit [31:0] jet = 0;
      jet[3:0] = p;
      jet[6:4] = e;
      jet[21:7] = sat[p][e] ? 15'h7FFF : jet_et[p][e];
      jet[29:22] = hits[p][e];
      jet[30] = sat[p][e];
      jet[31] = link_err[p][e];
      frame[2+n/2][32*(n%2)+:32] = jet;
      if (sat[p][e]) begin
        info.count("reported_saturated");
        if (!energy_sat) info.count("saturated_without_energy_sat");
      end else if (jet_et[p][e] >= 32000) info.count("reported_above_32000");
    end
    if (order.size() >= 8) info.count("eight_or_more");
    if (order.size() > 8) info.count("overflow");
    frame[9][31:0] = bcp_crc9(frame);
    return info;
  endfunction

  static function int unsigned jet_key(int g, int group_jet[32], int unsigned jet_et[16][8],
                                       bit sat[16][8]);
    int p = group_jet[g] / 8;
    int e = group_jet[g] % 8;
    return sat[p][e] ? 32767 : jet_et[p][e];
  endfunction

  // a plateau whose maximum lies in the neighbor window past the core edge gives no jet here
  static function void count_edge_plateaus(int unsigned roi[-1:16][-1:8], bit local_max[16][8],
                                           bcp_jet_info info);
    for (int p = 0; p < 16; p++)
    for (int e = 0; e < 8; e++) begin
      bit top = 1;
      bit outside_tie = (p == 15 && (roi[16][e-1] == roi[p][e] || roi[16][e] == roi[p][e] ||
                                     roi[16][e+1] == roi[p][e])) || (e == 7 && roi[p][8] == roi[p][e]);
      if (local_max[p][e] || roi[p][e] == 0 || !outside_tie) continue;
      for (int dp = -1; dp <= 1; dp++)
      for (int de = -1; de <= 1; de++) if (roi[p+dp][e+de] > roi[p][e]) top = 0;
      if (top) info.count("plateau_max_outside");
    end
  endfunction

  // jets next to windows of equal roi, and jets as close as the declustering lets them be
  static function void count_plateaus(int unsigned roi[-1:16][-1:8], bit [7:0] hits[16][8],
                                      int group_jet[32], bcp_jet_info info);
    for (int p = 0; p < 16; p++)
    for (int e = 0; e < 8; e++) begin
      if (hits[p][e] == 0 || roi[p][e] == 0) continue;
      for (int dp = -1; dp <= 1; dp++)
      for (int de = -1; de <= 1; de++) begin
        int np = p + dp;
        int ne = e + de;
        if (dp == 0 && de == 0) continue;
        if (roi[np][ne] != roi[p][e]) continue;
        if (np < 0 || np > 15 || ne < 0 || ne > 7) info.count("tie_outside_core");
        else if (np / 2 != p / 2 || ne / 2 != e / 2) info.count("tie_across_groups");
        else info.count("tie_in_group");
        if (dp != 0 && de != 0) info.count(dp == -de ? "tie_anti_diagonal" : "tie_diagonal");
      end
    end
    for (int a = 0; a < 32; a++)
    for (int b = a + 1; b < 32; b++) begin
      int dp, de;
      if (group_jet[a] < 0 || group_jet[b] < 0) continue;
      dp = group_jet[a] / 8 - group_jet[b] / 8;
      de = group_jet[a] % 8 - group_jet[b] % 8;
      if (dp < 0) dp = -dp;
      if (de < 0) de = -de;
      if (dp <= 2 && de <= 2 && (dp == 2 || de == 2)) info.count("jets_two_apart");
    end
  endfunction
endclass
