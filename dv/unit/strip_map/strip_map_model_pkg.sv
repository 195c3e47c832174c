`include "bcp_defines.vh"

package strip_map_model_pkg;

  localparam int NUM_LINKS = `BCP_NUM_STRIP_LINKS;
  localparam int NUM_GROUPS = `BCP_NUM_STRIP_GROUPS;
  localparam int GROUPS_PER_LINK = `BCP_GROUPS_PER_LINK;
  localparam int NUM_POS = `BCP_NUM_STRIP_POS;
  localparam int PHI_ROWS = `BCP_STRIP_POS_PHI;
  localparam int ETA_COLUMNS = `BCP_STRIP_POS_ETA;
  localparam int IMAGE_W = `BCP_STRIP_IMAGE_W;

  // status byte bits
  localparam int PRESENT = 0;
  localparam int CRC_OK = 1;
  localparam int BCN_OK = 2;
  localparam int UNDERFLOW = 3;
  localparam int MISSING = 4;
  localparam int DROPPED = 5;
  localparam int RESTART = 6;

  localparam bit [7:0] STATUS_CLEAN = 8'h07;

  // byte addresses of the strip mapper registers
  localparam int ADDR_GROUP = 'h06000;
  localparam int ADDR_PROBATION = 'h06400;

  // outcome of a STRIP_GROUP write
  typedef enum int {
    ACCEPTED_ENABLED,
    ACCEPTED_SAME_POSITION,
    ACCEPTED_DISABLED,
    REFUSED_HIGH_BITS,
    REFUSED_PHI,
    REFUSED_ETA,
    REFUSED_FED
  } write_outcome_t;

  // why a position reads what it reads
  typedef enum int {
    KEPT,
    NO_SOURCE,
    LINK_DISABLED,
    LINK_ZEROED,
    EM_MASKED
  } position_cause_t;

  function automatic bit refused(write_outcome_t outcome);
    return outcome >= REFUSED_HIGH_BITS;
  endfunction

  function automatic int position_of(int phi, int eta);
    return phi * ETA_COLUMNS + eta;
  endfunction

  function automatic bit [31:0] group_word(bit enable, int phi, int eta);
    bit [31:0] word;
    word = 0;
    word[0] = enable;
    word[5:1] = phi;
    word[9:6] = eta;
    return word;
  endfunction

  function automatic bit [31:0] group_word_for(bit enable, int pos);
    return group_word(enable, pos / ETA_COLUMNS, pos % ETA_COLUMNS);
  endfunction

  // word and bit offset of group n of a link
  function automatic int group_word_index(int n);
    return 1 + n / 2;
  endfunction

  function automatic int group_bit_offset(int n);
    return 32 * (n % 2);
  endfunction

  // one released crossing and what the mapper must make of it
  class crossing;
    bit [63:0] words[10][NUM_LINKS];
    bit [7:0] status[NUM_LINKS];
    bit [NUM_LINKS-1:0] enable;
    bit [NUM_POS-1:0] em_mask;
    bit token;
    int unsigned number;
    longint unsigned row_due;
    longint unsigned image_due;

    bit [NUM_LINKS-1:0] zeroed;
    bit [NUM_GROUPS-1:0] row_enable;
    bit [7:0] version;
    bit [IMAGE_W-1:0] strips;
    bit [NUM_POS-1:0] link_error;
    int source[NUM_POS];
    position_cause_t cause[NUM_POS];
  endclass

  // the strip mapper as the interface specification describes it
  class map_model;
    bit [9:0] shadow_entry[NUM_GROUPS];
    bit [9:0] active_entry[NUM_GROUPS];
    int active_source[NUM_POS];
    int probation[NUM_LINKS];
    int unsigned version;

    function new();
      reset();
    endfunction

    function void reset();
      for (int g = 0; g < NUM_GROUPS; g++) begin
        shadow_entry[g] = g < NUM_POS ? 10'(group_word_for(1'b1, g)) : 10'd0;
      end
      foreach (probation[j]) probation[j] = 2;
      version = 0;
      copy_tables();
    endfunction

    function int entry_position(bit [9:0] entry);
      return position_of(entry[5:1], entry[9:6]);
    endfunction

    // the enabled group that feeds a position of the shadow table, found by a scan
    function int group_of_position(int pos);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (shadow_entry[g][0] && entry_position(shadow_entry[g]) == pos) return g;
      end
      return -1;
    endfunction

    function write_outcome_t write_group(int g, bit [31:0] data);
      int pos;
      int owner;
      if (data[31:10] != 0) return REFUSED_HIGH_BITS;
      if (!data[0]) begin
        shadow_entry[g] = data[9:0];
        return ACCEPTED_DISABLED;
      end
      if (data[5:1] >= PHI_ROWS) return REFUSED_PHI;
      if (data[9:6] >= ETA_COLUMNS) return REFUSED_ETA;
      pos = position_of(data[5:1], data[9:6]);
      for (int other = 0; other < NUM_GROUPS; other++) begin
        if (other != g && shadow_entry[other][0] && entry_position(shadow_entry[other]) == pos)
          return REFUSED_FED;
      end
      owner = group_of_position(pos);
      shadow_entry[g] = data[9:0];
      return owner == g ? ACCEPTED_SAME_POSITION : ACCEPTED_ENABLED;
    endfunction

    function bit [31:0] read_group(int g);
      return {22'd0, shadow_entry[g]};
    endfunction

    function bit [31:0] read_probation();
      bit [31:0] word = 0;
      for (int j = 0; j < NUM_LINKS; j++) word[j] = probation[j] > 0;
      return word;
    endfunction

    function void copy_tables();
      active_entry = shadow_entry;
      foreach (active_source[q]) active_source[q] = -1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (active_entry[g][0]) active_source[entry_position(active_entry[g])] = g;
      end
    endfunction

    function void commit();
      copy_tables();
      version = (version + 1) % 256;
    endfunction

    // probation rule at the release of a crossing, for the enabled links only
    function bit [NUM_LINKS-1:0] release_links(bit [7:0] status[NUM_LINKS],
                                               bit [NUM_LINKS-1:0] enable);
      bit [NUM_LINKS-1:0] zeroed;
      bit clean;
      for (int j = 0; j < NUM_LINKS; j++) begin
        zeroed[j] = 0;
        if (!enable[j]) begin
          probation[j] = 2;
          continue;
        end
        if (status[j][RESTART]) probation[j] = 2;
        clean = status[j][PRESENT] && status[j][CRC_OK] && status[j][BCN_OK] &&
            !status[j][UNDERFLOW];
        if (clean && probation[j] == 0) continue;
        zeroed[j] = 1;
        if (clean) probation[j]--;
      end
      return zeroed;
    endfunction

    // fills in the expected row and image; the tables must already be switched for a token
    function void predict(crossing x);
      int g;
      int link;
      int n;
      x.zeroed = release_links(x.status, x.enable);
      for (int gg = 0; gg < NUM_GROUPS; gg++)
      x.row_enable[gg] = active_entry[gg][0] && x.enable[gg/GROUPS_PER_LINK];
      x.version = version;
      x.strips = '0;
      x.link_error = '0;
      for (int q = 0; q < NUM_POS; q++) begin
        g = active_source[q];
        x.source[q] = g;
        if (g < 0) begin
          x.cause[q] = NO_SOURCE;
          continue;
        end
        link = g / GROUPS_PER_LINK;
        n = g % GROUPS_PER_LINK;
        x.link_error[q] = x.enable[link] && x.zeroed[link] && !x.em_mask[q];
        if (!x.enable[link]) x.cause[q] = LINK_DISABLED;
        else if (x.zeroed[link]) x.cause[q] = LINK_ZEROED;
        else if (x.em_mask[q]) x.cause[q] = EM_MASKED;
        else x.cause[q] = KEPT;
        if (x.cause[q] == KEPT)
          x.strips[32*q+:32] = x.words[group_word_index(n)][link][group_bit_offset(n)+:32];
      end
    endfunction
  endclass

endpackage
