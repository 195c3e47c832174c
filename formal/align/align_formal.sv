`include "bcp_defines.vh"

module align_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [ 1:0] rx_valid,
    input wire [ 1:0] rx_abort,
    input wire [ 1:0] rx_lock_lost,
    input wire [ 1:0] rx_crc_ok,
    input wire [ 1:0] rx_bcn_ok,
    input wire [23:0] rx_tag,
    input wire [63:0] rx_payload,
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

  reg                 init = 1'b1;
  reg  [         3:0] position      [0:LINKS-1];
  reg  [         7:0] written_frames[0:LINKS-1];
  reg  [         7:0] last_released [0:LINKS-1];
  reg  [         4:0] since_word0;
  wire [   LINKS-1:0] rx_first;
  wire [   LINKS-1:0] rx_last;
  wire [LINKS*64-1:0] rx_data;
  wire                m_valid;
  wire [         3:0] m_index;
  wire [LINKS*64-1:0] m_data;
  wire [        11:0] m_bunch;
  wire [         9:0] m_seq;
  wire                m_token;
  wire [ LINKS*8-1:0] m_status;
  wire [   LINKS-1:0] error;
  wire [        31:0] m_reg_rdata;
  wire                m_reg_ack;
  wire                m_reg_err;

  // receiver framing: word 0 carries the frame number, so the release order can be read back
  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link
      assign rx_first[link] = (position[link] == 4'd0);
      assign rx_last[link] = (position[link] == 4'd9);
      assign rx_data[64*link+:64] = rx_first[link] ? {56'd0, written_frames[link] + 8'd1} : rx_payload;

      always @(posedge clk) begin
        if (!rst_n || rx_lock_lost[link]) begin
          position[link] <= 4'd0;
        end else if (rx_valid[link]) begin
          position[link] <= rx_last[link] ? 4'd0 : position[link] + 4'd1;
        end
        if (init) written_frames[link] <= 8'd0;
        else if (rx_valid[link] && rx_first[link])
          written_frames[link] <= written_frames[link] + 8'd1;
      end

      always @(*) begin
        if (rx_lock_lost[link]) assume (!rx_valid[link]);
        if (rx_abort[link]) assume (rx_lock_lost[link] && position[link] != 4'd0);
        assume (written_frames[link] != 8'hff);
      end

      // frames of one link leave in the order they were written
      always @(posedge clk) begin
        if (init) begin
          last_released[link] <= 8'd0;
        end else if (m_valid && m_index == 4'd0 && m_data[64*link+:8] != 8'd0) begin
          last_released[link] <= m_data[64*link+:8];
        end
`ifdef CHECK_ORDER
        // bounded: align.sby checks this to a depth of 24 cycles
        if (!init && rst_n && m_valid && m_index == 4'd0 && m_data[64*link+:8] != 8'd0) begin
          assert (m_data[64*link+:8] > last_released[link]);
          assert (m_data[64*link+:8] <= written_frames[link]);
        end
`endif
      end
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

  bcp_link_align #(
      .LINKS        (LINKS),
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
      .s_rx_locked   (2'b11),
      .s_rx_lock_lost(rx_lock_lost),
      .s_xing_valid  (xing_valid),
      .s_xing_bunch  (xing_bunch),
      .s_xing_seq    (xing_seq),
      .s_xing_commit (xing_commit),
      .timing_resync (timing_resync),
      .m_valid       (m_valid),
      .m_index       (m_index),
      .m_data        (m_data),
      .m_bunch       (m_bunch),
      .m_seq         (m_seq),
      .m_token       (m_token),
      .m_status      (m_status),
      .error         (error),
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
