`include "bcp_defines.vh"

package tower_map_model_pkg;

  localparam int NUM_LINKS = `BCP_NUM_LINKS;
  localparam int NUM_SLOTS = `BCP_NUM_SLOTS;
  localparam int NUM_POS = `BCP_NUM_POS;
  localparam int SLOTS_PER_LINK = `BCP_SLOTS_PER_LINK;
  localparam int TOWERS = `BCP_TOWERS_PER_WORD;
  localparam int PHI_ROWS = `BCP_ENV_PHI;
  localparam int ETA_COLUMNS = `BCP_ENV_ETA;

  // status byte bits
  localparam int PRESENT = 0;
  localparam int CRC_OK = 1;
  localparam int BCN_OK = 2;
  localparam int UNDERFLOW = 3;
  localparam int MISSING = 4;
  localparam int DROPPED = 5;
  localparam int RESTART = 6;

  // byte addresses of the mapper registers
  localparam int ADDR_SLOT = 'h04000;
  localparam int ADDR_MASK = 'h05000;
  localparam int ADDR_VERSION = 'h05100;
  localparam int ADDR_PROBATION = 'h05104;

  function automatic int position_of(int phi, int eta, int layer);
    return (layer * PHI_ROWS + phi) * ETA_COLUMNS + eta;
  endfunction

  function automatic bit [31:0] slot_word(bit enable, int phi, int eta, int layer);
    bit [31:0] word;
    word = 0;
    word[0] = enable;
    word[5:1] = phi;
    word[9:6] = eta;
    word[10] = layer;
    return word;
  endfunction

  function automatic bit [31:0] slot_word_for(bit enable, int pos);
    int layer = pos / (PHI_ROWS * ETA_COLUMNS);
    int plane = pos % (PHI_ROWS * ETA_COLUMNS);
    return slot_word(enable, plane / ETA_COLUMNS, plane % ETA_COLUMNS, layer);
  endfunction

  // one released crossing and what the mapper must make of it
  class crossing;
    bit [63:0] words[10][NUM_LINKS];
    bit [7:0] status[NUM_LINKS];
    int unsigned bunch;
    int unsigned seq;
    bit token;
    longint unsigned row_due;
    longint unsigned image_due;

    bit [NUM_LINKS-1:0] zeroed;
    bit [NUM_SLOTS-1:0] enable;
    bit [7:0] version;
    bit [`BCP_IMAGE_W-1:0] towers;
    bit [NUM_POS-1:0] link_err;
    bit [NUM_POS-1:0] live;
    int source[NUM_POS];
    bit masked[NUM_POS];
  endclass

  // the mapper as the interface specification describes it
  class map_model;
    bit shadow_enable[NUM_SLOTS];
    bit [31:0] shadow_entry[NUM_SLOTS];
    bit shadow_mask[NUM_POS];
    bit active_enable[NUM_SLOTS];
    bit [31:0] active_entry[NUM_SLOTS];
    bit active_mask[NUM_POS];
    int active_source[NUM_POS];
    int probation[NUM_LINKS];
    int unsigned version;

    function new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < NUM_SLOTS; s++) begin
        shadow_enable[s] = s < NUM_POS;
        shadow_entry[s]  = s < NUM_POS ? slot_word_for(1'b1, s) : 32'd0;
      end
      foreach (shadow_mask[p]) shadow_mask[p] = 0;
      foreach (probation[i]) probation[i] = 2;
      version = 0;
      copy_tables();
    endfunction

    function int entry_position(bit [31:0] word);
      return position_of(word[5:1], word[9:6], word[10]);
    endfunction

    // SLOT write: 1 when refused
    function bit write_slot(int slot, bit [31:0] data);
      int pos;
      data = data & 32'h7FF;
      if (data[0]) begin
        if (data[5:1] >= PHI_ROWS || data[9:6] >= ETA_COLUMNS) return 1;
        pos = entry_position(data);
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (s != slot && shadow_enable[s] && entry_position(shadow_entry[s]) == pos) return 1;
        end
      end
      shadow_enable[slot] = data[0];
      shadow_entry[slot]  = data;
      return 0;
    endfunction

    function bit [31:0] read_slot(int slot);
      return shadow_entry[slot] | shadow_enable[slot];
    endfunction

    function void write_mask(int k, bit [31:0] data);
      for (int b = 0; b < 32; b++) if (32 * k + b < NUM_POS) shadow_mask[32*k+b] = data[b];
    endfunction

    function bit [31:0] read_mask(int k);
      bit [31:0] word = 0;
      for (int b = 0; b < 32; b++) if (32 * k + b < NUM_POS) word[b] = shadow_mask[32*k+b];
      return word;
    endfunction

    function bit [31:0] read_probation();
      bit [31:0] word = 0;
      for (int i = 0; i < NUM_LINKS; i++) word[i] = probation[i] > 0;
      return word;
    endfunction

    function int slot_of_position(int pos);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (shadow_enable[s] && entry_position(shadow_entry[s]) == pos) return s;
      end
      return -1;
    endfunction

    function void copy_tables();
      active_enable = shadow_enable;
      active_entry  = shadow_entry;
      active_mask   = shadow_mask;
      foreach (active_source[p]) active_source[p] = -1;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (active_enable[s]) active_source[entry_position(active_entry[s])] = s;
      end
    endfunction

    function void commit();
      copy_tables();
      version = (version + 1) % 256;
    endfunction

    // probation rule, applied at the release of every crossing
    function bit [NUM_LINKS-1:0] release_links(bit [7:0] status[NUM_LINKS]);
      bit [NUM_LINKS-1:0] zeroed;
      bit clean;
      for (int i = 0; i < NUM_LINKS; i++) begin
        if (status[i][RESTART]) probation[i] = 2;
        clean = status[i][PRESENT] && status[i][CRC_OK] && status[i][BCN_OK] &&
            !status[i][UNDERFLOW];
        if (clean && probation[i] == 0) begin
          zeroed[i] = 0;
        end else begin
          zeroed[i] = 1;
          if (clean) probation[i]--;
        end
      end
      return zeroed;
    endfunction

    // fills in the expected row and image; the tables must already be switched for a token
    function void predict(crossing x);
      int slot;
      int link;
      int offset;
      x.zeroed = release_links(x.status);
      for (int s = 0; s < NUM_SLOTS; s++) x.enable[s] = active_enable[s];
      x.version  = version;
      x.towers   = '0;
      x.link_err = '0;
      x.live     = '0;
      for (int p = 0; p < NUM_POS; p++) begin
        slot = active_source[p];
        x.source[p] = slot;
        x.masked[p] = active_mask[p];
        if (slot < 0 || active_mask[p]) continue;
        link   = slot / SLOTS_PER_LINK;
        offset = slot % SLOTS_PER_LINK;
        if (x.zeroed[link]) begin
          x.link_err[p] = 1;
        end else begin
          x.towers[p*10+:10] = x.words[1+offset/TOWERS][link][(offset%TOWERS)*10+:10];
        end
        // live: fed by an enabled slot, unmasked, and the slot's link not zeroed
        x.live[p] = !x.zeroed[link];
      end
    endfunction
  endclass

endpackage
