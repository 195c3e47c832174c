`include "bcp_defines.vh"

module bcp_link_align #(
    parameter LINKS         = `BCP_NUM_LINKS,
    parameter STRIP_LINKS   = `BCP_NUM_STRIP_LINKS,
    parameter DEPTH         = 128,
    parameter DESC_DEPTH    = 16,
    parameter RECORDS       = 32,
    parameter LATENCY_RESET = 40
) (
    input wire clk,
    input wire rst_n,

    input wire [             (LINKS+STRIP_LINKS)-1:0] s_rx_valid,
    input wire [ (LINKS+STRIP_LINKS)*`BCP_WORD_W-1:0] s_rx_data,
    input wire [             (LINKS+STRIP_LINKS)-1:0] s_rx_first,
    input wire [             (LINKS+STRIP_LINKS)-1:0] s_rx_last,
    input wire [(LINKS+STRIP_LINKS)*`BCP_BUNCH_W-1:0] s_rx_tag,
    input wire [             (LINKS+STRIP_LINKS)-1:0] s_rx_crc_ok,
    input wire [             (LINKS+STRIP_LINKS)-1:0] s_rx_bcn_ok,
    input wire [             (LINKS+STRIP_LINKS)-1:0] s_rx_abort,
    input wire [             (LINKS+STRIP_LINKS)-1:0] s_rx_locked,
    input wire [             (LINKS+STRIP_LINKS)-1:0] s_rx_lock_lost,

    input wire                    s_xing_valid,
    input wire [`BCP_BUNCH_W-1:0] s_xing_bunch,
    input wire [  `BCP_SEQ_W-1:0] s_xing_seq,
    input wire                    s_xing_commit,
    input wire                    timing_resync,

    output wire                                      m_valid,
    output wire [             `BCP_WORD_INDEX_W-1:0] m_index,
    output wire [             LINKS*`BCP_WORD_W-1:0] m_data,
    output wire [       STRIP_LINKS*`BCP_WORD_W-1:0] m_strip_data,
    output wire [                  `BCP_BUNCH_W-1:0] m_bunch,
    output wire [                    `BCP_SEQ_W-1:0] m_seq,
    output wire                                      m_token,
    output wire [(LINKS+STRIP_LINKS)*`BCP_LST_W-1:0] m_status,
    output wire [                   STRIP_LINKS-1:0] m_strip_enable,
    output wire [           (LINKS+STRIP_LINKS)-1:0] error,
    output wire                                      m_release,
    output wire                                      m_flush,
    output wire [                    `BCP_SEQ_W-1:0] m_release_seq,
    output wire [                               7:0] m_latency,
    output wire [                   STRIP_LINKS-1:0] strip_enable,

    input  wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input  wire                       s_reg_write,
    input  wire                       s_reg_read,
    input  wire                       s_reg_sel,
    output wire [`BCP_REG_DATA_W-1:0] m_reg_rdata,
    output wire                       m_reg_ack,
    output wire                       m_reg_err
);

  localparam ALL_LINKS = LINKS + STRIP_LINKS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam DESC_W = $clog2(DESC_DEPTH);
  localparam RECORD_W = $clog2(RECORDS);
  localparam TIME_W = 10;
  localparam LATENCY_W = 8;
  localparam SKEW_W = 7;
  localparam SINCE_W = 4;
  localparam [LATENCY_W-1:0] LATENCY_INIT = LATENCY_RESET;
  localparam [LATENCY_W-1:0] LATENCY_MIN = 8'd8;
  localparam [SKEW_W-1:0] SKEW_RESET = 7'd64;
  localparam [SKEW_W-1:0] SKEW_MAX = 7'd64;
  localparam [SKEW_W:0] SKEW_MARGIN = 8'd24;
  localparam [SKEW_W:0] OCCUPANCY_MAX = DEPTH - 1;
  localparam [SKEW_W:0] LIMIT_RESET = (SKEW_RESET + SKEW_MARGIN > OCCUPANCY_MAX) ? OCCUPANCY_MAX :
      SKEW_RESET + SKEW_MARGIN;
  localparam [SINCE_W-1:0] SPACING = `BCP_WORDS_PER_XING;
  localparam [SINCE_W-1:0] SINCE_MAX = {SINCE_W{1'b1}};
  localparam [`BCP_WORD_INDEX_W-1:0] LAST_WORD = `BCP_WORDS_PER_XING - 1;

  // register word addresses
  localparam [9:0] WORD_LATENCY = 10'h000;
  localparam [9:0] WORD_SKEW_LIMIT = 10'h001;
  localparam [9:0] WORD_STATUS = 10'h002;
  localparam [9:0] WORD_STRIP_ENABLE = 10'h004;
  localparam STATUS_STRIP_LSB = 20;
  localparam STATUS_RELEASING = 16;
  localparam [9:0] WORD_LINK_BASE = 10'h040;
  localparam [9:0] WORD_LINK_END = WORD_LINK_BASE + 8 * ALL_LINKS;

  // configuration
  reg     [            LATENCY_W-1:0] latency_shadow_reg;
  reg     [            LATENCY_W-1:0] latency_active_reg;
  reg     [               SKEW_W-1:0] skew_shadow_reg;
  reg     [               SKEW_W-1:0] skew_active_reg;
  reg     [               ADDR_W-1:0] occupancy_limit_reg;
  reg                                 releasing_reg;
  reg     [          STRIP_LINKS-1:0] strip_shadow_reg;
  reg     [          STRIP_LINKS-1:0] strip_active_reg;
  reg     [          STRIP_LINKS-1:0] strip_now;
  reg     [            ALL_LINKS-1:0] lane_enable;
  reg     [            ALL_LINKS-1:0] lane_open;

  // crossing records in flight
  reg                                 record_valid_reg     [0:RECORDS-1];
  reg     [               TIME_W-1:0] record_time          [0:RECORDS-1];
  reg     [         `BCP_BUNCH_W-1:0] record_bunch         [0:RECORDS-1];
  reg     [           `BCP_SEQ_W-1:0] record_seq           [0:RECORDS-1];
  reg                                 record_commit        [0:RECORDS-1];
  reg     [             RECORD_W-1:0] record_wr_reg;
  reg     [               TIME_W-1:0] now_reg;

  // release schedule
  reg                                 due_valid_reg;
  reg     [         `BCP_BUNCH_W-1:0] due_bunch_reg;
  reg     [           `BCP_SEQ_W-1:0] due_seq_reg;
  reg                                 due_commit_reg;
  reg                                 due_found;
  reg     [         `BCP_BUNCH_W-1:0] due_bunch_found;
  reg     [           `BCP_SEQ_W-1:0] due_seq_found;
  reg                                 due_commit_found;
  reg                                 commit_cancelled;
  reg                                 stale_commit;
  reg     [              RECORDS-1:0] record_stale;
  reg     [              SINCE_W-1:0] since_reg;
  reg                                 token_pending_reg;
  reg                                 flush_pending_reg;
  reg                                 release_active_reg;
  reg     [    `BCP_WORD_INDEX_W-1:0] release_word_reg;
  reg     [         `BCP_BUNCH_W-1:0] release_bunch_reg;
  reg     [           `BCP_SEQ_W-1:0] release_seq_reg;
  reg                                 release_token_reg;

  // output pipeline
  reg                                 read_valid_reg;
  reg     [    `BCP_WORD_INDEX_W-1:0] read_index_reg;
  reg                                 out_valid_reg;
  reg     [    `BCP_WORD_INDEX_W-1:0] out_index_reg;
  reg     [ALL_LINKS*`BCP_WORD_W-1:0] out_data_reg;
  reg     [ ALL_LINKS*`BCP_LST_W-1:0] out_status_reg;
  reg     [          STRIP_LINKS-1:0] out_strip_enable_reg;
  reg     [         `BCP_BUNCH_W-1:0] out_bunch_reg;
  reg     [           `BCP_SEQ_W-1:0] out_seq_reg;
  reg                                 out_token_reg;

  // register bus
  reg                                 reg_ack_reg;
  reg                                 reg_err_reg;
  reg     [      `BCP_REG_DATA_W-1:0] reg_rdata_reg;
  reg                                 reg_err_next;
  reg     [      `BCP_REG_DATA_W-1:0] reg_rdata_next;
  reg                                 latency_write;
  reg                                 skew_write;
  reg                                 strip_write;
  reg     [            ALL_LINKS-1:0] counters_clear;

  wire    [               TIME_W-1:0] due_time;
  wire    [               TIME_W-1:0] stale_age;
  wire                                spacing_ok;
  wire                                release_go;
  wire                                release_last;
  wire                                token_now;
  wire                                latency_change;
  wire                                flush_now;
  wire    [ALL_LINKS*`BCP_WORD_W-1:0] lane_data;
  wire    [ ALL_LINKS*`BCP_LST_W-1:0] lane_status;
  wire    [         ALL_LINKS*16-1:0] lane_tag_errors;
  wire    [         ALL_LINKS*16-1:0] lane_underflows;
  wire    [         ALL_LINKS*16-1:0] lane_overflows;
  wire    [         ALL_LINKS*16-1:0] lane_aborts;
  wire                                reg_request;
  wire    [                      9:0] reg_word;
  wire    [                      9:0] link_word;
  wire    [                      6:0] link_index;
  wire                                strip_load;
  wire    [      `BCP_REG_DATA_W-1:0] status_word;
  wire    [                      2:0] link_register;
  wire                                link_range;
  wire    [                 SKEW_W:0] skew_margin_sum;

  integer                             record;
  integer                             lane;
  wire                                unused_inputs;

  assign unused_inputs = &{1'b0, s_rx_locked, s_reg_addr[`BCP_REG_ADDR_W-1:10]};

  // record due in the next cycle
  assign due_time    = now_reg + 10'd7 - {{(TIME_W - LATENCY_W) {1'b0}}, latency_active_reg};
  assign stale_age   = {{(TIME_W - LATENCY_W) {1'b0}}, latency_shadow_reg} - 10'd7;

  always @(*) begin
    due_found        = 1'b0;
    due_bunch_found  = {`BCP_BUNCH_W{1'b0}};
    due_seq_found    = {`BCP_SEQ_W{1'b0}};
    due_commit_found = 1'b0;
    commit_cancelled = due_valid_reg && due_commit_reg;
    stale_commit     = 1'b0;
    for (record = 0; record < RECORDS; record = record + 1) begin
      // after a latency decrease these would never match again; they are dropped at the change
      record_stale[record] = record_valid_reg[record] && (now_reg - record_time[record] >= stale_age);
      if (latency_change && record_stale[record] && record_commit[record]) stale_commit = 1'b1;
      if (record_valid_reg[record] && record_time[record] == due_time) begin
        due_found        = 1'b1;
        due_bunch_found  = due_bunch_found | record_bunch[record];
        due_seq_found    = due_seq_found | record_seq[record];
        due_commit_found = due_commit_found | record_commit[record];
      end
      if (record_valid_reg[record] && record_commit[record]) commit_cancelled = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (record = 0; record < RECORDS; record = record + 1) begin
        record_valid_reg[record] <= 1'b0;
      end
      record_wr_reg <= {RECORD_W{1'b0}};
      now_reg       <= {TIME_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
      for (record = 0; record < RECORDS; record = record + 1) begin
        if (timing_resync || record_time[record] == due_time || (latency_change && record_stale[record])) begin
          record_valid_reg[record] <= 1'b0;
        end
      end
      if (s_xing_valid && !timing_resync) begin
        record_valid_reg[record_wr_reg] <= 1'b1;
        record_wr_reg <= record_wr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_xing_valid) begin
      record_time[record_wr_reg]   <= now_reg;
      record_bunch[record_wr_reg]  <= s_xing_bunch;
      record_seq[record_wr_reg]    <= s_xing_seq;
      record_commit[record_wr_reg] <= s_xing_commit;
    end
  end

  // release: at least ten cycles apart, cancelled by a timing resync
  assign spacing_ok     = (since_reg >= SPACING);
  assign release_go     = due_valid_reg && spacing_ok && !timing_resync;
  assign release_last   = release_active_reg && (release_word_reg == LAST_WORD);
  assign token_now      = due_commit_reg || token_pending_reg;
  assign latency_change = release_go && token_now && (latency_shadow_reg != latency_active_reg);
  assign flush_now      = (flush_pending_reg || timing_resync) && spacing_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      due_valid_reg      <= 1'b0;
      since_reg          <= SINCE_MAX;
      token_pending_reg  <= 1'b0;
      flush_pending_reg  <= 1'b0;
      release_active_reg <= 1'b0;
      release_word_reg   <= {`BCP_WORD_INDEX_W{1'b0}};
      releasing_reg      <= 1'b0;
      latency_active_reg <= LATENCY_INIT;
      skew_active_reg    <= SKEW_RESET;
      strip_active_reg   <= {STRIP_LINKS{1'b0}};
    end else begin
      due_valid_reg <= due_found && !timing_resync;

      if (release_go) since_reg <= 1;
      else if (since_reg != SINCE_MAX) since_reg <= since_reg + 1'b1;

      if (release_go) token_pending_reg <= stale_commit;
      else if (timing_resync && commit_cancelled) token_pending_reg <= 1'b1;
      else if (due_valid_reg && due_commit_reg) token_pending_reg <= 1'b1;

      flush_pending_reg <= latency_change || ((flush_pending_reg || timing_resync) && !flush_now);

      if (release_go) begin
        release_active_reg <= 1'b1;
        release_word_reg   <= 1;
        releasing_reg      <= 1'b1;
      end else if (release_last) begin
        release_active_reg <= 1'b0;
        release_word_reg   <= {`BCP_WORD_INDEX_W{1'b0}};
      end else if (release_active_reg) begin
        release_word_reg <= release_word_reg + 1'b1;
      end

      // new schedule after the token crossing
      if (release_go && token_now) begin
        latency_active_reg <= latency_shadow_reg;
        skew_active_reg    <= skew_shadow_reg;
      end
      if (strip_load) strip_active_reg <= strip_shadow_reg;
    end
  end

  always @(posedge clk) begin
    if (due_found) begin
      due_bunch_reg  <= due_bunch_found;
      due_seq_reg    <= due_seq_found;
      due_commit_reg <= due_commit_found;
    end
    if (release_go) begin
      release_bunch_reg <= due_bunch_reg;
      release_seq_reg   <= due_seq_reg;
      release_token_reg <= token_now;
    end
  end

  // overflow threshold, clamped to the buffer for small builds
  assign skew_margin_sum = skew_active_reg + SKEW_MARGIN;

  always @(posedge clk) begin
    if (!rst_n) occupancy_limit_reg <= LIMIT_RESET[ADDR_W-1:0];
    else if (skew_margin_sum > OCCUPANCY_MAX) occupancy_limit_reg <= OCCUPANCY_MAX[ADDR_W-1:0];
    else occupancy_limit_reg <= skew_margin_sum[ADDR_W-1:0];
  end

  // strip lanes take the new STRIP_ENABLE in the token release itself
  // An enabled lane opens its input one cycle later, and a disabled one closes it in that cycle.
  assign strip_load = release_go && token_now;

  always @(*) begin
    strip_now   = strip_load ? strip_shadow_reg : strip_active_reg;
    lane_enable = {strip_now, {LINKS{1'b1}}};
    lane_open   = {strip_now & strip_active_reg, {LINKS{1'b1}}};
  end

  // link lanes
  genvar link;
  generate
    for (link = 0; link < ALL_LINKS; link = link + 1) begin : g_lane
      bcp_link_align_lane #(
          .DEPTH     (DEPTH),
          .ADDR_W    (ADDR_W),
          .DESC_DEPTH(DESC_DEPTH),
          .DESC_W    (DESC_W)
      ) u_lane (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_valid        (s_rx_valid[link]),
          .s_data         (s_rx_data[link*`BCP_WORD_W+:`BCP_WORD_W]),
          .s_first        (s_rx_first[link]),
          .s_last         (s_rx_last[link]),
          .s_tag          (s_rx_tag[link*`BCP_BUNCH_W+:`BCP_BUNCH_W]),
          .s_crc_ok       (s_rx_crc_ok[link]),
          .s_bcn_ok       (s_rx_bcn_ok[link]),
          .s_abort        (s_rx_abort[link]),
          .s_lock_lost    (s_rx_lock_lost[link]),
          .enable         (lane_enable[link]),
          .input_open     (lane_open[link]),
          .occupancy_limit(occupancy_limit_reg),
          .flush          (flush_now),
          .release_start  (release_go),
          .release_last   (release_last),
          .release_bunch  (due_bunch_reg),
          .m_data         (lane_data[link*`BCP_WORD_W+:`BCP_WORD_W]),
          .m_status       (lane_status[link*`BCP_LST_W+:`BCP_LST_W]),
          .counters_clear (counters_clear[link]),
          .tag_errors     (lane_tag_errors[link*16+:16]),
          .underflows     (lane_underflows[link*16+:16]),
          .overflows      (lane_overflows[link*16+:16]),
          .aborts         (lane_aborts[link*16+:16]),
          .error          (error[link])
      );
    end
  endgenerate

  // aligned words two cycles after each read
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      out_token_reg <= 1'b0;
      out_strip_enable_reg <= {STRIP_LINKS{1'b0}};
    end else begin
      read_valid_reg <= release_go || release_active_reg;
      out_valid_reg  <= read_valid_reg;
      if (read_valid_reg && read_index_reg == 0) begin
        out_token_reg        <= release_token_reg;
        out_strip_enable_reg <= strip_active_reg;
      end
    end
  end

  always @(posedge clk) begin
    read_index_reg <= release_go ? {`BCP_WORD_INDEX_W{1'b0}} : release_word_reg;
    out_index_reg  <= read_index_reg;
    out_data_reg   <= lane_data;
    if (read_valid_reg && read_index_reg == 0) begin
      out_bunch_reg <= release_bunch_reg;
      out_seq_reg   <= release_seq_reg;
    end
    if (read_valid_reg && read_index_reg == LAST_WORD) out_status_reg <= lane_status;
  end

  assign m_valid = out_valid_reg;
  assign m_index = out_index_reg;
  assign m_data = out_data_reg[LINKS*`BCP_WORD_W-1:0];
  assign m_strip_data = out_data_reg[ALL_LINKS*`BCP_WORD_W-1:LINKS*`BCP_WORD_W];
  assign m_strip_enable = out_strip_enable_reg;
  assign strip_enable = strip_active_reg;
  assign m_bunch = out_bunch_reg;
  assign m_seq = out_seq_reg;
  assign m_token = out_token_reg;
  assign m_status = out_status_reg;
  assign m_release = release_go;
  assign m_flush = flush_now;
  assign m_release_seq = due_seq_reg;
  assign m_latency = latency_active_reg;

  // register bus
  assign status_word = {
    {(`BCP_REG_DATA_W - STATUS_STRIP_LSB - STRIP_LINKS) {1'b0}},
    strip_active_reg,
    {(STATUS_STRIP_LSB - STATUS_RELEASING - 1) {1'b0}},
    releasing_reg,
    1'b0,
    skew_active_reg,
    latency_active_reg
  };
  assign reg_request = s_reg_sel && (s_reg_read || s_reg_write);
  assign reg_word = s_reg_addr[9:0];
  assign link_word = reg_word - WORD_LINK_BASE;
  assign link_index = link_word[9:3];
  assign link_register = link_word[2:0];
  assign link_range = (reg_word >= WORD_LINK_BASE) && (reg_word < WORD_LINK_END);

  always @(*) begin
    reg_err_next   = 1'b0;
    reg_rdata_next = {`BCP_REG_DATA_W{1'b0}};
    latency_write  = 1'b0;
    skew_write     = 1'b0;
    strip_write    = 1'b0;
    counters_clear = {ALL_LINKS{1'b0}};
    if (reg_request) begin
      if (reg_word == WORD_LATENCY) begin
        reg_rdata_next = {24'b0, latency_shadow_reg};
        if (s_reg_write) begin
          latency_write = (s_reg_wdata >= LATENCY_MIN) && (s_reg_wdata < 256);
          reg_err_next  = !latency_write;
        end
      end else if (reg_word == WORD_SKEW_LIMIT) begin
        reg_rdata_next = {25'b0, skew_shadow_reg};
        if (s_reg_write) begin
          skew_write   = (s_reg_wdata <= SKEW_MAX);
          reg_err_next = !skew_write;
        end
      end else if (reg_word == WORD_STATUS) begin
        reg_rdata_next = status_word;
        reg_err_next   = s_reg_write;
      end else if (reg_word == WORD_STRIP_ENABLE) begin
        reg_rdata_next = {{(`BCP_REG_DATA_W - STRIP_LINKS) {1'b0}}, strip_shadow_reg};
        strip_write    = s_reg_write;
      end else if (link_range) begin
        for (lane = 0; lane < ALL_LINKS; lane = lane + 1) begin
          if ({25'b0, link_index} == lane) begin
            case (link_register)
              `BCP_ALIGN_TAG_ERRORS: reg_rdata_next = {16'b0, lane_tag_errors[lane*16+:16]};
              `BCP_ALIGN_UNDERFLOWS: reg_rdata_next = {16'b0, lane_underflows[lane*16+:16]};
              `BCP_ALIGN_OVERFLOWS:  reg_rdata_next = {16'b0, lane_overflows[lane*16+:16]};
              `BCP_ALIGN_ABORTS:     reg_rdata_next = {16'b0, lane_aborts[lane*16+:16]};
              `BCP_ALIGN_CLEAR:      counters_clear[lane] = s_reg_write;
              default:               reg_err_next = 1'b1;
            endcase
          end
        end
        if (s_reg_write && link_register != `BCP_ALIGN_CLEAR) reg_err_next = 1'b1;
      end else begin
        reg_err_next = 1'b1;
      end
      if (reg_err_next || s_reg_write) reg_rdata_next = {`BCP_REG_DATA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ack_reg        <= 1'b0;
      reg_err_reg        <= 1'b0;
      reg_rdata_reg      <= {`BCP_REG_DATA_W{1'b0}};
      latency_shadow_reg <= LATENCY_INIT;
      skew_shadow_reg    <= SKEW_RESET;
      strip_shadow_reg   <= {STRIP_LINKS{1'b0}};
    end else begin
      reg_ack_reg   <= reg_request;
      reg_err_reg   <= reg_err_next;
      reg_rdata_reg <= reg_rdata_next;
      if (latency_write) latency_shadow_reg <= s_reg_wdata[LATENCY_W-1:0];
      if (skew_write) skew_shadow_reg <= s_reg_wdata[SKEW_W-1:0];
      if (strip_write) strip_shadow_reg <= s_reg_wdata[STRIP_LINKS-1:0];
    end
  end

  assign m_reg_ack   = reg_ack_reg;
  assign m_reg_err   = reg_err_reg;
  assign m_reg_rdata = reg_rdata_reg;

endmodule
