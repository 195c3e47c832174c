`include "bcp_defines.vh"

module bcp_strip_map_tables (
    input wire clk,
    input wire rst_n,

    input  wire                                           commit_copy,
    input  wire [             2*`BCP_NUM_STRIP_LINKS-1:0] probation,
    output wire [              `BCP_NUM_STRIP_GROUPS-1:0] active_enable,
    output wire [`BCP_STRIP_SEL_W*`BCP_NUM_STRIP_POS-1:0] active_sel,
    output wire [                 `BCP_MAP_VERSION_W-1:0] version,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam NUM_GROUPS = `BCP_NUM_STRIP_GROUPS;
  localparam NUM_POS = `BCP_NUM_STRIP_POS;
  localparam NUM_LINKS = `BCP_NUM_STRIP_LINKS;
  localparam POS_ETA = `BCP_STRIP_POS_ETA;
  localparam DATA_W = `BCP_REG_DATA_W;
  localparam ADDR_W = `BCP_REG_ADDR_W;
  localparam GROUP_W = `BCP_STRIP_GROUP_IDX_W;
  localparam GROUP_SLOTS = 1 << GROUP_W;
  localparam POS_W = `BCP_STRIP_POS_W;
  localparam REG_W = `BCP_STRIP_GROUP_REG_W;

  // selector entry: group word minus one, then lane (link * 2 + odd group)
  localparam SEL_W = `BCP_STRIP_SEL_W;
  localparam [SEL_W-1:0] SEL_NONE = `BCP_STRIP_SEL_NONE;

  // group entry as stored: eta, phi (the enable bit is kept apart)
  localparam ENTRY_W = REG_W - 1;
  localparam PHI_W = `BCP_PHI_W;
  localparam ETA_W = `BCP_ETA_W;
  localparam [PHI_W-1:0] PHI_MAX = `BCP_STRIP_POS_PHI - 1;
  localparam [ETA_W-1:0] ETA_MAX = `BCP_STRIP_POS_ETA - 1;

  localparam [`BCP_AXIL_ADDR_W-1:0] BYTE_GROUP = `BCP_ADDR_STRIP_GROUP_BASE;
  localparam [`BCP_AXIL_ADDR_W-1:0] BYTE_PROBATION = `BCP_ADDR_STRIP_PROBATION;
  localparam [ADDR_W-1:0] ADDR_GROUP = BYTE_GROUP[`BCP_AXIL_ADDR_W-1:2];
  localparam [ADDR_W-1:0] ADDR_PROBATION = BYTE_PROBATION[`BCP_AXIL_ADDR_W-1:2];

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
        value = ((pos % `BCP_GROUPS_PER_LINK) / 2) * 32 + (pos / `BCP_GROUPS_PER_LINK) * 2 + pos % 2;
        selector_reset[pos*SEL_W+:SEL_W] = value[SEL_W-1:0];
      end
    end
  endfunction

  function [ENTRY_W*NUM_GROUPS-1:0] entry_reset;
    input unused;
    integer group;
    integer value;
    begin
      entry_reset = {ENTRY_W * NUM_GROUPS{1'b0}};
      for (group = 0; group < NUM_POS; group = group + 1) begin
        value = (group % POS_ETA) * 32 + group / POS_ETA;
        entry_reset[group*ENTRY_W+:ENTRY_W] = value[ENTRY_W-1:0];
      end
    end
  endfunction

  /* verilator coverage_on */
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [SEL_W*NUM_POS-1:0] SELECTOR_RESET = selector_reset(1'b0);
  localparam [ENTRY_W*NUM_GROUPS-1:0] ENTRY_RESET = entry_reset(1'b0);
  localparam [NUM_GROUPS-1:0] ENABLE_RESET = {{(NUM_GROUPS - NUM_POS) {1'b0}}, {NUM_POS{1'b1}}};

  integer                           group_index;
  integer                           pos_index;
  integer                           link_index;

  // shadow and active tables
  reg     [ ENTRY_W*NUM_GROUPS-1:0] entry_reg;
  reg     [         NUM_GROUPS-1:0] shadow_enable_reg;
  reg     [      SEL_W*NUM_POS-1:0] shadow_sel_reg;
  reg     [         NUM_GROUPS-1:0] active_enable_reg;
  reg     [      SEL_W*NUM_POS-1:0] active_sel_reg;
  reg     [ `BCP_MAP_VERSION_W-1:0] version_reg;

  // request
  wire                              request;
  reg                               busy_reg;
  reg                               stage1_reg;
  reg                               stage2_reg;
  reg                               stage3_reg;
  reg                               stage4_reg;
  reg                               write_reg;
  reg     [             ADDR_W-1:0] addr_reg;
  reg     [             DATA_W-1:0] wdata_reg;

  // decode and old entry, stage 1
  wire    [            GROUP_W-1:0] group;
  wire    [ENTRY_W*GROUP_SLOTS-1:0] entry_read;
  wire    [        GROUP_SLOTS-1:0] enable_read;
  wire                              is_group;
  wire                              is_probation;
  wire                              new_enable;
  wire    [              PHI_W-1:0] new_phi;
  wire    [              ETA_W-1:0] new_eta;
  reg                               is_group_reg;
  reg                               is_probation_reg;
  reg     [            GROUP_W-1:0] group_reg;
  reg     [            ENTRY_W-1:0] old_entry_reg;
  reg                               old_enable_reg;
  reg                               in_range_reg;
  reg                               high_clear_reg;

  // positions and own selector entry, stage 2
  reg     [              POS_W-1:0] new_pos_reg;
  reg     [              POS_W-1:0] old_pos_reg;
  reg     [              SEL_W-1:0] self_sel_reg;

  // occupant, stage 3
  wire    [  SEL_W*GROUP_SLOTS-1:0] sel_read;
  reg     [              SEL_W-1:0] occupant_reg;

  // apply and answer
  wire                              refuse;
  wire                              group_apply;
  reg                               answer;
  reg                               answer_err;
  reg     [             DATA_W-1:0] answer_rdata;
  reg                               ack_reg;
  reg                               err_reg;
  reg     [             DATA_W-1:0] rdata_reg;

  assign request = s_reg_sel && (s_reg_write || s_reg_read) && !busy_reg;

  // reads answer from stage 2, every write from stage 4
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
      stage3_reg <= stage2_reg && write_reg;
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
  assign group = addr_reg[GROUP_W-1:0];
  assign is_group = addr_reg[ADDR_W-1:GROUP_W] == ADDR_GROUP[ADDR_W-1:GROUP_W] &&
      group < NUM_GROUPS;
  assign is_probation = addr_reg == ADDR_PROBATION;

  // reads are padded to a power of two so that every index value is defined
  assign entry_read = {{(ENTRY_W * (GROUP_SLOTS - NUM_GROUPS)) {1'b0}}, entry_reg};
  assign enable_read = {{(GROUP_SLOTS - NUM_GROUPS) {1'b0}}, shadow_enable_reg};

  assign new_enable = wdata_reg[0];
  assign new_phi = wdata_reg[PHI_W:1];
  assign new_eta = wdata_reg[REG_W-1:PHI_W+1];

  always @(posedge clk) begin
    if (stage1_reg) begin
      is_group_reg <= is_group;
      is_probation_reg <= is_probation;
      group_reg <= group;
      old_entry_reg <= entry_read[group*ENTRY_W+:ENTRY_W];
      old_enable_reg <= enable_read[group];
      in_range_reg <= new_phi <= PHI_MAX && new_eta <= ETA_MAX;
      high_clear_reg <= wdata_reg[DATA_W-1:REG_W] == {(DATA_W - REG_W) {1'b0}};
    end
  end

  // position index 9 phi + eta, and the lane of group 16 link + n
  always @(posedge clk) begin
    if (stage2_reg) begin
      new_pos_reg <= {1'b0, new_phi, 3'b000} + {4'b0000, new_phi} + {5'b00000, new_eta};
      old_pos_reg <= {1'b0, old_entry_reg[PHI_W-1:0], 3'b000} +
          {4'b0000, old_entry_reg[PHI_W-1:0]} + {5'b00000, old_entry_reg[ENTRY_W-1:PHI_W]};
      self_sel_reg <= {group_reg[3:1], group_reg[GROUP_W-1:4], group_reg[0]};
    end
  end

  // occupant of the new position
  assign sel_read = {{(GROUP_SLOTS - NUM_POS) {SEL_NONE}}, shadow_sel_reg};

  always @(posedge clk) begin
    if (stage3_reg) begin
      if (new_pos_reg < NUM_POS) begin
        occupant_reg <= sel_read[new_pos_reg[GROUP_W-1:0]*SEL_W+:SEL_W];
      end else begin
        occupant_reg <= SEL_NONE;
      end
    end
  end

  // a group write that would feed a position twice or leave the core changes nothing
  assign refuse = !is_group_reg || !high_clear_reg ||
      (new_enable && (!in_range_reg || (occupant_reg != SEL_NONE && occupant_reg != self_sel_reg)));
  assign group_apply = stage4_reg && !refuse;

  // the new position is set after the old one is freed, so a group rewritten at its own
  // position keeps it
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_reg <= ENTRY_RESET;
      shadow_enable_reg <= ENABLE_RESET;
      shadow_sel_reg <= SELECTOR_RESET;
    end else if (group_apply) begin
      for (group_index = 0; group_index < NUM_GROUPS; group_index = group_index + 1) begin
        if (group_reg == group_index[GROUP_W-1:0]) begin
          entry_reg[group_index*ENTRY_W+:ENTRY_W] <= wdata_reg[REG_W-1:1];
          shadow_enable_reg[group_index] <= new_enable;
        end
      end
      for (pos_index = 0; pos_index < NUM_POS; pos_index = pos_index + 1) begin
        if (old_enable_reg && old_pos_reg == pos_index[POS_W-1:0]) begin
          shadow_sel_reg[pos_index*SEL_W+:SEL_W] <= SEL_NONE;
        end
        if (new_enable && new_pos_reg == pos_index[POS_W-1:0]) begin
          shadow_sel_reg[pos_index*SEL_W+:SEL_W] <= self_sel_reg;
        end
      end
    end
  end

  // active copies
  always @(posedge clk) begin
    if (!rst_n) begin
      active_enable_reg <= ENABLE_RESET;
      active_sel_reg <= SELECTOR_RESET;
      version_reg <= {`BCP_MAP_VERSION_W{1'b0}};
    end else if (commit_copy) begin
      active_enable_reg <= shadow_enable_reg;
      active_sel_reg <= shadow_sel_reg;
      version_reg <= version_reg + 1'b1;
    end
  end

  // answer
  always @(*) begin
    answer = 1'b0;
    answer_err = 1'b0;
    answer_rdata = {DATA_W{1'b0}};
    if (stage2_reg && !write_reg) begin
      answer = 1'b1;
      if (is_group_reg) begin
        answer_rdata = {{(DATA_W - REG_W) {1'b0}}, old_entry_reg, old_enable_reg};
      end else if (is_probation_reg) begin
        for (link_index = 0; link_index < NUM_LINKS; link_index = link_index + 1) begin
          answer_rdata[link_index] = probation[link_index*2+:2] != 2'd0;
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
  assign version = version_reg;

endmodule
