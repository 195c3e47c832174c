`include "bcp_defines.vh"

module align_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [ 2:0] rx_valid,
    input wire [ 2:0] rx_abort,
    input wire [ 2:0] rx_lock_lost,
    input wire [ 2:0] rx_crc_ok,
    input wire [ 2:0] rx_bcn_ok,
    input wire [35:0] rx_tag,
    input wire [ 2:0] pick_first,
    input wire [ 2:0] pick_second,
    input wire        xing_valid,
    input wire [11:0] xing_bunch,
    input wire [ 9:0] xing_seq,
    input wire        xing_commit,
    input wire        timing_resync,
    input wire [15:0] reg_addr,
    input wire [31:0] reg_wdata,
    input wire        reg_write,
    input wire        reg_read,
    input wire        reg_sel
);

  localparam LINKS = 2;
  localparam STRIP_LINKS = 1;
  localparam ALL_LINKS = LINKS + STRIP_LINKS;

  // low two bits of every received word
  localparam [1:0] PLAIN = 2'b00;
  localparam [1:0] FIRST = 2'b01;
  localparam [1:0] SECOND = 2'b10;
  localparam [1:0] BODY = 2'b11;

  reg                       init = 1'b1;
  reg  [               3:0] position           [0:ALL_LINKS-1];
  reg                       first_written      [0:ALL_LINKS-1];
  reg                       second_written     [0:ALL_LINKS-1];
  reg                       first_released     [0:ALL_LINKS-1];
  reg                       second_released    [0:ALL_LINKS-1];
  reg  [               4:0] since_word0;

  // cover marks
  reg                       wrapped            [0:ALL_LINKS-1];
  reg                       flushed;
  reg                       wrap_release       [0:ALL_LINKS-1];
  reg                       flush_release;
  reg                       strip_was_off;
  reg                       strip_off_release;
  reg                       strip_open_release;

  wire [     ALL_LINKS-1:0] rx_first;
  wire [     ALL_LINKS-1:0] rx_last;
  wire [  ALL_LINKS*64-1:0] rx_data;
  wire [     ALL_LINKS-1:0] mark_first;
  wire [     ALL_LINKS-1:0] mark_second;
  wire                      m_valid;
  wire [               3:0] m_index;
  wire [      LINKS*64-1:0] m_data;
  wire [STRIP_LINKS*64-1:0] m_strip_data;
  wire [  ALL_LINKS*64-1:0] all_data;
  wire [              11:0] m_bunch;
  wire [               9:0] m_seq;
  wire                      m_token;
  wire [   ALL_LINKS*8-1:0] m_status;
  wire [   STRIP_LINKS-1:0] m_strip_enable;
  wire [     ALL_LINKS-1:0] error;
  wire                      m_release;
  wire [               9:0] m_release_seq;
  wire [               7:0] m_latency;
  wire [   STRIP_LINKS-1:0] strip_enable;
  wire [              31:0] m_reg_rdata;
  wire                      m_reg_ack;
  wire                      m_reg_err;

  assign all_data = {m_strip_data, m_data};

  // Frames carry no numbers. Two frames of each link, chosen freely as they
  // are written, are marked first and second, and every other frame is
  // plain. Because the lanes never look at the data, order for every such
  // pair is order for every frame. The strip link follows the same protocol.
  genvar link;
  generate
    for (link = 0; link < ALL_LINKS; link = link + 1) begin : g_link
      wire [1:0] code;
      wire       start;

      assign rx_first[link] = (position[link] == 4'd0);
      assign rx_last[link] = (position[link] == 4'd9);
      assign mark_first[link] = rx_first[link] && pick_first[link] && !first_written[link];
      assign mark_second[link] = rx_first[link] && pick_second[link] && first_written[link] &&
          !second_written[link];
      assign code = !rx_first[link] ? BODY : mark_first[link] ? FIRST : mark_second[link] ? SECOND : PLAIN;
      assign rx_data[64*link+:64] = {62'd0, code};
      assign start = m_valid && (m_index == 4'd0);

      always @(posedge clk) begin
        if (!rst_n || rx_lock_lost[link]) begin
          position[link] <= 4'd0;
        end else if (rx_valid[link]) begin
          position[link] <= rx_last[link] ? 4'd0 : position[link] + 4'd1;
        end
        if (init) begin
          first_written[link]  <= 1'b0;
          second_written[link] <= 1'b0;
        end else if (rx_valid[link]) begin
          if (mark_first[link]) first_written[link] <= 1'b1;
          if (mark_second[link]) second_written[link] <= 1'b1;
        end
      end

      always @(*) begin
        if (rx_lock_lost[link]) assume (!rx_valid[link]);
        if (rx_abort[link]) assume (rx_lock_lost[link] && position[link] != 4'd0);
      end

      always @(posedge clk) begin
        if (init) begin
          first_released[link]  <= 1'b0;
          second_released[link] <= 1'b0;
        end else if (start) begin
          if (all_data[64*link+:2] == FIRST) first_released[link] <= 1'b1;
          if (all_data[64*link+:2] == SECOND) second_released[link] <= 1'b1;
        end
`ifdef CHECK_ORDER
        if (!init && m_valid) begin
          // word 0 of a release is word 0 of a frame, or a zero word
          if (m_index == 4'd0) begin
            assert (all_data[64*link+:2] != BODY);
          end else begin
            assert (all_data[64*link+:2] == BODY || all_data[64*link+:2] == PLAIN);
          end

          // the first frame leaves at most once and never after the second
          if (start && all_data[64*link+:2] == FIRST) begin
            assert (!first_released[link] && !second_released[link]);
          end
          if (start && all_data[64*link+:2] == SECOND) begin
            assert (!second_released[link]);
          end
        end
`endif
      end

`ifdef CHECK_ORDER
      // Invariant of the order proof. The buffer holds whole frames from the
      // read pointer on, the last one up to the receiver's position, and the
      // frame starts in flight (output, read data, buffer) keep the marks in
      // the order they were written.
      reg     [1:0] buffer_code;
      reg     [1:0] read_code;
      reg     [3:0] scan_word;
      reg           scan_ok;
      reg           seen_first;
      reg           seen_second;
      reg           order_ok;
      integer       entry;

      task automatic start_code(input [1:0] code);
        begin
          if (code == FIRST) begin
            if (seen_first || seen_second || !first_written[link] || first_released[link] || second_released[link]) begin
              order_ok = 1'b0;
            end
            seen_first = 1'b1;
          end
          if (code == SECOND) begin
            if (seen_second || !second_written[link] || second_released[link]) order_ok = 1'b0;
            seen_second = 1'b1;
          end
        end
      endtask

      always @(*) begin
        scan_ok = 1'b1;
        order_ok = 1'b1;
        seen_first = 1'b0;
        seen_second = 1'b0;

        // output word, then the read data behind it
        if (m_valid && m_index == 4'd0) start_code(all_data[64*link+:2]);
        read_code = dut.g_lane[link].u_lane.u_buffer.g_flops.u_model.rd_data[1:0];
        if (dut.g_lane[link].u_lane.word_ok_reg) begin
          if (dut.read_index_reg == 4'd0) begin
            if (read_code == BODY) scan_ok = 1'b0;
            start_code(read_code);
          end else if (read_code != BODY) begin
            scan_ok = 1'b0;
          end
        end

        // buffer from the read pointer
        scan_word = dut.g_lane[link].u_lane.active_reg ? dut.release_word_reg : 4'd0;
        for (entry = 0; entry < 16; entry = entry + 1) begin
          buffer_code = dut.g_lane[link].u_lane.u_buffer.g_flops.u_model.mem[
              dut.g_lane[link].u_lane.rd_ptr_reg + entry[3:0]][1:0];
          if (entry < dut.g_lane[link].u_lane.occupancy_reg) begin
            if ((scan_word == 4'd0) == (buffer_code == BODY)) scan_ok = 1'b0;
            if (scan_word == 4'd0) start_code(buffer_code);
            scan_word = (scan_word == 4'd9) ? 4'd0 : scan_word + 4'd1;
          end
        end
        if (!dut.g_lane[link].u_lane.discard_reg && scan_word != position[link]) scan_ok = 1'b0;
      end

      always @(posedge clk) begin
        if (!init) begin
          assert (dut.g_lane[link].u_lane.occupancy_reg ==
                  dut.g_lane[link].u_lane.wr_ptr_reg - dut.g_lane[link].u_lane.rd_ptr_reg);
          assert (!dut.g_lane[link].u_lane.discard_reg || dut.g_lane[link].u_lane.occupancy_reg == 0);
          assert (!dut.g_lane[link].u_lane.active_reg ||
                  (dut.release_active_reg && dut.release_word_reg != 4'd0));
          assert (!dut.g_lane[link].u_lane.word_ok_reg || dut.read_valid_reg);
          assert (position[link] <= 4'd9);
          assert (!second_written[link] || first_written[link]);
          assert (!first_released[link] || first_written[link]);
          assert (!second_released[link] || second_written[link]);
          assert (scan_ok);
          assert (order_ok);
        end
      end
`endif

      // buffer wrap, and a marked frame released after it
      always @(posedge clk) begin
        if (init) begin
          wrapped[link]      <= 1'b0;
          wrap_release[link] <= 1'b0;
        end else begin
          if (dut.g_lane[link].u_lane.wr_ptr_reg == 4'd15 && dut.g_lane[link].u_lane.write) begin
            wrapped[link] <= 1'b1;
          end
          if (wrapped[link] && start && all_data[64*link+:2] == SECOND && first_released[link]) begin
            wrap_release[link] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // A strip lane with its STRIP_ENABLE bit clear releases zero words and a
  // zero status byte. The bit of a release comes with its word 0.
  genvar strip;
  generate
    for (strip = 0; strip < STRIP_LINKS; strip = strip + 1) begin : g_strip
      localparam LANE = LINKS + strip;

      reg  off_reg;
      wire off;

      assign off = (m_index == 4'd0) ? !m_strip_enable[strip] : off_reg;

      always @(posedge clk) begin
        if (m_valid && m_index == 4'd0) off_reg <= !m_strip_enable[strip];
`ifdef CHECK_ORDER
        if (!init && m_valid && off) begin
          assert (m_strip_data[64*strip+:64] == 64'd0);
          if (m_index == 4'd9) assert (m_status[8*LANE+:8] == 8'd0);
        end
`endif
      end

`ifdef CHECK_ORDER
      // invariant: a closed lane is empty, idle and silent, and the bit of
      // a release holds until the next release can start
      always @(posedge clk) begin
        if (!init) begin
          if (!dut.strip_active_reg[strip]) begin
            assert (dut.g_lane[LANE].u_lane.discard_reg);
            assert (dut.g_lane[LANE].u_lane.occupancy_reg == 0);
            assert (!dut.g_lane[LANE].u_lane.active_reg);
            assert (!dut.g_lane[LANE].u_lane.word_ok_reg);
            assert (dut.g_lane[LANE].u_lane.status_reg == 8'd0);
          end
          if (m_valid && m_index <= 4'd8) begin
            assert (dut.strip_active_reg[strip] == m_strip_enable[strip]);
          end
          if (m_valid && m_index != 4'd0) assert (off_reg == !m_strip_enable[strip]);
        end
      end
`endif
    end
  endgenerate

  always @(posedge clk) begin
    init <= 1'b0;
  end

  always @(*) begin
    if (init)
      assume (!rst_n);
      else assume (rst_n);
    assume (xing_bunch <= `BCP_BUNCH_LAST);
  end

  // no two releases closer than ten cycles
  always @(posedge clk) begin
    if (init) since_word0 <= 5'd31;
    else if (m_valid && m_index == 4'd0) since_word0 <= 5'd1;
    else if (since_word0 != 5'd31) since_word0 <= since_word0 + 5'd1;
`ifdef CHECK_SPACING
    if (!init && m_valid && m_index == 4'd0) assert (since_word0 >= 5'd10);
`endif
  end

  // flush, and a marked frame released after it
  // strip lane closed in a release, then a marked frame released by it
  always @(posedge clk) begin
    if (init) begin
      flushed            <= 1'b0;
      flush_release      <= 1'b0;
      strip_was_off      <= 1'b0;
      strip_off_release  <= 1'b0;
      strip_open_release <= 1'b0;
    end else begin
      if (m_valid && m_index == 4'd0 && !m_strip_enable[0]) begin
        strip_was_off <= 1'b1;
        if (first_released[LINKS]) strip_off_release <= 1'b1;
      end
      if (strip_was_off && m_valid && m_index == 4'd0 && m_strip_data[1:0] == SECOND &&
          first_released[LINKS]) begin
        strip_open_release <= 1'b1;
      end
      if (dut.flush_now) flushed <= 1'b1;
      if (flushed && m_valid && m_index == 4'd0 && m_data[1:0] == SECOND && first_released[0]) begin
        flush_release <= 1'b1;
      end
    end
  end

`ifdef CHECK_ORDER
  // release schedule
  always @(posedge clk) begin
    if (!init) begin
      assert (dut.release_word_reg <= 4'd9);
      assert (dut.release_active_reg == (dut.release_word_reg != 4'd0));
      assert (!dut.release_active_reg || dut.since_reg == {1'b0, dut.release_word_reg});
      assert (dut.release_active_reg || dut.since_reg >= 4'd10);
      assert (!dut.read_valid_reg || dut.since_reg == dut.read_index_reg + 4'd1);
      assert (!m_valid || m_index <= 4'd9);
      assert (!dut.read_valid_reg || dut.read_index_reg == 4'd0 || (m_valid && m_index == dut.read_index_reg - 4'd1));
      assert (!m_valid || m_index == 4'd9 || (dut.read_valid_reg && dut.read_index_reg == m_index + 4'd1));
      assert (!m_valid || dut.since_reg == m_index + 4'd2 || (m_index == 4'd9 && dut.since_reg == 4'd1));
    end
  end
`endif

`ifdef CHECK_COVER
  always @(posedge clk) begin
    if (!init) begin
      cover (wrap_release[0] && flush_release);
      cover (wrap_release[0] && wrap_release[1]);
      cover (strip_open_release);
      cover (strip_off_release);
    end
  end
`endif

  bcp_link_align #(
      .LINKS        (LINKS),
      .STRIP_LINKS  (STRIP_LINKS),
      .DEPTH        (16),
      .DESC_DEPTH   (4),
      .RECORDS      (8),
      .LATENCY_RESET(8)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_rx_valid    (rx_valid),
      .s_rx_data     (rx_data),
      .s_rx_first    (rx_first),
      .s_rx_last     (rx_last),
      .s_rx_tag      (rx_tag),
      .s_rx_crc_ok   (rx_crc_ok),
      .s_rx_bcn_ok   (rx_bcn_ok),
      .s_rx_abort    (rx_abort),
      .s_rx_locked   ({ALL_LINKS{1'b1}}),
      .s_rx_lock_lost(rx_lock_lost),
      .s_xing_valid  (xing_valid),
      .s_xing_bunch  (xing_bunch),
      .s_xing_seq    (xing_seq),
      .s_xing_commit (xing_commit),
      .timing_resync (timing_resync),
      .m_valid       (m_valid),
      .m_index       (m_index),
      .m_data        (m_data),
      .m_strip_data  (m_strip_data),
      .m_bunch       (m_bunch),
      .m_seq         (m_seq),
      .m_token       (m_token),
      .m_status      (m_status),
      .m_strip_enable(m_strip_enable),
      .error         (error),
      .m_release     (m_release),
      .m_release_seq (m_release_seq),
      .m_latency     (m_latency),
      .strip_enable  (strip_enable),
      .s_reg_addr    (reg_addr),
      .s_reg_wdata   (reg_wdata),
      .s_reg_write   (reg_write),
      .s_reg_read    (reg_read),
      .s_reg_sel     (reg_sel),
      .m_reg_rdata   (m_reg_rdata),
      .m_reg_ack     (m_reg_ack),
      .m_reg_err     (m_reg_err)
  );

endmodule
