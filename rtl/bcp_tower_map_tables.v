`include "bcp_defines.vh"

module bcp_tower_map_tables #(
    parameter NUM_POS = `BCP_NUM_POS
) (
    input wire clk,
    input wire rst_n,

    input  wire                          commit_copy,
    input  wire [  2*`BCP_NUM_LINKS-1:0] probation,
    output wire [    `BCP_NUM_SLOTS-1:0] active_enable,
    output wire [        10*NUM_POS-1:0] active_sel,
    output wire [           NUM_POS-1:0] active_mask,
    output wire [`BCP_MAP_VERSION_W-1:0] version,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam NUM_SLOTS = `BCP_NUM_SLOTS;
  localparam NUM_LINKS = `BCP_NUM_LINKS;
  localparam SLOTS_PER_LINK = `BCP_SLOTS_PER_LINK;
  localparam TOWERS = `BCP_TOWERS_PER_WORD;
  localparam DATA_W = `BCP_REG_DATA_W;
  localparam ADDR_W = `BCP_REG_ADDR_W;

  // selector entry: tower word minus one, then lane (link * 6 + tower)
  localparam SEL_W = 10;
  localparam [SEL_W-1:0] SEL_NONE = 10'h3FF;

  // slot entry as stored: layer, eta, phi (the enable bit is kept apart)
  localparam ENTRY_W = 10;
  localparam POS_W = 10;

  localparam [`BCP_AXIL_ADDR_W-1:0] BYTE_SLOT = `BCP_ADDR_MAP_SLOT_BASE;
  localparam [`BCP_AXIL_ADDR_W-1:0] BYTE_MASK = `BCP_ADDR_MAP_MASK_BASE;
  localparam [`BCP_AXIL_ADDR_W-1:0] BYTE_VERSION = `BCP_ADDR_MAP_VERSION;
  localparam [`BCP_AXIL_ADDR_W-1:0] BYTE_PROBATION = `BCP_ADDR_MAP_PROBATION;
  localparam [ADDR_W-1:0] ADDR_SLOT = BYTE_SLOT[`BCP_AXIL_ADDR_W-1:2];
  localparam [ADDR_W-1:0] ADDR_MASK = BYTE_MASK[`BCP_AXIL_ADDR_W-1:2];
  localparam [ADDR_W-1:0] ADDR_VERSION = BYTE_VERSION[`BCP_AXIL_ADDR_W-1:2];
  localparam [ADDR_W-1:0] ADDR_PROBATION = BYTE_PROBATION[`BCP_AXIL_ADDR_W-1:2];
  localparam MASK_WORDS = `BCP_MAP_MASK_WORDS;
  localparam MASK_READ_W = 16 * DATA_W;

  // reset tables, evaluated only at elaboration
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator coverage_off */
  function [SEL_W*NUM_POS-1:0] selector_reset;
    input unused;
    integer pos;
    integer value;
    begin
      selector_reset = {SEL_W * NUM_POS{1'b0}};
      for (pos = 0; pos < NUM_POS; pos = pos + 1) begin
        value = ((pos % SLOTS_PER_LINK) / TOWERS) * 128 + (pos / SLOTS_PER_LINK) * TOWERS +
            pos % TOWERS;
        selector_reset[pos*SEL_W+:SEL_W] = value[SEL_W-1:0];
      end
    end
  endfunction

  function [ENTRY_W*NUM_SLOTS-1:0] entry_reset;
    input unused;
    integer slot;
    integer plane;
    integer value;
    begin
      entry_reset = {ENTRY_W * NUM_SLOTS{1'b0}};
      for (slot = 0; slot < NUM_POS; slot = slot + 1) begin
        plane = slot % (`BCP_ENV_PHI * `BCP_ENV_ETA);
        value = (slot / (`BCP_ENV_PHI * `BCP_ENV_ETA)) * 512 + (plane % `BCP_ENV_ETA) * 32 +
            plane / `BCP_ENV_ETA;
        entry_reset[slot*ENTRY_W+:ENTRY_W] = value[ENTRY_W-1:0];
      end
    end
  endfunction

  /* verilator coverage_on */
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [SEL_W*NUM_POS-1:0] SELECTOR_RESET = selector_reset(1'b0);
  localparam [ENTRY_W*NUM_SLOTS-1:0] ENTRY_RESET = entry_reset(1'b0);
  localparam [NUM_SLOTS-1:0] ENABLE_RESET = {{(NUM_SLOTS - NUM_POS) {1'b0}}, {NUM_POS{1'b1}}};

  integer                          link;
  integer                          word;
  integer                          bit_index;
  integer                          link_index;

  // shadow and active tables
  reg     [ ENTRY_W*NUM_SLOTS-1:0] entry_reg;
  reg     [         NUM_SLOTS-1:0] shadow_enable_reg;
  reg     [     SEL_W*NUM_POS-1:0] shadow_sel_reg;
  reg     [           NUM_POS-1:0] shadow_mask_reg;
  reg     [         NUM_SLOTS-1:0] active_enable_reg;
  reg     [     SEL_W*NUM_POS-1:0] active_sel_reg;
  reg     [           NUM_POS-1:0] active_mask_reg;
  reg     [`BCP_MAP_VERSION_W-1:0] version_reg;

  // request
  wire                             request;
  reg                              busy_reg;
  reg                              stage1_reg;
  reg                              stage2_reg;
  reg                              stage3_reg;
  reg                              stage4_reg;
  reg                              write_reg;
  reg     [            ADDR_W-1:0] addr_reg;
  reg     [            DATA_W-1:0] wdata_reg;

  // decode, stage 1
  wire    [                   9:0] slot;
  wire    [      ENTRY_W*1024-1:0] entry_read;
  wire    [                1023:0] enable_read;
  wire                             is_slot;
  wire                             is_mask;
  wire                             is_version;
  wire                             is_probation;
  wire    [                   3:0] mask_word;
  wire                             new_enable;
  wire    [        `BCP_PHI_W-1:0] new_phi;
  wire    [        `BCP_ETA_W-1:0] new_eta;
  wire                             new_layer;
  reg     [                   3:0] slot_link;
  reg     [                   5:0] slot_offset;
  reg                              is_slot_reg;
  reg                              is_mask_reg;
  reg                              is_version_reg;
  reg                              is_probation_reg;
  reg     [                   9:0] slot_reg;
  reg     [                   3:0] slot_link_reg;
  reg     [                   5:0] slot_offset_reg;
  reg     [           ENTRY_W-1:0] old_entry_reg;
  reg                              old_enable_reg;
  reg     [                   5:0] old_row_reg;
  reg     [                   5:0] new_row_reg;
  reg                              in_range_reg;
  reg     [            DATA_W-1:0] mask_rdata_reg;

  // position and selector entry, stage 2
  reg     [                   2:0] slot_word;
  reg     [                   2:0] slot_tower;
  reg     [             POS_W-1:0] new_pos_reg;
  reg     [             POS_W-1:0] old_pos_reg;
  reg     [             SEL_W-1:0] self_sel_reg;

  // occupant, stage 3
  reg     [             SEL_W-1:0] occupant_reg;
  wire    [        SEL_W*1024-1:0] sel_read;

  // apply and answer
  wire                             slot_apply;
  wire                             refuse;
  reg     [           NUM_POS-1:0] mask_next;
  wire    [       MASK_READ_W-1:0] mask_read;
  reg                              answer;
  reg                              answer_err;
  reg     [            DATA_W-1:0] answer_rdata;
  reg                              ack_reg;
  reg                              err_reg;
  reg     [            DATA_W-1:0] rdata_reg;

  assign request = s_reg_sel && (s_reg_write || s_reg_read) && !busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= 1'b0;
      stage1_reg <= 1'b0;
      stage2_reg <= 1'b0;
      stage3_reg <= 1'b0;
      stage4_reg <= 1'b0;
    end else begin
      if (request) begin
        busy_reg <= 1'b1;
      end else if (answer) begin
        busy_reg <= 1'b0;
      end
      stage1_reg <= request;
      stage2_reg <= stage1_reg;
      stage3_reg <= stage2_reg && is_slot_reg && write_reg;
      stage4_reg <= stage3_reg;
    end
  end

  always @(posedge clk) begin
    if (request) begin
      write_reg <= s_reg_write;
      addr_reg  <= s_reg_addr;
      wdata_reg <= s_reg_wdata;
    end
  end

  // address decode and old entry
  assign slot = addr_reg[9:0];

  // reads are padded to a power of two so that every index value is defined
  assign entry_read = {{(ENTRY_W * (1024 - NUM_SLOTS)) {1'b0}}, entry_reg};
  assign enable_read = {{(1024 - NUM_SLOTS) {1'b0}}, shadow_enable_reg};
  assign is_slot = addr_reg[ADDR_W-1:10] == ADDR_SLOT[ADDR_W-1:10] && slot < NUM_SLOTS;
  assign is_mask = addr_reg[ADDR_W-1:4] == ADDR_MASK[ADDR_W-1:4] && addr_reg[3:0] < MASK_WORDS;
  assign is_version = addr_reg == ADDR_VERSION;
  assign is_probation = addr_reg == ADDR_PROBATION;
  assign mask_word = addr_reg[3:0];

  assign new_enable = wdata_reg[0];
  assign new_phi = wdata_reg[5:1];
  assign new_eta = wdata_reg[9:6];
  assign new_layer = wdata_reg[10];

  always @(*) begin
    slot_link   = 4'd0;
    slot_offset = slot[5:0];
    for (link = 1; link < NUM_LINKS; link = link + 1) begin
      if ({22'd0, slot} >= link * SLOTS_PER_LINK) begin
        slot_link   = link[3:0];
        slot_offset = slot[5:0] - link[5:0] * SLOTS_PER_LINK[5:0];
      end
    end
  end

  always @(posedge clk) begin
    if (stage1_reg) begin
      is_slot_reg <= is_slot;
      is_mask_reg <= is_mask;
      is_version_reg <= is_version;
      is_probation_reg <= is_probation;
      slot_reg <= slot;
      slot_link_reg <= slot_link;
      slot_offset_reg <= slot_offset;
      if (is_slot) begin
        old_entry_reg  <= entry_read[slot*ENTRY_W+:ENTRY_W];
        old_enable_reg <= enable_read[slot];
      end else begin
        old_entry_reg  <= {ENTRY_W{1'b0}};
        old_enable_reg <= 1'b0;
      end
      old_row_reg <= {1'b0, entry_read[slot*ENTRY_W+:5]} +
          (entry_read[slot*ENTRY_W+ENTRY_W-1] ? `BCP_ENV_PHI : 0);
      new_row_reg <= {1'b0, new_phi} + (new_layer ? `BCP_ENV_PHI : 0);
      in_range_reg <= new_phi < `BCP_ENV_PHI && new_eta < `BCP_ENV_ETA;
      mask_rdata_reg <= mask_read[mask_word*DATA_W+:DATA_W];
    end
  end

  // position index and own selector entry
  always @(*) begin
    slot_word  = 3'd0;
    slot_tower = slot_offset_reg[2:0];
    for (word = 1; word < SLOTS_PER_LINK / TOWERS; word = word + 1) begin
      if ({26'd0, slot_offset_reg} >= word * TOWERS) begin
        slot_word  = word[2:0];
        slot_tower = slot_offset_reg[2:0] - word[2:0] * TOWERS[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (stage2_reg) begin
      new_pos_reg <= {1'b0, new_row_reg, 3'b000} + {3'b000, new_row_reg, 1'b0} +
          {4'b0000, new_row_reg} + {6'b000000, new_eta};
      old_pos_reg <= {1'b0, old_row_reg, 3'b000} + {3'b000, old_row_reg, 1'b0} +
          {4'b0000, old_row_reg} + {6'b000000, old_entry_reg[5+:4]};
      self_sel_reg <= {
        slot_word, {slot_link_reg, 2'b00} + {1'b0, slot_link_reg, 1'b0} + {4'b0000, slot_tower}
      };
    end
  end

  // occupant of the new position
  assign sel_read = {{(1024 - NUM_POS) {SEL_NONE}}, shadow_sel_reg};

  always @(posedge clk) begin
    if (stage3_reg) begin
      occupant_reg <= sel_read[new_pos_reg*SEL_W+:SEL_W];
    end
  end

  // a slot write that would feed a position twice or leave the environment changes nothing
  assign refuse = new_enable && (!in_range_reg ||
      (occupant_reg != SEL_NONE && occupant_reg != self_sel_reg));
  assign slot_apply = stage4_reg && !refuse;

  // one spare word keeps the indexed read in range for every decoded word
  assign mask_read = {{(MASK_READ_W - NUM_POS) {1'b0}}, shadow_mask_reg};

  always @(*) begin
    mask_next = shadow_mask_reg;
    for (bit_index = 0; bit_index < NUM_POS; bit_index = bit_index + 1) begin
      if (bit_index / DATA_W == {28'd0, mask_word}) begin
        mask_next[bit_index] = wdata_reg[bit_index%DATA_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_reg <= ENTRY_RESET;
      shadow_enable_reg <= ENABLE_RESET;
      shadow_sel_reg <= SELECTOR_RESET;
      shadow_mask_reg <= {NUM_POS{1'b0}};
    end else begin
      if (slot_apply) begin
        entry_reg[slot_reg*ENTRY_W+:ENTRY_W] <= wdata_reg[10:1];
        shadow_enable_reg[slot_reg] <= new_enable;
        if (old_enable_reg) begin
          shadow_sel_reg[old_pos_reg*SEL_W+:SEL_W] <= SEL_NONE;
        end
        if (new_enable) begin
          shadow_sel_reg[new_pos_reg*SEL_W+:SEL_W] <= self_sel_reg;
        end
      end
      if (stage2_reg && is_mask_reg && write_reg) begin
        shadow_mask_reg <= mask_next;
      end
    end
  end

  // active copies
  always @(posedge clk) begin
    if (!rst_n) begin
      active_enable_reg <= ENABLE_RESET;
      active_sel_reg <= SELECTOR_RESET;
      active_mask_reg <= {NUM_POS{1'b0}};
      version_reg <= {`BCP_MAP_VERSION_W{1'b0}};
    end else if (commit_copy) begin
      active_enable_reg <= shadow_enable_reg;
      active_sel_reg <= shadow_sel_reg;
      active_mask_reg <= shadow_mask_reg;
      version_reg <= version_reg + 1'b1;
    end
  end

  // answer
  always @(*) begin
    answer = 1'b0;
    answer_err = 1'b0;
    answer_rdata = {DATA_W{1'b0}};
    if (stage2_reg && !(is_slot_reg && write_reg)) begin
      answer = 1'b1;
      if (is_slot_reg || is_mask_reg) begin
        if (!write_reg && is_slot_reg) begin
          answer_rdata = {{(DATA_W - ENTRY_W - 1) {1'b0}}, old_entry_reg, old_enable_reg};
        end else if (!write_reg) begin
          answer_rdata = mask_rdata_reg;
        end
      end else if ((is_version_reg || is_probation_reg) && !write_reg) begin
        if (is_version_reg) begin
          answer_rdata = {{(DATA_W - `BCP_MAP_VERSION_W) {1'b0}}, version_reg};
        end else begin
          for (link_index = 0; link_index < NUM_LINKS; link_index = link_index + 1) begin
            answer_rdata[link_index] = probation[link_index*2+:2] != 2'd0;
          end
        end
      end else begin
        answer_err = 1'b1;
      end
    end
    if (stage4_reg) begin
      answer = 1'b1;
      answer_err = refuse;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg   <= 1'b0;
      err_reg   <= 1'b0;
      rdata_reg <= {DATA_W{1'b0}};
    end else begin
      ack_reg   <= answer;
      err_reg   <= answer_err;
      rdata_reg <= answer_rdata;
    end
  end

  assign m_reg_ack = ack_reg;
  assign m_reg_err = err_reg;
  assign m_reg_rdata = rdata_reg;

  assign active_enable = active_enable_reg;
  assign active_sel = active_sel_reg;
  assign active_mask = active_mask_reg;
  assign version = version_reg;

endmodule
