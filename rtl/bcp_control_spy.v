`include "bcp_defines.vh"

module bcp_control_spy (
    input wire clk,
    input wire rst_n,

    input wire                    s_xing_valid,
    input wire [`BCP_BUNCH_W-1:0] s_xing_bunch,
    input wire [  `BCP_SEQ_W-1:0] s_xing_seq,

    input wire                  s_release,
    input wire [`BCP_SEQ_W-1:0] s_release_seq,

    input wire                               s_aligned_valid,
    input wire [      `BCP_WORD_INDEX_W-1:0] s_aligned_index,
    input wire [      `BCP_LINKS_DATA_W-1:0] s_aligned_data,
    input wire [           `BCP_BUNCH_W-1:0] s_aligned_bunch,
    input wire [        `BCP_ALL_LSTS_W-1:0] s_aligned_status,
    input wire [`BCP_STRIP_LINKS_DATA_W-1:0] s_aligned_strip_data,

    input wire                            s_row_valid,
    input wire [      `BCP_NUM_LINKS-1:0] s_row_zeroed,
    input wire [  `BCP_MAP_VERSION_W-1:0] s_row_map_version,
    input wire                            s_strip_row_valid,
    input wire [`BCP_NUM_STRIP_LINKS-1:0] s_strip_row_zeroed,
    input wire [  `BCP_MAP_VERSION_W-1:0] s_strip_row_map_version,

    input wire [     `BCP_SIDE_DELAY_W-1:0] s_side_delay,
    input wire                              s_side_aligned_valid,
    input wire [     `BCP_WORD_INDEX_W-1:0] s_side_aligned_index,
    input wire [`BCP_SIDE_LINKS_DATA_W-1:0] s_side_aligned_data,
    input wire [      `BCP_SIDE_LSTS_W-1:0] s_side_aligned_status,
    input wire [          `BCP_BUNCH_W-1:0] s_side_aligned_bunch,
    input wire [            `BCP_SEQ_W-1:0] s_side_aligned_seq,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam LINKS = `BCP_NUM_RX_LINKS;
  localparam MAIN_LINKS = `BCP_NUM_ALL_LINKS;
  localparam SIDE_LINKS = `BCP_NUM_SIDE_LINKS;
  localparam TOWER_LINKS = `BCP_NUM_LINKS;
  localparam LANE_W = 5;
  localparam [LANE_W-1:0] FIRST_STRIP = `BCP_FIRST_STRIP_LINK;
  localparam [LANE_W-1:0] FIRST_SIDE = `BCP_FIRST_SIDE_LINK;
  localparam [1:0] REGION_STRIP = `BCP_REGION_STRIP_PLAY;
  localparam [1:0] REGION_SIDE = `BCP_REGION_SIDE_PLAY;

  // stored crossings waiting for their side release, at most 56 at SIDE_DELAY 511
  localparam WAITING = 64;
  localparam WAITING_W = 6;
  localparam SIDE_LEFT_W = 10;
  localparam MAP_W = `BCP_MAP_VERSION_W;
  localparam [SIDE_LEFT_W-1:0] SIDE_TAIL = `BCP_SIDE_RELEASE_OFFSET + `BCP_WORDS_PER_XING + 1;
  localparam DATA_W = `BCP_REG_DATA_W;
  localparam ADDR_W = `BCP_PLAY_ADDR_W;
  localparam COUNT_W = `BCP_SPY_XINGS_W;
  localparam [COUNT_W-1:0] CROSSINGS_RESET = 1;
  localparam [DATA_W-1:0] CROSSINGS_MAX = `BCP_SPY_XINGS_MAX;
  localparam [`BCP_WORD_INDEX_W-1:0] LAST_WORD = `BCP_WORDS_PER_XING - 1;

  localparam [5:0] WORD_START = 6'h00;
  localparam [5:0] WORD_CROSSINGS = 6'h01;
  localparam [5:0] WORD_CTRL = 6'h02;
  localparam [5:0] WORD_STATUS = 6'h03;
  localparam [4:0] WINDOW_FIRST = 5'd20;
  localparam [4:0] WINDOW_LAST = 5'd31;
  localparam [4:0] STRIP_WINDOW_LAST = WINDOW_FIRST + `BCP_NUM_STRIP_LINKS - 1;
  localparam [4:0] SIDE_WINDOW_LAST = WINDOW_FIRST + `BCP_NUM_SIDE_LINKS - 1;

  localparam [1:0] CMD_ARM = 2'b01;
  localparam [1:0] CMD_STOP = 2'b10;
  localparam [1:0] CMD_BOTH = 2'b11;

  // registers and capture state
  reg  [         `BCP_BUNCH_W-1:0] start_reg;
  reg  [              COUNT_W-1:0] crossings_reg;
  reg                              armed_reg;
  reg                              found_reg;
  reg  [           `BCP_SEQ_W-1:0] start_seq_reg;
  reg                              running_reg;
  reg                              stop_reg;
  reg                              done_reg;
  reg  [              COUNT_W-1:0] claimed_reg;
  reg  [              COUNT_W-1:0] stored_reg;
  reg  [         `BCP_BUNCH_W-1:0] first_bunch_reg;
  reg  [                 ADDR_W:0] high_water_reg;

  // capture path
  reg                              claim_d1_reg;
  reg                              claim_d2_reg;
  reg                              claim_d3_reg;
  reg                              frame_claimed_reg;
  reg                              word_valid_reg;
  reg  [    `BCP_WORD_INDEX_W-1:0] word_index_reg;
  reg  [`BCP_ALL_LINKS_DATA_W-1:0] word_data_reg;
  reg  [      `BCP_ALL_LSTS_W-1:0] word_status_reg;
  reg  [         `BCP_BUNCH_W-1:0] word_bunch_reg;
  reg  [               ADDR_W-1:0] write_ptr_reg;
  reg                              stored_d1_reg;
  reg                              stored_d2_reg;
  reg  [         `BCP_BUNCH_W-1:0] stored_bunch_d1_reg;
  reg  [         `BCP_BUNCH_W-1:0] stored_bunch_d2_reg;

  // register bus
  reg                              ack_reg;
  reg                              err_reg;
  reg  [               DATA_W-1:0] rdata_reg;
  reg                              buffer_read_reg;
  reg                              buffer_high_reg;
  reg                              buffer_written_reg;
  reg  [               LANE_W-1:0] buffer_link_reg;

  // address decode
  wire                             request;
  wire [                      1:0] region;
  wire                             tower_region;
  wire                             side_window;
  wire [                     13:0] offset;
  wire                             in_block;
  wire [                      4:0] window;
  wire                             in_window;
  wire [               LANE_W-1:0] region_first;
  wire [               LANE_W-1:0] region_end;
  wire [               LANE_W-1:0] window_lane;
  wire [               ADDR_W-1:0] buffer_addr;
  wire [                      1:0] command;

  assign request = s_reg_sel && (s_reg_write || s_reg_read);
  assign region = s_reg_addr[15:14];
  assign tower_region = (region != REGION_STRIP) && (region != REGION_SIDE);
  assign side_window = (region == REGION_SIDE);
  assign offset = s_reg_addr[13:0];
  assign in_block = (offset[13:6] == 8'd1) && tower_region;
  assign window = offset[13:9];
  assign region_first = side_window ? FIRST_SIDE : (region == REGION_STRIP) ? FIRST_STRIP :
      {LANE_W{1'b0}};
  assign region_end = side_window ? SIDE_WINDOW_LAST : (region == REGION_STRIP) ? STRIP_WINDOW_LAST :
      WINDOW_LAST;
  assign in_window = (window >= WINDOW_FIRST) && (window <= region_end);
  assign window_lane = window - WINDOW_FIRST + region_first;
  assign buffer_addr = offset[8:1];
  assign command = s_reg_wdata[1:0];

  // releases of crossings before the start crossing are not captured
  wire [`BCP_SEQ_W-1:0] seq_distance;
  wire                  release_behind;

  assign seq_distance   = s_release_seq - start_seq_reg;
  assign release_behind = seq_distance[`BCP_SEQ_W-1];

  // capture start and claims
  wire start_now;
  wire claim_now;
  wire busy;
  wire running_now;
  wire arm_cmd;
  wire stop_cmd;

  assign start_now = armed_reg && found_reg && s_release && !release_behind;
  assign claim_now   = start_now || (running_reg && !stop_reg && s_release && (claimed_reg != crossings_reg));
  assign running_now = running_reg || start_now;
  assign busy = armed_reg || running_reg;

  // side buffers are written until 14 cycles after the side release of the last crossing
  reg  [SIDE_LEFT_W-1:0] side_left_reg;
  reg  [SIDE_LEFT_W-1:0] side_earlier_reg;
  wire                   side_running;

  assign side_running = running_now || (side_left_reg != {SIDE_LEFT_W{1'b0}})
      || (side_earlier_reg != {SIDE_LEFT_W{1'b0}});

  // register access
  reg err_now;
  reg [DATA_W-1:0] rdata_now;
  reg buffer_access;

  always @(*) begin
    err_now       = 1'b0;
    rdata_now     = {DATA_W{1'b0}};
    buffer_access = 1'b0;
    if (in_block) begin
      case (offset[5:0])
        WORD_START: begin
          rdata_now = {{(DATA_W - `BCP_BUNCH_W) {1'b0}}, start_reg};
          err_now   = s_reg_write && (busy || s_reg_wdata > `BCP_BUNCH_LAST);
        end
        WORD_CROSSINGS: begin
          rdata_now = {{(DATA_W - COUNT_W) {1'b0}}, crossings_reg};
          err_now   = s_reg_write && (busy || s_reg_wdata == 0 || s_reg_wdata > CROSSINGS_MAX);
        end
        WORD_CTRL: begin
          err_now = s_reg_write && ((command == CMD_BOTH) || (command == CMD_ARM && busy));
        end
        WORD_STATUS: begin
          rdata_now = {
            4'd0,
            first_bunch_reg,
            3'd0,
            stored_reg,
            4'd0,
            side_running,
            done_reg,
            running_now,
            armed_reg && !start_now
          };
          err_now = s_reg_write;
        end
        default: err_now = 1'b1;
      endcase
    end else if (in_window) begin
      err_now       = s_reg_write || running_now || (side_window && side_running);
      buffer_access = !err_now;
    end else begin
      err_now = 1'b1;
    end
    if (err_now) rdata_now = {DATA_W{1'b0}};
  end

  assign arm_cmd  = request && s_reg_write && in_block && (offset[5:0] == WORD_CTRL) && !err_now
      && (command == CMD_ARM);
  assign stop_cmd = request && s_reg_write && in_block && (offset[5:0] == WORD_CTRL) && !err_now
      && (command == CMD_STOP);

  // capture state
  wire [COUNT_W-1:0] claimed_next;
  wire [COUNT_W-1:0] stored_next;
  wire               stop_next;
  wire               finish;

  assign claimed_next = claimed_reg + claim_now;
  assign stored_next = stored_reg + stored_d2_reg;
  assign stop_next = stop_reg || (stop_cmd && running_now);
  assign finish       = running_now && (stored_next == claimed_next)
      && ((claimed_next == crossings_reg) || stop_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      start_reg       <= {`BCP_BUNCH_W{1'b0}};
      crossings_reg   <= CROSSINGS_RESET;
      armed_reg       <= 1'b0;
      found_reg       <= 1'b0;
      running_reg     <= 1'b0;
      stop_reg        <= 1'b0;
      done_reg        <= 1'b0;
      claimed_reg     <= {COUNT_W{1'b0}};
      stored_reg      <= {COUNT_W{1'b0}};
      first_bunch_reg <= {`BCP_BUNCH_W{1'b0}};
      high_water_reg  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (request && s_reg_write && !err_now && in_block && offset[5:0] == WORD_START) begin
        start_reg <= s_reg_wdata[`BCP_BUNCH_W-1:0];
      end
      if (request && s_reg_write && !err_now && in_block && offset[5:0] == WORD_CROSSINGS) begin
        crossings_reg <= s_reg_wdata[COUNT_W-1:0];
      end

      // the first record with the start bunch number after the arm
      if (armed_reg && !found_reg && s_xing_valid && s_xing_bunch == start_reg) begin
        found_reg <= 1'b1;
      end

      if (arm_cmd) begin
        armed_reg       <= 1'b1;
        found_reg       <= 1'b0;
        done_reg        <= 1'b0;
        stop_reg        <= 1'b0;
        claimed_reg     <= {COUNT_W{1'b0}};
        stored_reg      <= {COUNT_W{1'b0}};
        first_bunch_reg <= {`BCP_BUNCH_W{1'b0}};
      end else begin
        if (start_now || (stop_cmd && armed_reg)) armed_reg <= 1'b0;
        claimed_reg <= claimed_next;
        stored_reg  <= stored_next;
        stop_reg    <= stop_next && !finish;
        if (stored_d2_reg && stored_reg == 0) first_bunch_reg <= stored_bunch_d2_reg;
        if (finish) done_reg <= 1'b1;
      end
      running_reg <= running_now && !finish;

      if (word_valid_reg && word_index_reg == LAST_WORD && {1'b0, write_ptr_reg} >= high_water_reg) begin
        high_water_reg <= write_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (armed_reg && !found_reg && s_xing_valid) start_seq_reg <= s_xing_seq;
  end

  // the aligned words one cycle late, so that word 9 meets the mappers' row records
  always @(posedge clk) begin
    if (!rst_n) begin
      claim_d1_reg      <= 1'b0;
      claim_d2_reg      <= 1'b0;
      claim_d3_reg      <= 1'b0;
      frame_claimed_reg <= 1'b0;
      word_valid_reg    <= 1'b0;
      stored_d1_reg     <= 1'b0;
      stored_d2_reg     <= 1'b0;
    end else begin
      claim_d1_reg <= claim_now;
      claim_d2_reg <= claim_d1_reg;
      claim_d3_reg <= claim_d2_reg;
      if (s_aligned_valid && s_aligned_index == 0) frame_claimed_reg <= claim_d2_reg;
      word_valid_reg <= s_aligned_valid && ((s_aligned_index == 0) ? claim_d2_reg : frame_claimed_reg);
      stored_d1_reg <= word_valid_reg && (word_index_reg == LAST_WORD);
      stored_d2_reg <= stored_d1_reg;
    end
  end

  always @(posedge clk) begin
    word_index_reg      <= s_aligned_index;
    word_data_reg       <= {s_aligned_strip_data, s_aligned_data};
    word_status_reg     <= s_aligned_status;
    word_bunch_reg      <= s_aligned_bunch;
    stored_bunch_d1_reg <= word_bunch_reg;
    stored_bunch_d2_reg <= stored_bunch_d1_reg;
    if (arm_cmd) write_ptr_reg <= {ADDR_W{1'b0}};
    else if (word_valid_reg) write_ptr_reg <= write_ptr_reg + 1'b1;
  end

  // side release of each stored crossing, by sequence number. A crossing whose side release
  // was dropped is forgotten at the next side release or when the side buffers settle.
  reg  [        `BCP_SEQ_W-1:0] waiting_seq     [0:WAITING-1];
  reg  [           COUNT_W-1:0] waiting_slot    [0:WAITING-1];
  reg  [`BCP_MAP_VERSION_W-1:0] waiting_map     [0:WAITING-1];
  reg  [           WAITING-1:0] waiting_valid;
  reg  [         WAITING_W-1:0] waiting_wr_reg;
  reg  [         WAITING_W-1:0] waiting_map_reg;
  wire [           WAITING-1:0] side_equal;
  wire [           WAITING-1:0] side_match;
  wire [           WAITING-1:0] side_passed;
  wire [    ADDR_W*WAITING-1:0] base_column;
  wire [     MAP_W*WAITING-1:0] map_column;
  wire [            ADDR_W-1:0] side_match_base;
  wire [             MAP_W-1:0] side_match_map;
  wire                          side_first;
  genvar item;
  genvar bit_index;

  assign side_first = s_side_aligned_valid && (s_side_aligned_index == 0);

  // entry compare, with bit b of entry e at b * WAITING + e in the columns
  generate
    for (item = 0; item < WAITING; item = item + 1) begin : g_waiting
      wire [`BCP_SEQ_W-1:0] distance = s_side_aligned_seq - waiting_seq[item];
      wire [    ADDR_W-1:0] base = waiting_slot[item] * `BCP_WORDS_PER_XING;

      assign side_equal[item]  = waiting_valid[item] && (distance == 0);
      assign side_match[item]  = side_first && side_equal[item];
      assign side_passed[item] = side_first && !distance[`BCP_SEQ_W-1];

      for (bit_index = 0; bit_index < ADDR_W; bit_index = bit_index + 1) begin : g_base
        assign base_column[bit_index*WAITING+item] = base[bit_index];
      end
      for (bit_index = 0; bit_index < MAP_W; bit_index = bit_index + 1) begin : g_map
        assign map_column[bit_index*WAITING+item] = waiting_map[item][bit_index];
      end
    end

    // the one equal entry, kept apart from the word index, which arrives late
    for (bit_index = 0; bit_index < ADDR_W; bit_index = bit_index + 1) begin : g_base_select
      assign side_match_base[bit_index] = |(side_equal & base_column[bit_index*WAITING+:WAITING]);
    end
    for (bit_index = 0; bit_index < MAP_W; bit_index = bit_index + 1) begin : g_map_select
      assign side_match_map[bit_index] = |(side_equal & map_column[bit_index*WAITING+:WAITING]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_valid <= {WAITING{1'b0}};
      waiting_wr_reg <= {WAITING_W{1'b0}};
      waiting_map_reg <= {WAITING_W{1'b0}};
      side_left_reg <= {SIDE_LEFT_W{1'b0}};
      side_earlier_reg <= {SIDE_LEFT_W{1'b0}};
    end else begin
      waiting_valid <= waiting_valid & ~side_passed;
      if (!side_running) waiting_valid <= {WAITING{1'b0}};
      if (claim_now) begin
        waiting_valid[waiting_wr_reg] <= 1'b1;
        waiting_wr_reg                <= waiting_wr_reg + 1'b1;
      end
      if (word_valid_reg && word_index_reg == LAST_WORD) waiting_map_reg <= waiting_map_reg + 1'b1;

      // The last claimed crossing loads the count, even when it holds more, because an earlier
      // crossing whose side release is dropped must not hold bit 3. Its side delay is active from
      // its release + 3.
      if (claim_d3_reg) begin
        side_left_reg <= SIDE_TAIL + s_side_delay;
      end else if (side_left_reg != {SIDE_LEFT_W{1'b0}}) begin
        side_left_reg <= side_left_reg - 1'b1;
      end

      // the count of the capture before an arm runs on
      if (arm_cmd && side_left_reg > side_earlier_reg) begin
        side_earlier_reg <= side_left_reg - 1'b1;
      end else if (side_earlier_reg != {SIDE_LEFT_W{1'b0}}) begin
        side_earlier_reg <= side_earlier_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (claim_now) begin
      waiting_seq[waiting_wr_reg]  <= s_release_seq;
      waiting_slot[waiting_wr_reg] <= claimed_reg;
    end
    if (word_valid_reg && word_index_reg == LAST_WORD)
      waiting_map[waiting_map_reg] <= s_row_map_version;
  end

  // side words one cycle late, as the aligned words
  reg                               side_frame_reg;
  reg                               side_valid_reg;
  reg  [     `BCP_WORD_INDEX_W-1:0] side_index_reg;
  reg  [                ADDR_W-1:0] side_base_reg;
  reg  [                ADDR_W-1:0] side_addr_reg;
  reg  [`BCP_SIDE_LINKS_DATA_W-1:0] side_data_reg;
  reg  [      `BCP_SIDE_LSTS_W-1:0] side_status_reg;
  reg  [          `BCP_BUNCH_W-1:0] side_bunch_reg;
  reg  [    `BCP_MAP_VERSION_W-1:0] side_map_reg;
  reg  [       `BCP_PLAY_DEPTH-1:0] side_written_reg;
  wire                              side_hit;

  assign side_hit = |side_match;

  always @(posedge clk) begin
    if (!rst_n) begin
      side_frame_reg   <= 1'b0;
      side_valid_reg   <= 1'b0;
      side_written_reg <= {`BCP_PLAY_DEPTH{1'b0}};
    end else begin
      if (side_first) side_frame_reg <= side_hit;
      side_valid_reg <= s_side_aligned_valid && (side_first ? side_hit : side_frame_reg);
      if (side_valid_reg) side_written_reg[side_addr_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (side_first) begin
      side_base_reg <= side_match_base;
      side_map_reg  <= side_match_map;
    end
    side_index_reg <= s_side_aligned_index;
    side_addr_reg <= (side_first ? side_match_base : side_base_reg)
        + {{(ADDR_W - `BCP_WORD_INDEX_W) {1'b0}}, s_side_aligned_index};
    side_data_reg <= s_side_aligned_data;
    side_status_reg <= s_side_aligned_status;
    side_bunch_reg <= s_side_aligned_bunch;
  end

  // spy buffers
  wire [LINKS*`BCP_WORD_W-1:0] ram_rdata;
  wire [       MAIN_LINKS-1:0] row_zeroed;

  assign row_zeroed = {s_strip_row_zeroed, s_row_zeroed};

  genvar link;
  generate
    for (link = 0; link < MAIN_LINKS; link = link + 1) begin : g_buffer
      reg  [       `BCP_WORD_W-1:0] write_word;
      wire [`BCP_MAP_VERSION_W-1:0] map_version;
      wire                          read_en;

      assign map_version = (link < TOWER_LINKS) ? s_row_map_version : s_strip_row_map_version;

      always @(*) begin
        write_word = word_data_reg[link*`BCP_WORD_W+:`BCP_WORD_W];
        if (word_index_reg == LAST_WORD) begin
          write_word = {
            4'd0,
            map_version,
            word_bunch_reg,
            row_zeroed[link],
            word_status_reg[link*`BCP_LST_W+:`BCP_LST_W-1],
            word_data_reg[link*`BCP_WORD_W+:`BCP_CRC_W]
          };
        end
      end

      assign read_en = request && buffer_access && (window_lane == link);

      bcp_ram_1p #(
          .WIDTH (`BCP_WORD_W),
          .DEPTH (`BCP_PLAY_DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (word_valid_reg || read_en),
          .we   (word_valid_reg),
          .addr (word_valid_reg ? write_ptr_reg : buffer_addr),
          .wdata(write_word),
          .rdata(ram_rdata[link*`BCP_WORD_W+:`BCP_WORD_W])
      );
    end
  endgenerate

  generate
    for (link = 0; link < SIDE_LINKS; link = link + 1) begin : g_side_buffer
      reg  [`BCP_WORD_W-1:0] write_word;
      wire                   read_en;

      always @(*) begin
        write_word = side_data_reg[link*`BCP_WORD_W+:`BCP_WORD_W];
        if (side_index_reg == LAST_WORD) begin
          write_word = {
            4'd0,
            side_map_reg,
            side_bunch_reg,
            side_status_reg[link*`BCP_LST_W+:`BCP_LST_W],
            side_data_reg[link*`BCP_WORD_W+:`BCP_CRC_W]
          };
        end
      end

      assign read_en = request && buffer_access && (window_lane == FIRST_SIDE + link);

      bcp_ram_1p #(
          .WIDTH (`BCP_WORD_W),
          .DEPTH (`BCP_PLAY_DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (side_valid_reg || read_en),
          .we   (side_valid_reg),
          .addr (side_valid_reg ? side_addr_reg : buffer_addr),
          .wdata(write_word),
          .rdata(ram_rdata[(MAIN_LINKS+link)*`BCP_WORD_W+:`BCP_WORD_W])
      );
    end
  endgenerate

  // register bus answer
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg         <= 1'b0;
      buffer_read_reg <= 1'b0;
    end else begin
      ack_reg         <= request;
      buffer_read_reg <= request && buffer_access;
    end
  end

  always @(posedge clk) begin
    if (request) begin
      err_reg <= err_now;
      rdata_reg <= rdata_now;
      buffer_high_reg <= offset[0];
      buffer_link_reg <= window_lane;
      buffer_written_reg <= side_window ? side_written_reg[buffer_addr] :
          ({1'b0, buffer_addr} < high_water_reg);
    end
  end

  reg [`BCP_WORD_W-1:0] buffer_word;
  integer index;

  always @(*) begin
    buffer_word = {`BCP_WORD_W{1'b0}};
    for (index = 0; index < LINKS; index = index + 1) begin
      if (buffer_link_reg == index[LANE_W-1:0])
        buffer_word = ram_rdata[index*`BCP_WORD_W+:`BCP_WORD_W];
    end
    if (!buffer_written_reg) buffer_word = {`BCP_WORD_W{1'b0}};
  end

  assign m_reg_ack = ack_reg;
  assign m_reg_err = ack_reg && err_reg;
  assign m_reg_rdata = !ack_reg ? {DATA_W{1'b0}} :
      buffer_read_reg ? (buffer_high_reg ? buffer_word[`BCP_WORD_W-1:DATA_W] : buffer_word[DATA_W-1:0]) :
      rdata_reg;

  // the rows' other fields are not captured, and the aligner's ZEROED bit is always clear
  wire                  unused_row;
  reg  [MAIN_LINKS-1:0] word_status_zeroed;

  always @(*) begin
    for (index = 0; index < MAIN_LINKS; index = index + 1) begin
      word_status_zeroed[index] = word_status_reg[index*`BCP_LST_W+`BCP_LST_ZEROED];
    end
  end

  assign unused_row = &{
    1'b0, s_row_valid, s_strip_row_valid, seq_distance[`BCP_SEQ_W-2:0], word_status_zeroed
  };

endmodule
