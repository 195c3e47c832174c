`include "bcp_defines.vh"

module bcp_side_align #(
    parameter DEPTH      = 128,
    parameter DESC_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [                       1:0] s_rx_valid,
    input wire [`BCP_SIDE_LINKS_DATA_W-1:0] s_rx_data,
    input wire [                       1:0] s_rx_first,
    input wire [                       1:0] s_rx_last,
    input wire [        2*`BCP_BUNCH_W-1:0] s_rx_tag,
    input wire [                       1:0] s_rx_crc_ok,
    input wire [                       1:0] s_rx_bcn_ok,
    input wire [                       1:0] s_rx_abort,
    input wire [                       1:0] s_rx_locked,
    input wire [                       1:0] s_rx_lock_lost,

    input wire                         s_list_valid,
    input wire [   `BCP_OBJECTS_W-1:0] s_list_objects,
    input wire [ `BCP_NUM_OBJECTS-1:0] s_list_keys,
    input wire [     `BCP_MULTS_W-1:0] s_list_mults,
    input wire                         s_list_overflow,
    input wire [     `BCP_BUNCH_W-1:0] s_list_bunch,
    input wire [       `BCP_SEQ_W-1:0] s_list_seq,
    input wire                         s_list_token,
    input wire [`BCP_ZEROED_ALL_W-1:0] s_list_zeroed,

    input wire                         s_aligned_valid,
    input wire [`BCP_WORD_INDEX_W-1:0] s_aligned_index,
    input wire [     `BCP_BUNCH_W-1:0] s_aligned_bunch,
    input wire                         s_aligned_token,
    input wire                         s_flush,
    input wire [                  7:0] s_align_latency,
    input wire                         s_bcr_recover,
    input wire                         commit_pending,

    output wire [                       1:0] m_side_resync,
    output wire                              m_valid,
    output wire [     `BCP_WORD_INDEX_W-1:0] m_index,
    output wire [`BCP_SIDE_LINKS_DATA_W-1:0] m_data,
    output wire [      `BCP_SIDE_LSTS_W-1:0] m_status,
    output wire [                       1:0] m_used,
    output wire [        `BCP_OBJECTS_W-1:0] m_list_objects,
    output wire [          `BCP_MULTS_W-1:0] m_list_mults,
    output wire                              m_list_overflow,
    output wire                              m_list_tree_error,
    output wire [                       1:0] m_list_enable,
    output wire [          `BCP_BUNCH_W-1:0] m_bunch,
    output wire [            `BCP_SEQ_W-1:0] m_seq,
    output wire                              m_token,
    output wire                              m_side_release,
    output wire [     `BCP_SIDE_DELAY_W-1:0] m_side_delay,
    output wire [                       1:0] m_side_enable,
    output wire [                       1:0] m_side_keep,
    output wire                              m_side_delay_change,
    output wire [                       1:0] m_error,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam SIDES = `BCP_NUM_SIDE_LINKS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam DESC_W = $clog2(DESC_DEPTH);
  localparam RECORDS = `BCP_SIDE_LIST_DEPTH;
  localparam RECORD_W = $clog2(RECORDS);
  localparam DELAY_W = `BCP_SIDE_DELAY_W;
  localparam CHIP_W = `BCP_CHIP_ID_W;
  localparam WORD_W = `BCP_WORD_W;
  localparam SLOTS = `BCP_NUM_OBJECTS;
  localparam SIDE_LATENCY_W = 10;
  localparam [ADDR_W-1:0] OCCUPANCY_LIMIT = `BCP_SIDE_OVERFLOW_WORDS;
  localparam [1:0] PROBATION_START = 2'd2;
  localparam [`BCP_WORD_INDEX_W-1:0] LAST_WORD = `BCP_WORDS_PER_XING - 1;
  localparam [SIDE_LATENCY_W-1:0] RELEASE_OFFSET = `BCP_SIDE_RELEASE_OFFSET;

  // local list entry
  localparam LIST_W = 640;
  localparam MULTS_LSB = `BCP_OBJECTS_W;
  localparam OVERFLOW_BIT = MULTS_LSB + `BCP_MULTS_W;
  localparam ZEROED_LSB = OVERFLOW_BIT + 1;
  localparam ENABLE_LSB = ZEROED_LSB + `BCP_ZEROED_ALL_W;
  localparam BUNCH_LSB = ENABLE_LSB + SIDES;
  localparam SEQ_LSB = BUNCH_LSB + `BCP_BUNCH_W;
  localparam TOKEN_BIT = SEQ_LSB + `BCP_SEQ_W;
  localparam USED_W = TOKEN_BIT + 1;

  // crossing tables from the release to the list
  localparam TABLES = 4;
  localparam TABLE_W = 2;

  // register word addresses
  localparam [9:0] WORD_ENABLE = 10'h000;
  localparam [9:0] WORD_DELAY = 10'h001;
  localparam [9:0] WORD_CHIP_ID = 10'h002;
  localparam [9:0] WORD_STATUS = 10'h003;
  localparam [9:0] WORD_LINK_BASE = 10'h040;
  localparam [9:0] WORD_LINK_END = WORD_LINK_BASE + 8 * SIDES;

  genvar k;
  integer side;

  // configuration
  reg [SIDES-1:0] enable_shadow_reg;
  reg [SIDES-1:0] enable_active_reg;
  reg [DELAY_W-1:0] delay_shadow_reg;
  reg [DELAY_W-1:0] delay_active_reg;
  reg [CHIP_W-1:0] chip_shadow_reg;
  reg [CHIP_W-1:0] chip_active_reg;
  reg [7:0] latency_d1_reg;
  reg [7:0] latency_d2_reg;

  wire aligned_first = s_aligned_valid && (s_aligned_index == {`BCP_WORD_INDEX_W{1'b0}});
  wire token_load = aligned_first && s_aligned_token;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_active_reg <= {SIDES{1'b0}};
      delay_active_reg  <= {DELAY_W{1'b0}};
      chip_active_reg   <= {CHIP_W{1'b0}};
      latency_d1_reg    <= 8'd0;
      latency_d2_reg    <= 8'd0;
    end else begin
      latency_d1_reg <= s_align_latency;
      latency_d2_reg <= latency_d1_reg;
      if (token_load) begin
        enable_active_reg <= enable_shadow_reg;
        delay_active_reg  <= delay_shadow_reg;
        chip_active_reg   <= chip_shadow_reg;
      end
    end
  end

  // crossing tables, pushed at aligned word 0 and taken by the list
  reg [DELAY_W-1:0] table_delay[0:TABLES-1];
  reg [CHIP_W-1:0] table_chip[0:TABLES-1];
  reg [SIDES-1:0] table_enable[0:TABLES-1];
  reg [SIDE_LATENCY_W-1:0] table_latency[0:TABLES-1];
  reg [`BCP_BUNCH_W-1:0] table_bunch[0:TABLES-1];
  reg [TABLE_W-1:0] table_wr_reg;
  reg [TABLE_W-1:0] table_rd_reg;
  reg [TABLE_W:0] table_count_reg;

  wire [DELAY_W-1:0] push_delay = s_aligned_token ? delay_shadow_reg : delay_active_reg;
  wire [     SIDE_LATENCY_W-1:0] push_latency = {{(SIDE_LATENCY_W - 8) {1'b0}}, latency_d2_reg} +
      RELEASE_OFFSET + {{(SIDE_LATENCY_W - DELAY_W) {1'b0}}, push_delay};
  wire table_valid = (table_count_reg != {(TABLE_W + 1) {1'b0}});
  wire [DELAY_W-1:0] list_delay = table_valid ? table_delay[table_rd_reg] : delay_active_reg;
  wire [CHIP_W-1:0] list_chip = table_valid ? table_chip[table_rd_reg] : chip_active_reg;
  wire [SIDES-1:0] list_enable = table_valid ? table_enable[table_rd_reg] : enable_active_reg;
  wire [     SIDE_LATENCY_W-1:0] active_side_latency = {{(SIDE_LATENCY_W - 8) {1'b0}}, s_align_latency} +
      RELEASE_OFFSET + {{(SIDE_LATENCY_W - DELAY_W) {1'b0}}, delay_active_reg};
  wire [     SIDE_LATENCY_W-1:0] list_side_latency = table_valid ? table_latency[table_rd_reg] :
      active_side_latency;
  wire table_pop = s_list_valid && table_valid;

  // list delay of the next cycle, for the drop compare
  wire [TABLE_W-1:0] table_rd_next = table_rd_reg + table_pop;
  wire [TABLE_W:0] table_count_next = table_count_reg + aligned_first - table_pop;
  wire [DELAY_W-1:0] delay_active_next = token_load ? delay_shadow_reg : delay_active_reg;
  wire [DELAY_W-1:0] table_delay_next = (aligned_first && table_wr_reg == table_rd_next) ?
      push_delay : table_delay[table_rd_next];
  wire [DELAY_W-1:0] list_delay_next = (table_count_next != {(TABLE_W + 1) {1'b0}}) ?
      table_delay_next : delay_active_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_wr_reg    <= {TABLE_W{1'b0}};
      table_rd_reg    <= {TABLE_W{1'b0}};
      table_count_reg <= {(TABLE_W + 1) {1'b0}};
    end else begin
      table_wr_reg    <= table_wr_reg + aligned_first;
      table_rd_reg    <= table_rd_reg + table_pop;
      table_count_reg <= table_count_reg + aligned_first - table_pop;
    end
  end

  always @(posedge clk) begin
    if (aligned_first) begin
      table_delay[table_wr_reg]   <= push_delay;
      table_chip[table_wr_reg]    <= s_aligned_token ? chip_shadow_reg : chip_active_reg;
      table_enable[table_wr_reg]  <= s_aligned_token ? enable_shadow_reg : enable_active_reg;
      table_latency[table_wr_reg] <= push_latency;
      table_bunch[table_wr_reg]   <= s_aligned_bunch;
    end
  end

  // side release scheduler
  // Releases match the lanes against the bunch of aligned word 0, held in the tables, because the
  // list's own bunch arrives too late for a release in its arrival cycle at SIDE_DELAY 0.
  wire                    list_write;
  wire [    RECORD_W-1:0] list_index;
  wire                    release_go;
  wire                    release_bypass;
  wire [    RECORD_W-1:0] release_index;
  wire [`BCP_BUNCH_W-1:0] release_bunch;
  wire [       SIDES-1:0] release_enable;
  wire                    flush;
  wire                    resync;

  bcp_side_align_sched #(
      .RECORDS (RECORDS),
      .RECORD_W(RECORD_W)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_list_valid       (s_list_valid),
      .s_list_bunch       (table_bunch[table_rd_reg]),
      .s_list_token       (s_list_token),
      .s_list_delay       (list_delay),
      .s_list_delay_next  (list_delay_next),
      .s_list_enable      (list_enable),
      .s_list_side_latency(list_side_latency),
      .token_load         (token_load),
      .token_delay        (delay_shadow_reg),
      .s_flush            (s_flush),
      .flush_delay        (delay_active_reg),
      .s_bcr_recover      (s_bcr_recover),
      .fallback_valid     (table_valid),
      .fallback_latency   (table_latency[table_rd_reg]),
      .active_latency     (active_side_latency),
      .list_write         (list_write),
      .list_index         (list_index),
      .release_go         (release_go),
      .release_bypass     (release_bypass),
      .release_index      (release_index),
      .release_bunch      (release_bunch),
      .release_enable     (release_enable),
      .flush              (flush),
      .resync             (resync)
  );

  // own side objects: chip ID and key bit in place of the RoI core
  reg     [`BCP_OBJECTS_W-1:0] side_objects;
  integer                      slot;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      side_objects[slot*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      if (s_list_objects[slot*WORD_W+`BCP_OBJ_VALID]) begin
        side_objects[slot*WORD_W+:WORD_W] = {
          s_list_objects[slot*WORD_W+`BCP_OBJ_SAT+:WORD_W-`BCP_OBJ_SAT],
          {(`BCP_OBJ_SAT - `BCP_SOBJ_KEY_TAU - 1) {1'b0}},
          s_list_keys[slot],
          list_chip,
          s_list_objects[slot*WORD_W+:`BCP_SOBJ_CHIP_ID_LSB]
        };
      end
    end
  end

  wire [LIST_W-1:0] list_entry = {
    {(LIST_W - USED_W) {1'b0}},
    s_list_token,
    s_list_seq,
    s_list_bunch,
    list_enable,
    s_list_zeroed,
    s_list_overflow,
    s_list_mults,
    side_objects
  };

  // local list buffer, read at the side release
  wire [LIST_W-1:0] list_read_data;
  reg [LIST_W-1:0] bypass_entry_reg;
  reg bypass_reg;

  bcp_ram_1r1w #(
      .WIDTH(LIST_W),
      .DEPTH(RECORDS),
      .ADDR_W(RECORD_W),
      .SHALLOW_MACROS(1)
  ) u_list (
      .clk    (clk),
      .wr_en  (list_write && !release_bypass),
      .wr_addr(list_index),
      .wr_data(list_entry),
      .rd_en  (release_go && !release_bypass),
      .rd_addr(release_index),
      .rd_data(list_read_data)
  );

  always @(posedge clk) begin
    if (release_bypass) bypass_entry_reg <= list_entry;
    if (release_go) bypass_reg <= release_bypass;
  end

  // lane enables follow the side releases
  // An input enabled at a release opens its lane one cycle later, and one disabled closes it in
  // that cycle, as the aligner does for strip links.
  reg [SIDES-1:0] lane_state_reg;
  reg [SIDES-1:0] lane_enable;
  reg [SIDES-1:0] lane_open;

  always @(*) begin
    lane_enable = release_go ? release_enable : lane_state_reg;
    lane_open   = lane_enable & lane_state_reg;
  end

  // release word counter
  reg                          release_active_reg;
  reg  [`BCP_WORD_INDEX_W-1:0] release_word_reg;
  wire                         release_last = release_active_reg && (release_word_reg == LAST_WORD);

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_state_reg     <= {SIDES{1'b0}};
      release_active_reg <= 1'b0;
      release_word_reg   <= {`BCP_WORD_INDEX_W{1'b0}};
    end else begin
      lane_state_reg <= lane_enable;
      if (release_go) begin
        release_active_reg <= 1'b1;
        release_word_reg   <= 1;
      end else if (release_last) begin
        release_active_reg <= 1'b0;
        release_word_reg   <= {`BCP_WORD_INDEX_W{1'b0}};
      end else if (release_active_reg) begin
        release_word_reg <= release_word_reg + 1'b1;
      end
    end
  end

  // side lanes
  wire [    SIDES*WORD_W-1:0] lane_data;
  wire [SIDES*`BCP_LST_W-1:0] lane_status;
  wire [        SIDES*16-1:0] lane_tag_errors;
  wire [        SIDES*16-1:0] lane_underflows;
  wire [        SIDES*16-1:0] lane_overflows;
  wire [        SIDES*16-1:0] lane_aborts;
  wire [           SIDES-1:0] lane_error;
  reg  [           SIDES-1:0] counters_clear;

  generate
    for (k = 0; k < SIDES; k = k + 1) begin : g_lane
      bcp_link_align_lane #(
          .DEPTH     (DEPTH),
          .ADDR_W    (ADDR_W),
          .DESC_DEPTH(DESC_DEPTH),
          .DESC_W    (DESC_W)
      ) u_lane (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_valid        (s_rx_valid[k]),
          .s_data         (s_rx_data[k*WORD_W+:WORD_W]),
          .s_first        (s_rx_first[k]),
          .s_last         (s_rx_last[k]),
          .s_tag          (s_rx_tag[k*`BCP_BUNCH_W+:`BCP_BUNCH_W]),
          .s_crc_ok       (s_rx_crc_ok[k]),
          .s_bcn_ok       (s_rx_bcn_ok[k]),
          .s_abort        (s_rx_abort[k]),
          .s_lock_lost    (s_rx_lock_lost[k]),
          .enable         (lane_enable[k]),
          .input_open     (lane_open[k]),
          .occupancy_limit(OCCUPANCY_LIMIT),
          .flush          (flush),
          .release_start  (release_go),
          .release_last   (release_last),
          .release_bunch  (release_bunch),
          .m_data         (lane_data[k*WORD_W+:WORD_W]),
          .m_status       (lane_status[k*`BCP_LST_W+:`BCP_LST_W]),
          .counters_clear (counters_clear[k]),
          .tag_errors     (lane_tag_errors[k*16+:16]),
          .underflows     (lane_underflows[k*16+:16]),
          .overflows      (lane_overflows[k*16+:16]),
          .aborts         (lane_aborts[k*16+:16]),
          .error          (lane_error[k])
      );
    end
  endgenerate

  // side aligned words two cycles after each read
  reg read_valid_reg;
  reg [`BCP_WORD_INDEX_W-1:0] read_index_reg;
  reg out_valid_reg;
  reg [`BCP_WORD_INDEX_W-1:0] out_index_reg;
  reg [SIDES*WORD_W-1:0] out_data_reg;
  reg [SIDES*`BCP_LST_W-1:0] out_status_reg;
  reg [SIDES-1:0] out_used_reg;
  reg [USED_W-1:0] out_list_reg;
  reg [2*SIDES-1:0] probation_reg;
  reg [2*SIDES-1:0] probation_next;
  reg [SIDES*`BCP_LST_W-1:0] status_next;
  reg [SIDES-1:0] used_next;
  reg [1:0] count;
  reg clean;
  wire read_first = read_valid_reg && (read_index_reg == {`BCP_WORD_INDEX_W{1'b0}});
  wire read_last = read_valid_reg && (read_index_reg == LAST_WORD);
  wire [SIDES-1:0] out_enable = out_list_reg[ENABLE_LSB+:SIDES];
  wire [LIST_W-1:0] list_selected = bypass_reg ? bypass_entry_reg : list_read_data;

  // probation and the used or zeroed decision, with the status of word 9
  always @(*) begin
    probation_next = probation_reg;
    status_next    = lane_status;
    used_next      = {SIDES{1'b0}};
    for (side = 0; side < SIDES; side = side + 1) begin
      count = probation_reg[side*2+:2];
      if (lane_status[side*`BCP_LST_W+`BCP_LST_RESTART]) count = PROBATION_START;
      clean = lane_status[side*`BCP_LST_W+`BCP_LST_PRESENT] &&
          lane_status[side*`BCP_LST_W+`BCP_LST_CRC_OK] &&
          lane_status[side*`BCP_LST_W+`BCP_LST_BCN_OK] &&
          !lane_status[side*`BCP_LST_W+`BCP_LST_UNDERFLOW];
      if (!out_enable[side]) begin
        count = PROBATION_START;
      end else begin
        if (clean && count == 2'd0) used_next[side] = 1'b1;
        else if (clean) count = count - 2'd1;
        status_next[side*`BCP_LST_W+`BCP_LST_ZEROED] = !used_next[side];
      end
      probation_next[side*2+:2] = count;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
      probation_reg  <= {SIDES{PROBATION_START}};
    end else begin
      read_valid_reg <= release_go || release_active_reg;
      out_valid_reg  <= read_valid_reg;
      if (read_last) probation_reg <= probation_next;
    end
  end

  always @(posedge clk) begin
    read_index_reg <= release_go ? {`BCP_WORD_INDEX_W{1'b0}} : release_word_reg;
    out_index_reg  <= read_index_reg;
    out_data_reg   <= lane_data;
    if (read_first) out_list_reg <= list_selected[USED_W-1:0];
    if (read_last) begin
      out_status_reg <= status_next;
      out_used_reg   <= used_next;
    end
  end

  assign m_valid             = out_valid_reg;
  assign m_index             = out_index_reg;
  assign m_data              = out_data_reg;
  assign m_status            = out_status_reg;
  assign m_used              = out_used_reg;
  assign m_list_objects      = out_list_reg[`BCP_OBJECTS_W-1:0];
  assign m_list_mults        = out_list_reg[MULTS_LSB+:`BCP_MULTS_W];
  assign m_list_overflow     = out_list_reg[OVERFLOW_BIT];
  assign m_list_tree_error   = |out_list_reg[ZEROED_LSB+:`BCP_ZEROED_ALL_W];
  assign m_list_enable       = out_enable;
  assign m_bunch             = out_list_reg[BUNCH_LSB+:`BCP_BUNCH_W];
  assign m_seq               = out_list_reg[SEQ_LSB+:`BCP_SEQ_W];
  assign m_token             = out_list_reg[TOKEN_BIT];
  assign m_side_release      = release_go;
  assign m_side_delay        = delay_active_reg;
  assign m_side_enable       = enable_active_reg;
  assign m_side_keep         = lane_state_reg;
  assign m_side_delay_change = delay_shadow_reg != delay_active_reg;
  assign m_error             = lane_error;
  assign m_side_resync       = {SIDES{resync}};

  // register bus
  reg reg_ack_reg;
  reg reg_err_reg;
  reg [`BCP_REG_DATA_W-1:0] reg_rdata_reg;
  reg reg_err_next;
  reg [`BCP_REG_DATA_W-1:0] reg_rdata_next;
  reg enable_write;
  reg delay_write;
  reg chip_write;
  reg shadow_request;

  wire reg_request = s_reg_sel && (s_reg_read || s_reg_write);
  wire [9:0] reg_word = s_reg_addr[9:0];
  wire [9:0] link_word = reg_word - WORD_LINK_BASE;
  wire [2:0] link_register = link_word[2:0];
  wire link_range = (reg_word >= WORD_LINK_BASE) && (reg_word < WORD_LINK_END);
  wire shadow_open = s_reg_write && !commit_pending;
  wire [`BCP_REG_DATA_W-1:0] status_word = {
    chip_active_reg,
    {(24 - 8 - DELAY_W) {1'b0}},
    delay_active_reg,
    4'b0,
    probation_reg[3:2] != 2'd0,
    probation_reg[1:0] != 2'd0,
    enable_active_reg
  };
  wire                       unused_inputs = &{1'b0, s_rx_locked, s_reg_addr[`BCP_REG_ADDR_W-1:10],
                                               link_word[9:4], list_selected[LIST_W-1:USED_W]};

  always @(*) begin
    reg_err_next   = 1'b0;
    reg_rdata_next = {`BCP_REG_DATA_W{1'b0}};
    enable_write   = 1'b0;
    delay_write    = 1'b0;
    chip_write     = 1'b0;
    shadow_request = 1'b0;
    counters_clear = {SIDES{1'b0}};
    if (reg_request) begin
      if (reg_word == WORD_ENABLE) begin
        shadow_request = 1'b1;
        reg_rdata_next = {{(`BCP_REG_DATA_W - SIDES) {1'b0}}, enable_shadow_reg};
        enable_write   = shadow_open && (s_reg_wdata < (1 << SIDES));
      end else if (reg_word == WORD_DELAY) begin
        shadow_request = 1'b1;
        reg_rdata_next = {{(`BCP_REG_DATA_W - DELAY_W) {1'b0}}, delay_shadow_reg};
        delay_write    = shadow_open && (s_reg_wdata < (1 << DELAY_W));
      end else if (reg_word == WORD_CHIP_ID) begin
        shadow_request = 1'b1;
        reg_rdata_next = {{(`BCP_REG_DATA_W - CHIP_W) {1'b0}}, chip_shadow_reg};
        chip_write     = shadow_open && (s_reg_wdata < (1 << CHIP_W));
      end else if (reg_word == WORD_STATUS) begin
        reg_rdata_next = status_word;
        reg_err_next   = s_reg_write;
      end else if (link_range) begin
        for (side = 0; side < SIDES; side = side + 1) begin
          if (link_word[3] == side[0]) begin
            case (link_register)
              `BCP_ALIGN_TAG_ERRORS: reg_rdata_next = {16'b0, lane_tag_errors[side*16+:16]};
              `BCP_ALIGN_UNDERFLOWS: reg_rdata_next = {16'b0, lane_underflows[side*16+:16]};
              `BCP_ALIGN_OVERFLOWS:  reg_rdata_next = {16'b0, lane_overflows[side*16+:16]};
              `BCP_ALIGN_ABORTS:     reg_rdata_next = {16'b0, lane_aborts[side*16+:16]};
              `BCP_ALIGN_CLEAR:      counters_clear[side] = s_reg_write;
              default:               reg_err_next = 1'b1;
            endcase
          end
        end
        if (s_reg_write && link_register != `BCP_ALIGN_CLEAR) reg_err_next = 1'b1;
      end else begin
        reg_err_next = 1'b1;
      end
      if (shadow_request && s_reg_write)
        reg_err_next = !(enable_write || delay_write || chip_write);
      if (reg_err_next || s_reg_write) reg_rdata_next = {`BCP_REG_DATA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg       <= 1'b0;
      reg_err_reg       <= 1'b0;
      reg_rdata_reg     <= {`BCP_REG_DATA_W{1'b0}};
      enable_shadow_reg <= {SIDES{1'b0}};
      delay_shadow_reg  <= {DELAY_W{1'b0}};
      chip_shadow_reg   <= {CHIP_W{1'b0}};
    end else begin
      reg_ack_reg   <= reg_request;
      reg_err_reg   <= reg_err_next;
      reg_rdata_reg <= reg_rdata_next;
      if (enable_write) enable_shadow_reg <= s_reg_wdata[SIDES-1:0];
      if (delay_write) delay_shadow_reg <= s_reg_wdata[DELAY_W-1:0];
      if (chip_write) chip_shadow_reg <= s_reg_wdata[CHIP_W-1:0];
    end
  end

  assign m_reg_ack   = reg_ack_reg;
  assign m_reg_err   = reg_err_reg;
  assign m_reg_rdata = reg_rdata_reg;

endmodule
