`include "bcp_defines.vh"

module bcp_derand_format #(
    parameter TSTORE_ADDR_W = 6,
    parameter RSTORE_ADDR_W = 8
) (
    input wire clk,
    input wire rst_n,

    input  wire event_waiting,
    input  wire event_copied,
    input  wire event_empty,
    output reg  desc_read,
    output wire event_done,

    input wire [2+5*`BCP_SLICE_CNT_W+`BCP_BUNCH_W+`BCP_EVENT_W+TSTORE_ADDR_W+RSTORE_ADDR_W-1:0] desc_rdata,

    input  wire                     tower_write,
    input  wire                     header_write,
    input  wire                     result_write,
    input  wire                     jet_write,
    input  wire                     side_write,
    output reg                      meta_read,
    output reg                      tile_read,
    output reg  [              4:0] issue_tile,
    output wire [TSTORE_ADDR_W-1:0] slice_tower_addr,
    output reg                      result_read,
    output reg  [              3:0] issue_result_word,
    output wire [RSTORE_ADDR_W-1:0] slice_result_addr,
    output reg                      jet_read,
    output wire [RSTORE_ADDR_W-1:0] slice_jet_addr,
    output reg                      side_read,
    output wire [RSTORE_ADDR_W-1:0] slice_side_addr,

    input wire [   8*`BCP_NUM_LINKS*`BCP_WORD_W-1:0] tile_rdata,
    input wire [   4*`BCP_WORD_W+`BCP_NUM_SLOTS-1:0] info_rdata,
    input wire [                    `BCP_WORD_W-1:0] header_rdata,
    input wire [`BCP_WORDS_PER_XING*`BCP_WORD_W-1:0] result_rdata,
    input wire [            `BCP_JET_SLICE_BITS-1:0] jet_rdata,
    input wire [             `BCP_SIDE_ROW_BITS-1:0] side_rdata,

    output wire [   `BCP_WORD_W-1:0] m_axis_tdata,
    output wire                      m_axis_tvalid,
    input  wire                      m_axis_tready,
    output wire                      m_axis_tlast,
    output wire                      port_free,
    output wire [`BCP_SLICE_CNT_W:0] port_free_ngroups,
    output wire [`BCP_SLICE_CNT_W:0] port_free_nentries,

    output reg        s1_push,
    output wire       item_full,
    output reg        out_push,
    output wire       out_full,
    output wire [4:0] acc_count,
    output wire [1:0] group_count,
    output wire [3:0] state
);

  localparam CNT = `BCP_SLICE_CNT_W;
  localparam ENTRY_W = CNT + 1;
  localparam WORD = `BCP_WORD_W;
  localparam TOWER_BITS = `BCP_TOWERS_PER_WORD * `BCP_TOWER_W;
  localparam PAIR_BITS = 2 * TOWER_BITS;
  localparam TILE_BITS = 4 * WORD;
  localparam PAIRS = 4 * `BCP_NUM_LINKS;
  localparam STRIP_WORDS = 8 * `BCP_NUM_STRIP_LINKS;
  localparam UNITS = (STRIP_WORDS > PAIRS) ? STRIP_WORDS : PAIRS;
  localparam PICK_W = 7;
  localparam GROUP_BITS = `BCP_GROUP_BITS;
  localparam GROUP_ACC_BITS = 3 * GROUP_BITS;
  localparam STATUS_BITS = 4 * WORD;
  localparam ACC_TOWERS = 18;
  localparam ACC_BITS = ACC_TOWERS * `BCP_TOWER_W;
  localparam DESC_W = 2 + 5 * CNT + `BCP_BUNCH_W + `BCP_EVENT_W + TSTORE_ADDR_W + RSTORE_ADDR_W;
  localparam FREE_W = 2 * ENTRY_W;
  localparam ITEM_W = 2 + 1 + FREE_W + 4 + PAIR_BITS;
  localparam OUT_W = WORD + 1 + FREE_W;
  localparam ITEM_DEPTH = 8;
  localparam OUT_DEPTH = 8;

  localparam [1:0] ITEM_WORD = 2'd0;
  localparam [1:0] ITEM_PAIR = 2'd1;
  localparam [1:0] ITEM_FLUSH = 2'd2;
  localparam [1:0] ITEM_GROUPS = 2'd3;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DESC = 4'd1;
  localparam [3:0] ST_WAIT = 4'd2;
  localparam [3:0] ST_META = 4'd3;
  localparam [3:0] ST_META_WAIT = 4'd4;
  localparam [3:0] ST_HEADER = 4'd5;
  localparam [3:0] ST_SLICE_WORDS = 4'd6;
  localparam [3:0] ST_PACK = 4'd7;
  localparam [3:0] ST_FLUSH = 4'd8;
  localparam [3:0] ST_RESULT = 4'd9;
  localparam [3:0] ST_TRAILER = 4'd10;
  localparam [3:0] ST_JET = 4'd11;
  localparam [3:0] ST_SIDE = 4'd12;

  localparam [7:0] HEADER_MARK = 8'hB1;
  localparam [7:0] TRAILER_MARK = 8'hE0;

  integer i;

  // sequencer state
  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [CNT-1:0] slice_reg;
  reg [CNT-1:0] slice_next;
  reg [ENTRY_W-1:0] entry_reg;
  reg [ENTRY_W-1:0] entry_next;
  reg strip_phase_reg;
  reg strip_phase_next;
  reg [3:0] word_reg;
  reg [3:0] word_next;
  reg [15:0] count_reg;
  reg [15:0] count_next;
  reg [UNITS-1:0] pairs_left_reg;
  reg [UNITS-1:0] pairs_left_next;

  // descriptor, packed as alloc_desc in bcp_derand
  reg [DESC_W-1:0] desc_reg;
  wire [`BCP_EVENT_W-1:0] desc_event;
  wire [`BCP_BUNCH_W-1:0] desc_bunch;
  wire [CNT-1:0] desc_ntower;
  wire [CNT-1:0] desc_nresult;
  wire [CNT-1:0] desc_njet;
  wire [CNT-1:0] desc_nstrip;
  wire [CNT-1:0] desc_nside;
  wire [ENTRY_W-1:0] desc_ngroups;
  wire [CNT-1:0] phase_slices;
  wire [ENTRY_W-1:0] desc_nentries;
  wire [RSTORE_ADDR_W-1:0] desc_jet_base;
  wire [RSTORE_ADDR_W-1:0] desc_side_base;
  wire desc_truncated;
  wire desc_lost;
  wire [TSTORE_ADDR_W-1:0] desc_tower_base;
  wire [RSTORE_ADDR_W-1:0] desc_result_base;

  reg [WORD-1:0] meta_header_reg;
  reg [STATUS_BITS-1:0] meta_status_reg;
  reg [`BCP_NUM_SLOTS-1:0] meta_enable_reg;
  wire [6:0] meta_words;
  wire meta_empty;
  reg [UNITS-1:0] meta_pairs;

  wire credit;
  wire [1:0] status_pick;
  reg [PICK_W-1:0] pair_pick;
  reg [UNITS-1:0] pair_pick_onehot;

  // issue into s1
  reg issue;
  reg issue_meta;
  reg issue_result;
  reg issue_jet;
  reg issue_side;
  reg [1:0] issue_type;
  reg [WORD-1:0] issue_word;
  reg issue_last;
  reg [11:0] issue_mask;
  reg [1:0] issue_part;

  reg s1_valid_reg;
  reg s1_meta_reg;
  reg s1_result_reg;
  reg s1_jet_reg;
  reg s1_side_reg;
  reg [1:0] s1_type_reg;
  reg [WORD-1:0] s1_word_reg;
  reg s1_last_reg;
  reg [FREE_W-1:0] s1_free_reg;
  reg [11:0] s1_mask_reg;
  reg [1:0] s1_part_reg;
  reg [4:0] s1_tile_reg;
  reg [3:0] s1_result_word_reg;
  reg [PAIR_BITS-1:0] s1_towers;
  reg [PAIR_BITS-1:0] s1_packed;
  reg [3:0] s1_packed_count;
  reg [3:0] s1_rank;
  reg [WORD-1:0] s1_strip_word;
  reg [WORD-1:0] s1_groups;
  reg [3:0] s1_group_count;
  reg [WORD-1:0] s1_data_word;
  reg [ITEM_W-1:0] s1_item;

  // item fifo and accumulator
  wire [ITEM_W-1:0] item_head;
  wire item_valid;
  wire [3:0] item_stored;
  wire [1:0] item_type;
  wire item_last;
  wire [FREE_W-1:0] item_free;
  wire [3:0] item_count;
  wire [PAIR_BITS-1:0] item_data;
  reg item_pop;

  reg [ACC_BITS-1:0] acc_reg;
  reg [ACC_BITS-1:0] acc_next;
  reg [4:0] acc_count_reg;
  reg [4:0] acc_count_next;
  reg [4:0] acc_after_emit;
  reg [ACC_BITS-1:0] acc_shifted;
  reg emit_full;
  reg [GROUP_ACC_BITS-1:0] group_acc_reg;
  reg [GROUP_ACC_BITS-1:0] group_acc_next;
  reg [1:0] group_count_reg;
  reg [1:0] group_count_next;
  reg [1:0] group_after_emit;
  reg [GROUP_ACC_BITS-1:0] group_shifted;
  reg emit_groups;
  reg [OUT_W-1:0] out_data;

  // output fifo and port
  wire [OUT_W-1:0] out_head;
  wire out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] out_stored;
  /* verilator lint_on UNUSEDSIGNAL */
  wire port_fire;

  // sequencer
  assign desc_result_base  = desc_reg[0+:RSTORE_ADDR_W];
  assign desc_tower_base   = desc_reg[RSTORE_ADDR_W+:TSTORE_ADDR_W];
  assign desc_event        = desc_reg[RSTORE_ADDR_W+TSTORE_ADDR_W+:`BCP_EVENT_W];
  assign desc_bunch        = desc_reg[RSTORE_ADDR_W+TSTORE_ADDR_W+`BCP_EVENT_W+:`BCP_BUNCH_W];
  assign desc_nstrip       = desc_reg[DESC_W-2-4*CNT+:CNT];
  assign desc_nside        = desc_reg[DESC_W-2-5*CNT+:CNT];
  assign desc_ntower       = desc_reg[DESC_W-2-3*CNT+:CNT];
  assign desc_nresult      = desc_reg[DESC_W-2-2*CNT+:CNT];
  assign desc_njet         = desc_reg[DESC_W-2-CNT+:CNT];
  assign desc_nentries     = {1'b0, desc_nresult} + {1'b0, desc_njet} + {1'b0, desc_nside};
  assign desc_ngroups      = {1'b0, desc_ntower} + {1'b0, desc_nstrip};
  assign phase_slices      = strip_phase_reg ? desc_nstrip : desc_ntower;
  assign desc_jet_base     = desc_result_base + {{(RSTORE_ADDR_W - CNT) {1'b0}}, desc_nresult};
  assign desc_side_base    = desc_jet_base + {{(RSTORE_ADDR_W - CNT) {1'b0}}, desc_njet};
  assign desc_truncated    = desc_reg[DESC_W-2];
  assign desc_lost         = desc_reg[DESC_W-1];

  assign slice_tower_addr  = desc_tower_base + {{(TSTORE_ADDR_W - ENTRY_W) {1'b0}}, entry_reg};
  assign slice_result_addr = desc_result_base + {{(RSTORE_ADDR_W - CNT) {1'b0}}, slice_reg};
  assign slice_jet_addr    = desc_jet_base + {{(RSTORE_ADDR_W - CNT) {1'b0}}, slice_reg};
  assign slice_side_addr   = desc_side_base + {{(RSTORE_ADDR_W - CNT) {1'b0}}, slice_reg};

  assign meta_words        = meta_header_reg[38:32];
  assign status_pick       = word_reg[1:0] - 2'd1;
  assign meta_empty        = meta_header_reg[20];
  assign credit            = ({1'b0, item_stored} + {4'd0, s1_valid_reg}) < ITEM_DEPTH;

  always @(*) begin
    pair_pick        = {PICK_W{1'b0}};
    pair_pick_onehot = {UNITS{1'b0}};
    for (i = UNITS - 1; i >= 0; i = i - 1) begin
      if (pairs_left_reg[i]) begin
        pair_pick = i[PICK_W-1:0];
      end
    end
    pair_pick_onehot[pair_pick] = 1'b1;
  end

  always @(*) begin
    state_next       = state_reg;
    slice_next       = slice_reg;
    entry_next       = entry_reg;
    strip_phase_next = strip_phase_reg;
    word_next        = word_reg;
    count_next       = count_reg;
    pairs_left_next  = pairs_left_reg;
    desc_read        = 1'b0;
    issue            = 1'b0;
    issue_meta       = 1'b0;
    issue_result     = 1'b0;
    issue_jet        = 1'b0;
    issue_side       = 1'b0;
    issue_type       = ITEM_WORD;
    issue_word       = {WORD{1'b0}};
    issue_last       = 1'b0;
    if (strip_phase_reg) begin
      issue_mask = {10'd0, meta_enable_reg[pair_pick*2+:2]};
      issue_part = pair_pick[1:0];
      issue_tile = pair_pick[6:2];
    end else begin
      issue_mask = meta_enable_reg[pair_pick*12+:12];
      issue_part = {1'b0, pair_pick[0]};
      issue_tile = pair_pick[5:1];
    end
    issue_result_word = word_reg;
    meta_read         = 1'b0;
    tile_read         = 1'b0;
    result_read       = 1'b0;
    jet_read          = 1'b0;
    side_read         = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        if (event_waiting) begin
          desc_read  = 1'b1;
          state_next = ST_DESC;
        end
      end
      ST_DESC: state_next = ST_WAIT;
      ST_WAIT: begin
        if (event_copied) begin
          slice_next       = {CNT{1'b0}};
          entry_next       = {ENTRY_W{1'b0}};
          strip_phase_next = 1'b0;
          word_next        = 4'd0;
          state_next       = (desc_ntower != 0) ? ST_META : ST_HEADER;
        end
      end
      ST_META: begin
        if (!tower_write && !header_write) begin
          meta_read  = 1'b1;
          issue      = 1'b1;
          issue_meta = 1'b1;
          state_next = ST_META_WAIT;
        end
      end
      ST_META_WAIT:
      state_next = ((slice_reg == 0) && !strip_phase_reg) ? ST_HEADER : ST_SLICE_WORDS;
      ST_HEADER: begin
        if (credit) begin
          issue = 1'b1;
          issue_word = {
            HEADER_MARK,
            2'd0,
            desc_nside,
            desc_nstrip,
            desc_njet,
            event_empty,
            desc_lost,
            desc_truncated,
            desc_nresult,
            desc_ntower,
            desc_bunch,
            desc_event
          };
          count_next = 16'd1;
          if (desc_ntower != 0) begin
            state_next = ST_SLICE_WORDS;
          end else if (desc_nresult != 0) begin
            state_next = ST_RESULT;
          end else if (desc_njet != 0) begin
            state_next = ST_JET;
          end else if (desc_nside != 0) begin
            state_next = ST_SIDE;
          end else begin
            state_next = ST_TRAILER;
          end
        end
      end
      ST_SLICE_WORDS: begin
        if (credit) begin
          issue      = 1'b1;
          issue_word = (word_reg == 0) ? meta_header_reg : meta_status_reg[status_pick*WORD+:WORD];
          if (word_reg == 0) begin
            count_next = count_reg + 16'd5 + {9'd0, meta_words};
          end
          if (word_reg == 4) begin
            word_next = 4'd0;
            if (meta_empty || (pairs_left_reg == 0)) begin
              state_next = ST_FLUSH;
            end else begin
              state_next = ST_PACK;
            end
          end else begin
            word_next = word_reg + 1'b1;
          end
        end
      end
      ST_PACK: begin
        if (pairs_left_reg == 0) begin
          state_next = ST_FLUSH;
        end else if (credit && !tower_write) begin
          issue           = 1'b1;
          issue_type      = strip_phase_reg ? ITEM_GROUPS : ITEM_PAIR;
          tile_read       = 1'b1;
          pairs_left_next = pairs_left_reg & ~pair_pick_onehot;
        end
      end
      ST_FLUSH: begin
        if (credit) begin
          issue      = 1'b1;
          issue_type = ITEM_FLUSH;
          word_next  = 4'd0;
          entry_next = entry_reg + 1'b1;
          if (slice_reg + 1'b1 != phase_slices) begin
            slice_next = slice_reg + 1'b1;
            state_next = ST_META;
          end else if (!strip_phase_reg && (desc_nstrip != 0)) begin
            slice_next       = {CNT{1'b0}};
            strip_phase_next = 1'b1;
            state_next       = ST_META;
          end else begin
            slice_next = {CNT{1'b0}};
            if (desc_nresult != 0) begin
              state_next = ST_RESULT;
            end else if (desc_njet != 0) begin
              state_next = ST_JET;
            end else if (desc_nside != 0) begin
              state_next = ST_SIDE;
            end else begin
              state_next = ST_TRAILER;
            end
          end
        end
      end
      ST_RESULT: begin
        if (credit && !result_write) begin
          issue        = 1'b1;
          issue_result = 1'b1;
          result_read  = 1'b1;
          count_next   = count_reg + 16'd1;
          if (word_reg == `BCP_WORDS_PER_XING - 1) begin
            word_next = 4'd0;
            if (slice_reg + 1'b1 != desc_nresult) begin
              slice_next = slice_reg + 1'b1;
            end else begin
              slice_next = {CNT{1'b0}};
              if (desc_njet != 0) begin
                state_next = ST_JET;
              end else if (desc_nside != 0) begin
                state_next = ST_SIDE;
              end else begin
                state_next = ST_TRAILER;
              end
            end
          end else begin
            word_next = word_reg + 1'b1;
          end
        end
      end
      ST_JET: begin
        if (credit && !jet_write) begin
          issue        = 1'b1;
          issue_result = 1'b1;
          issue_jet    = 1'b1;
          jet_read     = 1'b1;
          count_next   = count_reg + 16'd1;
          if (word_reg == `BCP_JET_SLICE_WORDS - 1) begin
            word_next = 4'd0;
            if (slice_reg + 1'b1 != desc_njet) begin
              slice_next = slice_reg + 1'b1;
            end else begin
              slice_next = {CNT{1'b0}};
              state_next = (desc_nside != 0) ? ST_SIDE : ST_TRAILER;
            end
          end else begin
            word_next = word_reg + 1'b1;
          end
        end
      end
      ST_SIDE: begin
        if (credit && !side_write) begin
          issue        = 1'b1;
          issue_result = 1'b1;
          issue_side   = 1'b1;
          side_read    = 1'b1;
          count_next   = count_reg + 16'd1;
          if (word_reg == `BCP_SIDE_ROW_WORDS - 1) begin
            word_next = 4'd0;
            if (slice_reg + 1'b1 != desc_nside) begin
              slice_next = slice_reg + 1'b1;
            end else begin
              state_next = ST_TRAILER;
            end
          end else begin
            word_next = word_reg + 1'b1;
          end
        end
      end
      ST_TRAILER: begin
        if (credit) begin
          issue      = 1'b1;
          issue_last = 1'b1;
          issue_word = {TRAILER_MARK, 16'd0, desc_event, count_reg + 16'd1};
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_IDLE;
      s1_valid_reg <= 1'b0;
    end else begin
      state_reg    <= state_next;
      s1_valid_reg <= issue;
    end
  end

  assign event_done = (state_reg == ST_TRAILER) && (state_next == ST_IDLE);
  assign state      = state_reg;

  always @(posedge clk) begin
    slice_reg          <= slice_next;
    entry_reg          <= entry_next;
    strip_phase_reg    <= strip_phase_next;
    word_reg           <= word_next;
    count_reg          <= count_next;
    s1_meta_reg        <= issue_meta;
    s1_result_reg      <= issue_result;
    s1_jet_reg         <= issue_jet;
    s1_side_reg        <= issue_side;
    s1_type_reg        <= issue_type;
    s1_word_reg        <= issue_word;
    s1_last_reg        <= issue_last;
    s1_free_reg        <= {desc_nentries, desc_ngroups};
    s1_mask_reg        <= issue_mask;
    s1_part_reg        <= issue_part;
    s1_tile_reg        <= issue_tile;
    s1_result_word_reg <= issue_result_word;
    if (state_reg == ST_DESC) begin
      desc_reg <= desc_rdata;
    end
    if (s1_valid_reg && s1_meta_reg) begin
      meta_header_reg <= header_rdata;
      meta_status_reg <= info_rdata[0+:STATUS_BITS];
      meta_enable_reg <= info_rdata[STATUS_BITS+:`BCP_NUM_SLOTS];
      pairs_left_reg  <= meta_pairs;
    end else begin
      pairs_left_reg <= pairs_left_next;
    end
  end

  always @(*) begin
    meta_pairs = {UNITS{1'b0}};
    for (i = 0; i < UNITS; i = i + 1) begin
      if (strip_phase_reg) begin
        meta_pairs[i] = |info_rdata[STATUS_BITS+2*i+:2];
      end else if (i < PAIRS) begin
        meta_pairs[i] = |info_rdata[STATUS_BITS+12*i+:12];
      end
    end
  end

  // s1: read data in, enabled towers of a pair moved to the bottom
  always @(*) begin
    s1_towers       = tile_rdata[s1_tile_reg*TILE_BITS+s1_part_reg[0]*PAIR_BITS+:PAIR_BITS];
    s1_packed       = {PAIR_BITS{1'b0}};
    s1_packed_count = 4'd0;
    s1_rank         = 4'd0;
    for (i = 0; i < 12; i = i + 1) begin
      if (s1_mask_reg[i]) begin
        s1_packed[s1_rank*`BCP_TOWER_W+:`BCP_TOWER_W] = s1_towers[i*`BCP_TOWER_W+:`BCP_TOWER_W];
        s1_rank = s1_rank + 1'b1;
      end
    end
    s1_packed_count = s1_rank;

    // enabled groups of a strip word to the bottom
    s1_strip_word   = tile_rdata[s1_tile_reg*TILE_BITS+s1_part_reg*WORD+:WORD];
    s1_groups       = {WORD{1'b0}};
    s1_group_count  = 4'd0;
    case (s1_mask_reg[1:0])
      2'b01: begin
        s1_groups      = {{GROUP_BITS{1'b0}}, s1_strip_word[0+:GROUP_BITS]};
        s1_group_count = 4'd1;
      end
      2'b10: begin
        s1_groups      = {{GROUP_BITS{1'b0}}, s1_strip_word[GROUP_BITS+:GROUP_BITS]};
        s1_group_count = 4'd1;
      end
      2'b11: begin
        s1_groups      = s1_strip_word;
        s1_group_count = 4'd2;
      end
      default: ;
    endcase
    if (!s1_result_reg) begin
      s1_data_word = s1_word_reg;
    end else if (s1_jet_reg) begin
      s1_data_word = jet_rdata[s1_result_word_reg*WORD+:WORD];
    end else if (s1_side_reg) begin
      s1_data_word = side_rdata[s1_result_word_reg*WORD+:WORD];
    end else begin
      s1_data_word = result_rdata[s1_result_word_reg*WORD+:WORD];
    end
    s1_push = s1_valid_reg && !s1_meta_reg;
    if (s1_type_reg == ITEM_PAIR) begin
      s1_item = {s1_type_reg, 1'b0, s1_free_reg, s1_packed_count, s1_packed};
    end else if (s1_type_reg == ITEM_GROUPS) begin
      s1_item = {
        s1_type_reg, 1'b0, s1_free_reg, s1_group_count, {(PAIR_BITS - WORD) {1'b0}}, s1_groups
      };
    end else begin
      s1_item = {
        s1_type_reg, s1_last_reg, s1_free_reg, 4'd0, {(PAIR_BITS - WORD) {1'b0}}, s1_data_word
      };
    end
  end

  bcp_readout_pipe_fifo #(
      .WIDTH (ITEM_W),
      .DEPTH (ITEM_DEPTH),
      .ADDR_W(3)
  ) u_item_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s1_push),
      .push_data (s1_item),
      .pop       (item_pop),
      .head      (item_head),
      .head_valid(item_valid),
      .stored    (item_stored),
      .full      (item_full)
  );

  assign item_type  = item_head[ITEM_W-1-:2];
  assign item_last  = item_head[ITEM_W-3];
  assign item_free  = item_head[PAIR_BITS+4+:FREE_W];
  assign item_count = item_head[PAIR_BITS+:4];
  assign item_data  = item_head[0+:PAIR_BITS];

  // s2: six towers or two groups a word out of the accumulators, other words
  // pass when both are empty
  always @(*) begin
    emit_full        = (acc_count_reg >= 5'd6) && !out_full;
    acc_after_emit   = emit_full ? acc_count_reg - 5'd6 : acc_count_reg;
    acc_shifted      = emit_full ? (acc_reg >> TOWER_BITS) : acc_reg;
    acc_next         = acc_shifted;
    acc_count_next   = acc_after_emit;
    emit_groups      = (group_count_reg >= 2'd2) && !emit_full && !out_full;
    group_after_emit = emit_groups ? group_count_reg - 2'd2 : group_count_reg;
    group_shifted    = emit_groups ? (group_acc_reg >> WORD) : group_acc_reg;
    group_acc_next   = group_shifted;
    group_count_next = group_after_emit;
    item_pop         = 1'b0;
    out_push         = emit_full || emit_groups;
    if (emit_groups) begin
      out_data = {{(FREE_W + 1) {1'b0}}, group_acc_reg[0+:WORD]};
    end else begin
      out_data = {{(FREE_W + 1) {1'b0}}, {(WORD - TOWER_BITS) {1'b0}}, acc_reg[0+:TOWER_BITS]};
    end
    if (item_valid) begin
      case (item_type)
        ITEM_PAIR: begin
          if (acc_after_emit <= 5'd6) begin
            item_pop = 1'b1;
            acc_next       = acc_shifted | ({{(ACC_BITS - PAIR_BITS) {1'b0}}, item_data} << (acc_after_emit * `BCP_TOWER_W));
            acc_count_next = acc_after_emit + {1'b0, item_count};
          end
        end
        ITEM_GROUPS: begin
          if (group_after_emit <= 2'd1) begin
            item_pop = 1'b1;
            group_acc_next = group_shifted |
                ({{(GROUP_ACC_BITS - WORD) {1'b0}}, item_data[0+:WORD]} << (group_after_emit * GROUP_BITS));
            group_count_next = group_after_emit + item_count[1:0];
          end
        end
        ITEM_FLUSH: begin
          if ((acc_count_reg == 0) && (group_count_reg == 0)) begin
            item_pop = 1'b1;
          end else if ((acc_count_reg < 5'd6) && (acc_count_reg != 0) && !out_full) begin
            item_pop       = 1'b1;
            out_push       = 1'b1;
            acc_next       = {ACC_BITS{1'b0}};
            acc_count_next = 5'd0;
          end else if ((group_count_reg == 2'd1) && (acc_count_reg == 0) && !out_full) begin
            item_pop         = 1'b1;
            out_push         = 1'b1;
            out_data         = {{(FREE_W + 1) {1'b0}}, group_acc_reg[0+:WORD]};
            group_acc_next   = {GROUP_ACC_BITS{1'b0}};
            group_count_next = 2'd0;
          end
        end
        default: begin
          if ((acc_count_reg == 0) && (group_count_reg == 0) && !out_full) begin
            item_pop = 1'b1;
            out_push = 1'b1;
            out_data = {item_free, item_last, item_data[0+:WORD]};
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg         <= {ACC_BITS{1'b0}};
      acc_count_reg   <= 5'd0;
      group_acc_reg   <= {GROUP_ACC_BITS{1'b0}};
      group_count_reg <= 2'd0;
    end else begin
      acc_reg         <= acc_next;
      acc_count_reg   <= acc_count_next;
      group_acc_reg   <= group_acc_next;
      group_count_reg <= group_count_next;
    end
  end

  assign acc_count   = acc_count_reg;
  assign group_count = group_count_reg;

  bcp_readout_pipe_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(3)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (out_push),
      .push_data (out_data),
      .pop       (port_fire),
      .head      (out_head),
      .head_valid(out_valid),
      .stored    (out_stored),
      .full      (out_full)
  );

  assign m_axis_tvalid      = out_valid && rst_n;
  assign m_axis_tdata       = out_head[0+:WORD];
  assign m_axis_tlast       = m_axis_tvalid && out_head[WORD];
  assign port_fire          = out_valid && m_axis_tready;
  assign port_free          = port_fire && out_head[WORD];
  assign port_free_ngroups  = port_free ? out_head[WORD+1+:ENTRY_W] : {ENTRY_W{1'b0}};
  assign port_free_nentries = port_free ? out_head[WORD+1+ENTRY_W+:ENTRY_W] : {ENTRY_W{1'b0}};

endmodule
