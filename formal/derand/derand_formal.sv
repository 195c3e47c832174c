`include "bcp_defines.vh"

// small derandomizer with a copy source that serves every kept accept
module derand_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       acc_valid,
    input wire [2:0] acc_ntower,
    input wire [2:0] acc_nresult,
    input wire       tready,
    input wire       armed,
    input wire [2:0] ntower_active,
    input wire [2:0] nresult_active,
    input wire [2:0] ntower_shadow,
    input wire [2:0] nresult_shadow,
    input wire       tcopy_go,
    input wire [1:0] tcopy_pick,
    input wire       tcopy_empty,
    input wire       rcopy_go,
    input wire [1:0] rcopy_pick,
    input wire       rcopy_empty
);

  localparam DEPTH = 4;

  reg         started;
  reg  [23:0] event_count;
  reg  [23:0] expected       [0:DEPTH-1];
  reg  [ 2:0] expected_count;
  reg  [ 1:0] expected_head;
  reg  [ 2:0] tower_due      [0:DEPTH-1];
  reg  [ 2:0] tower_index    [0:DEPTH-1];
  reg  [ 2:0] result_due     [0:DEPTH-1];
  reg  [ 2:0] result_index   [0:DEPTH-1];
  reg         stalled;
  reg  [63:0] stalled_data;
  reg         stalled_last;

  wire [63:0] tdata;
  wire        tvalid;
  wire        tlast;
  wire        busy;
  wire [ 1:0] error;
  wire        resp_valid;
  wire [ 5:0] resp_slot;
  wire        resp_keep;
  wire [31:0] reg_rdata;
  wire        reg_ack;
  wire        reg_err;
  wire        tcopy_valid;
  wire        rcopy_valid;
  wire        lost;
  wire        trailer;

  assign tcopy_valid = tcopy_go && (tower_due[tcopy_pick] != 0);
  assign rcopy_valid = rcopy_go && (result_due[rcopy_pick] != 0);
  assign lost        = (expected_count == DEPTH);
  assign trailer     = tvalid && tready && tlast;

  bcp_derand #(
      .EVQ_DEPTH    (DEPTH),
      .EVQ_ADDR_W   (2),
      .TSTORE_DEPTH (4),
      .TSTORE_ADDR_W(2),
      .RSTORE_DEPTH (4),
      .RSTORE_ADDR_W(2)
  ) u_derand (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_acc_valid         (acc_valid),
      .s_acc_event         (event_count),
      .s_acc_bunch         (12'd0),
      .s_acc_ntower        (acc_ntower),
      .s_acc_nresult       (acc_nresult),
      .m_acc_resp_valid    (resp_valid),
      .m_acc_resp_slot     (resp_slot),
      .m_acc_resp_keep     (resp_keep),
      .s_tcopy_valid       (tcopy_valid),
      .s_tcopy_slot        ({4'd0, tcopy_pick}),
      .s_tcopy_index       (tower_index[tcopy_pick]),
      .s_tcopy_empty       (tcopy_empty),
      .s_tcopy_data        ({`BCP_SLICE_BITS{1'b0}}),
      .s_rcopy_valid       (rcopy_valid),
      .s_rcopy_slot        ({4'd0, rcopy_pick}),
      .s_rcopy_index       (result_index[rcopy_pick]),
      .s_rcopy_empty       (rcopy_empty),
      .s_rcopy_data        ({`BCP_ROW_BITS{1'b0}}),
      .s_cfg_ntower_active (ntower_active),
      .s_cfg_nresult_active(nresult_active),
      .s_cfg_ntower_shadow (ntower_shadow),
      .s_cfg_nresult_shadow(nresult_shadow),
      .commit_armed        (armed),
      .m_axis_tdata        (tdata),
      .m_axis_tvalid       (tvalid),
      .m_axis_tready       (tready),
      .m_axis_tlast        (tlast),
      .busy                (busy),
      .error               (error),
      .s_reg_addr          (16'd0),
      .s_reg_wdata         (32'd0),
      .s_reg_write         (1'b0),
      .s_reg_read          (1'b0),
      .s_reg_sel           (1'b0),
      .m_reg_rdata         (reg_rdata),
      .m_reg_ack           (reg_ack),
      .m_reg_err           (reg_err)
  );

  initial started = 1'b0;

  integer slot;

  always @(posedge clk) begin
    started <= 1'b1;

    // reset in the first cycle, legal slice counts
    assume (started || !rst_n);
    assume (acc_ntower >= 1 && acc_ntower <= 2);
    assume (acc_nresult >= 1 && acc_nresult <= 2);
    assume (ntower_active >= 1 && ntower_active <= 5);
    assume (nresult_active >= 1 && nresult_active <= 5);
    assume (ntower_shadow >= 1 && ntower_shadow <= 5);
    assume (nresult_shadow >= 1 && nresult_shadow <= 5);

    if (started && rst_n) begin
      // events leave in accept order, each exactly once
      if (trailer) begin
        assert (expected_count != 0);
        assert (tdata[39:16] == expected[expected_head]);
      end
      if (stalled) begin
        assert (tvalid && tdata == stalled_data && tlast == stalled_last);
      end
    end

    if (!rst_n) begin
      event_count    <= 24'd0;
      expected_count <= 3'd0;
      expected_head  <= 2'd0;
      stalled        <= 1'b0;
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        tower_due[slot]  <= 3'd0;
        result_due[slot] <= 3'd0;
      end
    end else begin
      stalled      <= tvalid && !tready;
      stalled_data <= tdata;
      stalled_last <= tlast;
      if (acc_valid) begin
        event_count <= event_count + 1'b1;
        if (!lost) begin
          expected[expected_head+expected_count[1:0]] <= event_count;
        end
      end
      expected_count <= expected_count + {2'd0, acc_valid && !lost} - {2'd0, trailer};
      if (trailer) begin
        expected_head <= expected_head + 1'b1;
      end

      // copies of a kept accept, in any order between slots
      if (resp_valid && resp_keep) begin
        tower_due[resp_slot[1:0]]    <= acc_ntower_held;
        tower_index[resp_slot[1:0]]  <= 3'd0;
        result_due[resp_slot[1:0]]   <= acc_nresult_held;
        result_index[resp_slot[1:0]] <= 3'd0;
      end
      if (tcopy_valid) begin
        tower_due[tcopy_pick]   <= tower_due[tcopy_pick] - 1'b1;
        tower_index[tcopy_pick] <= tower_index[tcopy_pick] + 1'b1;
      end
      if (rcopy_valid) begin
        result_due[rcopy_pick]   <= result_due[rcopy_pick] - 1'b1;
        result_index[rcopy_pick] <= result_index[rcopy_pick] + 1'b1;
      end
    end
  end

  reg [2:0] acc_ntower_held;
  reg [2:0] acc_nresult_held;

  always @(posedge clk) begin
    acc_ntower_held  <= acc_ntower;
    acc_nresult_held <= acc_nresult;
  end

endmodule
