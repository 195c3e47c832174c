module bcp_derand_sva #(
    parameter EVQ_DEPTH    = 64,
    parameter TSTORE_DEPTH = 64,
    parameter RSTORE_DEPTH = 256
) (
    input logic        clk,
    input logic        rst_n,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast,
    input logic [63:0] m_axis_tdata,
    input logic        s_acc_valid,
    input logic [23:0] s_acc_event,
    input logic        acc_lost,
    input logic        acc_alloc,
    input logic [31:0] queued_reg,
    input logic [31:0] tower_free_reg,
    input logic [31:0] result_free_reg,
    input logic        s1_push,
    input logic        item_full,
    input logic        out_push,
    input logic        out_full,
    input logic        tc2_valid_reg,
    input logic        s_rcopy_valid,
    input logic [ 4:0] acc_count_reg,
    input logic        busy
);

  // events in accept order, each exactly once
  logic [23:0] accepted[0:255];
  int          head;
  int          tail;

  always @(posedge clk) begin
    if (!rst_n) begin
      head <= 0;
      tail <= 0;
    end else begin
      if (acc_alloc) begin
        accepted[tail%256] <= s_acc_event;
        tail <= tail + 1;
      end
      if (m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
        head <= head + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tready && m_axis_tlast |-> head != tail && m_axis_tdata[39:16] == accepted[head%256]);

  // stream stability
  property stream_holds;
    @(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tlast
    );
  endproperty
  assert property (stream_holds);

  // occupancy of the queue and the stores
  assert property (@(posedge clk) disable iff (!rst_n) queued_reg <= EVQ_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) tower_free_reg <= TSTORE_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) result_free_reg <= RSTORE_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) head <= tail && tail - head == queued_reg);
  assert property (@(posedge clk) disable iff (!rst_n) acc_count_reg <= 18);

  // internal fifos never overrun
  assert property (@(posedge clk) disable iff (!rst_n) !(s1_push && item_full));
  assert property (@(posedge clk) disable iff (!rst_n) !(out_push && out_full));

  // a lost accept only with the queue full, and busy was high before it
  assert property (@(posedge clk) disable iff (!rst_n) s_acc_valid && acc_lost |-> queued_reg == EVQ_DEPTH && busy);
  assert property (@(posedge clk) !rst_n |-> busy && !m_axis_tvalid);

endmodule

bind bcp_derand bcp_derand_sva #(
    .EVQ_DEPTH   (EVQ_DEPTH),
    .TSTORE_DEPTH(TSTORE_DEPTH),
    .RSTORE_DEPTH(RSTORE_DEPTH)
) u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tdata   (m_axis_tdata),
    .s_acc_valid    (s_acc_valid),
    .s_acc_event    (s_acc_event),
    .acc_lost       (acc_lost),
    .acc_alloc      (acc_alloc),
    .queued_reg     (32'(queued_reg)),
    .tower_free_reg (32'(tower_free_reg)),
    .result_free_reg(32'(result_free_reg)),
    .s1_push        (s1_push),
    .item_full      (item_full),
    .out_push       (out_push),
    .out_full       (out_full),
    .tc2_valid_reg  (tc2_valid_reg),
    .s_rcopy_valid  (s_rcopy_valid),
    .acc_count_reg  (acc_count_reg),
    .busy           (busy)
);
