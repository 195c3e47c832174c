`include "bcp_defines.vh"

module bcp_control_play #(
    parameter RECORDS = 64
) (
    input wire clk,
    input wire rst_n,

    input wire                         s_xing_valid,
    input wire [     `BCP_BUNCH_W-1:0] s_xing_bunch,
    input wire [`BCP_SIDE_DELAY_W-1:0] s_xing_side_delay,
    input wire                         s_xing_side_drop,
    input wire [`BCP_SIDE_DELAY_W-1:0] s_side_delay_shadow,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err,

    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_select,
    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_valid,
    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_sof,
    output wire [`BCP_NUM_RX_LINKS*`BCP_WORD_W-1:0] m_play_data,
    output wire [`BCP_NUM_RX_LINKS-1:0] m_play_resync
);

  localparam LINKS = `BCP_NUM_RX_LINKS;
  localparam MAIN_LINKS = `BCP_NUM_ALL_LINKS;
  localparam LANE_W = 5;
  localparam [LANE_W-1:0] TOWER_LINKS = `BCP_NUM_LINKS;
  localparam [LANE_W-1:0] STRIP_LINKS = `BCP_NUM_STRIP_LINKS;
  localparam [LANE_W-1:0] SIDE_LINKS = `BCP_NUM_SIDE_LINKS;
  localparam [LANE_W-1:0] FIRST_STRIP = `BCP_FIRST_STRIP_LINK;
  localparam [LANE_W-1:0] FIRST_SIDE = `BCP_FIRST_SIDE_LINK;
  localparam RECORD_W = $clog2(RECORDS);
  localparam TIME_W = 10;
  localparam PENDING_W = 7;

  // a side slot is up to 805 cycles after its sample, so a side lane keeps up to 82 samples
  localparam SIDE_DEPTH = 128;
  localparam SIDE_PTR_W = 7;
  localparam [TIME_W-1:0] SIDE_OFFSET = `BCP_SIDE_RELEASE_OFFSET;
  localparam [TIME_W:0] SIDE_SPACING = `BCP_WORDS_PER_XING;

  // region of the transfer
  localparam [1:0] REGION_STRIP = `BCP_REGION_STRIP_PLAY;
  localparam [1:0] REGION_SIDE = `BCP_REGION_SIDE_PLAY;
  localparam DATA_W = `BCP_REG_DATA_W;

  localparam [`BCP_PLAY_FRAMES_W-1:0] LENGTH_RESET = 1;
  localparam [DATA_W-1:0] LENGTH_MAX = `BCP_PLAY_FRAMES_MAX;
  localparam [DATA_W-1:0] DELAY_MAX = (1 << `BCP_PLAY_DELAY_W) - 1;

  // word offsets in the region, register block and buffer windows
  localparam [5:0] WORD_ENABLE = 6'h00;
  localparam [5:0] WORD_RAW = 6'h01;
  localparam [5:0] WORD_ACTIVE = 6'h02;
  localparam [1:0] GROUP_LENGTH = 2'd1;
  localparam [1:0] GROUP_DELAY = 2'd2;
  localparam [4:0] WINDOW_FIRST = 5'd8;

  // registers
  reg  [             LINKS-1:0] enable_reg;
  reg  [             LINKS-1:0] raw_reg;
  reg  [`BCP_PLAY_FRAMES_W-1:0] length_reg      [     0:LINKS-1];
  reg  [ `BCP_PLAY_DELAY_W-1:0] delay_reg       [     0:LINKS-1];
  reg  [            DATA_W-1:0] hold_reg;

  // crossing records, shared by the links
  reg  [            TIME_W-1:0] record_time     [   0:RECORDS-1];
  reg  [      `BCP_BUNCH_W-1:0] record_bunch    [   0:RECORDS-1];
  reg  [        MAIN_LINKS-1:0] record_enable   [   0:RECORDS-1];
  reg  [        MAIN_LINKS-1:0] record_raw      [   0:RECORDS-1];
  reg  [          RECORD_W-1:0] record_wr_reg;
  reg  [          RECORD_W-1:0] record_rd_reg   [0:MAIN_LINKS-1];
  reg  [            TIME_W-1:0] now_reg;

  // register bus
  reg                           ack_reg;
  reg                           err_reg;
  reg  [            DATA_W-1:0] rdata_reg;
  reg                           buffer_read_reg;
  reg                           buffer_high_reg;
  reg  [            LANE_W-1:0] buffer_link_reg;

  // address decode
  wire [             LINKS-1:0] active;
  wire                          request;
  wire [                   1:0] region;
  wire                          tower_region;
  wire [                  13:0] offset;
  wire [            LANE_W-1:0] region_links;
  wire [            LANE_W-1:0] region_first;
  wire                          in_block;
  wire [                   4:0] window;
  wire                          in_window;
  wire [            LANE_W-1:0] window_lane;
  wire                          block_valid;
  wire [            LANE_W-1:0] block_lane;
  wire [            LANE_W-1:0] busy_lane;
  wire [                  31:0] busy_bits;
  wire                          link_busy;
  wire                          buffer_high;

  assign request = s_reg_sel && (s_reg_write || s_reg_read);
  assign region = s_reg_addr[15:14];
  assign tower_region = (region != REGION_STRIP) && (region != REGION_SIDE);
  assign offset = s_reg_addr[13:0];
  assign region_links = (region == REGION_SIDE) ? SIDE_LINKS :
      (region == REGION_STRIP) ? STRIP_LINKS : TOWER_LINKS;
  assign region_first = (region == REGION_SIDE) ? FIRST_SIDE :
      (region == REGION_STRIP) ? FIRST_STRIP : {LANE_W{1'b0}};
  assign in_block = (offset[13:6] == 8'd0);
  assign window = offset[13:9];
  assign in_window = (window >= WINDOW_FIRST) && (window < WINDOW_FIRST + region_links);
  assign window_lane = window - WINDOW_FIRST + region_first;
  assign block_valid = ({1'b0, offset[3:0]} < region_links);
  assign block_lane = {1'b0, offset[3:0]} + region_first;
  assign busy_bits = {{(32 - LINKS) {1'b0}}, enable_reg | active};
  assign busy_lane = in_window ? window_lane : block_lane;
  assign link_busy = busy_bits[busy_lane];
  assign buffer_high = offset[0];

  // per-link lanes
  wire    [LINKS*`BCP_WORD_W-1:0] lane_rdata;
  wire    [            LINKS-1:0] lane_reg_en;
  wire                            lane_reg_we;
  wire    [            LINKS-1:0] slot_due;
  wire    [            LINKS-1:0] delay_write;
  wire    [            LINKS-1:0] length_write;

  // register access
  reg                             err_now;
  reg     [           DATA_W-1:0] rdata_now;
  reg                             buffer_access;
  integer                         index;

  always @(*) begin
    err_now       = 1'b0;
    rdata_now     = {DATA_W{1'b0}};
    buffer_access = 1'b0;
    if (in_block) begin
      case (offset[5:4])
        2'd0: begin
          case (offset[5:0])
            WORD_ENABLE: rdata_now = {{(DATA_W - LINKS) {1'b0}}, enable_reg};
            WORD_RAW:    rdata_now = {{(DATA_W - LINKS) {1'b0}}, raw_reg};
            WORD_ACTIVE: begin
              rdata_now = {{(DATA_W - LINKS) {1'b0}}, active};
              err_now   = s_reg_write;
            end
            default:     err_now = 1'b1;
          endcase

          // the strip and side regions have no common registers
          if (!tower_region) err_now = 1'b1;
        end
        GROUP_LENGTH: begin
          err_now = !block_valid || link_busy
              || (s_reg_write && (s_reg_wdata == 0 || s_reg_wdata > LENGTH_MAX));
          for (index = 0; index < LINKS; index = index + 1) begin
            if (block_lane == index[LANE_W-1:0])
              rdata_now = {{(DATA_W - `BCP_PLAY_FRAMES_W) {1'b0}}, length_reg[index]};
          end
        end
        GROUP_DELAY: begin
          err_now = !block_valid || link_busy || (s_reg_write && s_reg_wdata > DELAY_MAX);
          for (index = 0; index < LINKS; index = index + 1) begin
            if (block_lane == index[LANE_W-1:0])
              rdata_now = {{(DATA_W - `BCP_PLAY_DELAY_W) {1'b0}}, delay_reg[index]};
          end
        end
        default: err_now = 1'b1;
      endcase
    end else if (in_window) begin
      err_now       = link_busy;
      buffer_access = !link_busy;
    end else begin
      err_now = 1'b1;
    end
    if (err_now) rdata_now = {DATA_W{1'b0}};
  end

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_write
      assign lane_reg_en[link] = request && buffer_access && (window_lane == link)
          && (s_reg_read || buffer_high);
      assign length_write[link] = request && s_reg_write && !err_now && in_block
          && (offset[5:4] == GROUP_LENGTH) && (block_lane == link);
      assign delay_write[link] = request && s_reg_write && !err_now && in_block
          && (offset[5:4] == GROUP_DELAY) && (block_lane == link);
    end
  endgenerate

  assign lane_reg_we = s_reg_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= {LINKS{1'b0}};
      raw_reg    <= {LINKS{1'b0}};
      hold_reg   <= {DATA_W{1'b0}};
      for (index = 0; index < LINKS; index = index + 1) begin
        length_reg[index] <= LENGTH_RESET;
        delay_reg[index]  <= {`BCP_PLAY_DELAY_W{1'b0}};
      end
    end else begin
      if (request && s_reg_write && !err_now && in_block && offset[5:0] == WORD_ENABLE) begin
        enable_reg <= s_reg_wdata[LINKS-1:0];
      end
      if (request && s_reg_write && !err_now && in_block && offset[5:0] == WORD_RAW) begin
        raw_reg <= s_reg_wdata[LINKS-1:0];
      end
      if (request && s_reg_write && buffer_access && !buffer_high) begin
        hold_reg <= s_reg_wdata;
      end
      for (index = 0; index < LINKS; index = index + 1) begin
        if (length_write[index]) length_reg[index] <= s_reg_wdata[`BCP_PLAY_FRAMES_W-1:0];
        if (delay_write[index]) delay_reg[index] <= s_reg_wdata[`BCP_PLAY_DELAY_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg         <= 1'b0;
      buffer_read_reg <= 1'b0;
    end else begin
      ack_reg         <= request;
      buffer_read_reg <= request && s_reg_read && buffer_access;
    end
  end

  always @(posedge clk) begin
    if (request) begin
      err_reg         <= err_now;
      rdata_reg       <= rdata_now;
      buffer_high_reg <= buffer_high;
      buffer_link_reg <= window_lane;
    end
  end

  // buffer words come from the lane one cycle after the read
  reg [`BCP_WORD_W-1:0] buffer_word;

  always @(*) begin
    buffer_word = {`BCP_WORD_W{1'b0}};
    for (index = 0; index < LINKS; index = index + 1) begin
      if (buffer_link_reg == index[LANE_W-1:0])
        buffer_word = lane_rdata[index*`BCP_WORD_W+:`BCP_WORD_W];
    end
  end

  assign m_reg_ack = ack_reg;
  assign m_reg_err = ack_reg && err_reg;
  assign m_reg_rdata = !ack_reg ? {DATA_W{1'b0}} :
      buffer_read_reg ? (buffer_high_reg ? buffer_word[`BCP_WORD_W-1:DATA_W] : buffer_word[DATA_W-1:0]) :
      rdata_reg;

  // record queue
  wire [RECORD_W-1:0] record_wr_next;

  assign record_wr_next = record_wr_reg + s_xing_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg       <= {TIME_W{1'b0}};
      record_wr_reg <= {RECORD_W{1'b0}};
    end else begin
      now_reg       <= now_reg + 1'b1;
      record_wr_reg <= record_wr_next;
    end
  end

  always @(posedge clk) begin
    if (s_xing_valid) begin
      record_time[record_wr_reg]   <= now_reg;
      record_bunch[record_wr_reg]  <= s_xing_bunch;
      record_enable[record_wr_reg] <= enable_reg[MAIN_LINKS-1:0];
      record_raw[record_wr_reg]    <= raw_reg[MAIN_LINKS-1:0];
    end
  end

  // tower and strip links read their oldest record and play it at record time + delay + 2,
  // side inputs keep their own samples, each with its slot time
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_lane
      wire                    lane_enable;
      wire                    lane_raw;
      wire [`BCP_BUNCH_W-1:0] lane_bunch;
      wire [   PENDING_W-1:0] lane_dropped;
      wire                    lane_resync;

      if (link < MAIN_LINKS) begin : g_main
        wire                    queued;
        wire                    present;
        wire [      TIME_W-1:0] stamp;
        wire [      TIME_W-1:0] age;
        wire [    RECORD_W-1:0] read_ptr;
        wire                    due_next;
        wire                    due_live;
        reg                     due_reg;
        reg                     due_enable_reg;
        reg                     due_raw_reg;
        reg  [`BCP_BUNCH_W-1:0] due_bunch_reg;

        assign read_ptr = record_rd_reg[link];
        assign queued = (read_ptr != record_wr_reg);
        assign present = queued || s_xing_valid;
        assign stamp = queued ? record_time[read_ptr] : now_reg;
        assign age = now_reg - stamp;

        // the oldest record is found due one cycle ahead; at delay 0 the record is due as it is issued
        assign due_next = present && !delay_write[link]
            && (age + 1'b1 == {{(TIME_W - `BCP_PLAY_DELAY_W) {1'b0}}, delay_reg[link]});
        assign due_live = !queued && s_xing_valid && (delay_reg[link] == {`BCP_PLAY_DELAY_W{1'b0}});
        assign slot_due[link] = due_reg || due_live;

        always @(posedge clk) begin
          if (!rst_n) due_reg <= 1'b0;
          else due_reg <= due_next;
        end

        always @(posedge clk) begin
          if (due_next) begin
            due_enable_reg <= queued ? record_enable[read_ptr][link] : enable_reg[link];
            due_raw_reg    <= queued ? record_raw[read_ptr][link] : raw_reg[link];
            due_bunch_reg  <= queued ? record_bunch[read_ptr] : s_xing_bunch;
          end
        end

        // a delay write drops the link's records so far, all sampled with the link idle
        always @(posedge clk) begin
          if (!rst_n) begin
            record_rd_reg[link] <= {RECORD_W{1'b0}};
          end else if (delay_write[link]) begin
            record_rd_reg[link] <= record_wr_next;
          end else if (slot_due[link]) begin
            record_rd_reg[link] <= read_ptr + 1'b1;
          end
        end

        assign lane_enable  = due_reg ? due_enable_reg : enable_reg[link];
        assign lane_raw     = due_reg ? due_raw_reg : raw_reg[link];
        assign lane_bunch   = due_reg ? due_bunch_reg : s_xing_bunch;
        assign lane_dropped = {PENDING_W{1'b0}};
        assign lane_resync  = 1'b0;
      end else begin : g_side
        reg     [      TIME_W-1:0] queue_due       [0:SIDE_DEPTH-1];
        reg     [`BCP_BUNCH_W-1:0] queue_bunch     [0:SIDE_DEPTH-1];
        reg     [  SIDE_DEPTH-1:0] queue_enable;
        reg     [  SIDE_DEPTH-1:0] queue_raw;
        reg     [  SIDE_DEPTH-1:0] queue_resync;
        reg     [  SIDE_PTR_W-1:0] head_reg;
        reg     [  SIDE_PTR_W-1:0] tail_reg;
        reg                        due_reg;
        reg                        due_enable_reg;
        reg                        due_raw_reg;
        reg                        due_resync_reg;
        reg     [`BCP_BUNCH_W-1:0] due_bunch_reg;
        wire    [  SIDE_PTR_W-1:0] head_next;
        wire    [  SIDE_PTR_W-1:0] count_next;
        wire    [  SIDE_PTR_W-1:0] tail_kept;
        wire    [      TIME_W-1:0] wait_new;
        wire    [      TIME_W-1:0] wait_shadow;
        wire                       due_next;
        reg     [  SIDE_DEPTH-1:0] late_next;
        reg     [  SIDE_DEPTH-1:0] late_reg;
        reg     [  SIDE_DEPTH-1:0] drop;
        reg     [  SIDE_PTR_W-1:0] drop_count;
        reg     [   PENDING_W-1:0] drop_enabled;
        reg     [  SIDE_PTR_W-1:0] position_offset;
        reg     [      TIME_W-1:0] position_wait;
        integer                    position;
        integer                    entry;

        // cycles from this sample to its slot, less the two-cycle read ahead
        assign wait_new = {{(TIME_W - `BCP_PLAY_DELAY_W) {1'b0}}, delay_reg[link]} + SIDE_OFFSET
            + {{(TIME_W - `BCP_SIDE_DELAY_W) {1'b0}}, s_xing_side_delay};
        assign wait_shadow = {{(TIME_W - `BCP_PLAY_DELAY_W) {1'b0}}, delay_reg[link]} + SIDE_OFFSET
            + {{(TIME_W - `BCP_SIDE_DELAY_W) {1'b0}}, s_side_delay_shadow};

        // A new side delay drops the pending slots closer than ten cycles to the new sample's
        // slot. Slots are queued in time order, so the dropped ones are the newest, and the
        // new sample's slot resyncs a playing link as after any dropped slot.
        // Each pending slot is compared one cycle ahead, against the next cycle's time and the
        // shadow SIDE_DELAY that a drop record carries, so that only the count is left for the
        // record's cycle. This holds because records are never in consecutive cycles and the
        // shadow stays unchanged while a commit is pending.
        always @(*) begin
          for (position = 0; position < SIDE_DEPTH; position = position + 1) begin
            position_offset = position[SIDE_PTR_W-1:0] - head_next;
            position_wait = queue_due[position] - now_reg - 1'b1;
            late_next[position] = !delay_write[link] && (position_offset < tail_reg - head_next)
                && ({1'b0, position_wait} + SIDE_SPACING > {1'b0, wait_shadow});
          end
        end

        always @(posedge clk) begin
          if (!rst_n) late_reg <= {SIDE_DEPTH{1'b0}};
          else late_reg <= late_next;
        end

        always @(*) begin
          drop         = {SIDE_DEPTH{1'b0}};
          drop_count   = {SIDE_PTR_W{1'b0}};
          drop_enabled = {PENDING_W{1'b0}};
          for (entry = 0; entry < SIDE_DEPTH; entry = entry + 1) begin
            drop[entry]  = s_xing_valid && s_xing_side_drop && late_reg[entry];
            drop_count   = drop_count + drop[entry];
            drop_enabled = drop_enabled + (drop[entry] && queue_enable[entry]);
          end
        end

        assign head_next = head_reg + slot_due[link];
        assign tail_kept = tail_reg - drop_count;
        assign count_next = tail_reg - head_next;
        assign due_next   = (count_next != {SIDE_PTR_W{1'b0}}) && !delay_write[link]
            && (now_reg + 1'b1 == queue_due[head_next]);
        assign slot_due[link] = due_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            head_reg <= {SIDE_PTR_W{1'b0}};
            tail_reg <= {SIDE_PTR_W{1'b0}};
            due_reg  <= 1'b0;
          end else begin
            due_reg <= due_next;
            if (delay_write[link]) begin
              head_reg <= tail_reg;
            end else begin
              head_reg <= head_next;
              tail_reg <= tail_kept + s_xing_valid;
            end
          end
        end

        always @(posedge clk) begin
          if (s_xing_valid && !delay_write[link]) begin
            queue_due[tail_kept]    <= now_reg + wait_new;
            queue_bunch[tail_kept]  <= s_xing_bunch;
            queue_enable[tail_kept] <= enable_reg[link];
            queue_raw[tail_kept]    <= raw_reg[link];
            queue_resync[tail_kept] <= (drop_count != {SIDE_PTR_W{1'b0}});
          end
          if (due_next) begin
            due_enable_reg <= queue_enable[head_next];
            due_raw_reg    <= queue_raw[head_next];
            due_resync_reg <= queue_resync[head_next];
            due_bunch_reg  <= queue_bunch[head_next];
          end
        end

        assign lane_enable  = due_enable_reg;
        assign lane_raw     = due_raw_reg;
        assign lane_bunch   = due_bunch_reg;
        assign lane_dropped = delay_write[link] ? {PENDING_W{1'b0}} : drop_enabled;
        assign lane_resync  = due_resync_reg;
      end

      bcp_control_play_lane #(
          .PENDING_W(PENDING_W)
      ) u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .slot_due     (slot_due[link]),
          .slot_enable  (lane_enable),
          .slot_raw     (lane_raw),
          .slot_bunch   (lane_bunch),
          .slot_resync  (lane_resync),
          .slot_dropped (lane_dropped),
          .record_enable(s_xing_valid && enable_reg[link]),
          .discard      (delay_write[link]),
          .length       (length_reg[link]),
          .reg_en       (lane_reg_en[link]),
          .reg_we       (lane_reg_we),
          .reg_addr     (offset[8:1]),
          .reg_wdata    ({s_reg_wdata, hold_reg}),
          .reg_rdata    (lane_rdata[link*`BCP_WORD_W+:`BCP_WORD_W]),
          .active       (active[link]),
          .m_select     (m_play_select[link]),
          .m_valid      (m_play_valid[link]),
          .m_sof        (m_play_sof[link]),
          .m_data       (m_play_data[link*`BCP_WORD_W+:`BCP_WORD_W]),
          .m_resync     (m_play_resync[link])
      );
    end
  endgenerate

  // the region bits were decoded by the slave
  wire unused_region;

  assign unused_region = &{1'b0, busy_bits[31:LINKS]};

endmodule
