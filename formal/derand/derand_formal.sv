`include "bcp_defines.vh"

module derand_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       acc_valid,
    input wire [2:0] acc_ntower,
    input wire [2:0] acc_nresult,
    input wire       tcopy_go,
    input wire [1:0] tcopy_pick,
    input wire       tcopy_empty,
    input wire       rcopy_go,
    input wire [1:0] rcopy_pick,
    input wire       rcopy_empty,
    input wire       tready
);

  localparam DEPTH = 4;
  localparam STORE = 8;
`ifdef SHORT_EVENTS
  localparam MAX_SLICES = 1;
`else
  localparam MAX_SLICES = 5;
`endif

  // a one-slice event is 17 words and takes 24 sequencer cycles and a pipeline
  // of about six, so the limit leaves a margin of ten
  localparam WAIT_LIMIT = 40;

  // harness model of the queue and stores
  reg         started;
  reg  [ 2:0] next_tag;
  reg  [ 1:0] head_reg;
  reg  [ 2:0] count_reg;
  reg  [ 3:0] tower_free_reg;
  reg  [ 3:0] result_free_reg;
  reg         lost_pending_reg;
  reg  [ 2:0] entry_tag        [0:DEPTH-1];
  reg         entry_truncated  [0:DEPTH-1];
  reg         entry_lost       [0:DEPTH-1];
  reg  [ 2:0] entry_ntower     [0:DEPTH-1];
  reg  [ 2:0] entry_nresult    [0:DEPTH-1];

  // copy source
  reg         announced        [0:DEPTH-1];
  reg  [ 2:0] tower_due        [0:DEPTH-1];
  reg  [ 2:0] tower_index      [0:DEPTH-1];
  reg  [ 2:0] result_due       [0:DEPTH-1];
  reg  [ 2:0] result_index     [0:DEPTH-1];
  reg         slot_empty       [0:DEPTH-1];

  // accept seen one cycle ago
  reg         accept_q;
  reg         queued_q;
  reg         kept_q;
  reg  [ 1:0] slot_q;
  reg  [ 2:0] ntower_q;
  reg  [ 2:0] nresult_q;

  // port
  reg         in_event;
  reg         stalled;
  reg  [63:0] stalled_data;
  reg         stalled_last;
  reg  [ 1:0] copy_history;
  reg  [ 7:0] wait_reg;
  reg  [ 2:0] trailers_seen;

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
  wire        truncated;
  wire        kept;
  wire [ 1:0] tail;
  wire        transfer;
  wire        trailer;
  wire        head_ready;
  wire        quiet;

  assign tcopy_valid = tcopy_go && (tower_due[tcopy_pick] != 0);
  assign rcopy_valid = rcopy_go && (result_due[rcopy_pick] != 0);
  assign lost = (count_reg == DEPTH);
  assign truncated   = !lost && ((tower_free_reg < {1'b0, acc_ntower}) || (result_free_reg < {1'b0, acc_nresult}));
  assign kept = acc_valid && !lost;
  assign tail = head_reg + count_reg[1:0];
  assign transfer = tvalid && tready;
  assign trailer = transfer && tlast;

  // the head has been announced and every one of its slices copied
  assign head_ready  = (count_reg != 0) && announced[head_reg] &&
                       (tower_due[head_reg] == 0) && (result_due[head_reg] == 0);
  assign quiet = tready && !tcopy_valid && !rcopy_valid && (copy_history == 2'b00);

  bcp_derand #(
      .EVQ_DEPTH    (DEPTH),
      .EVQ_ADDR_W   (2),
      .TSTORE_DEPTH (STORE),
      .TSTORE_ADDR_W(3),
      .RSTORE_DEPTH (STORE),
      .RSTORE_ADDR_W(3)
  ) u_derand (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_acc_valid         (acc_valid),
      .s_acc_event         ({21'd0, next_tag}),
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
      .s_cfg_ntower_active (3'd1),
      .s_cfg_nresult_active(3'd1),
      .s_cfg_ntower_shadow (3'd1),
      .s_cfg_nresult_shadow(3'd1),
      .commit_armed        (1'b0),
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

    // reset first, then any time; slice counts of the specification
    assume (started || !rst_n);
    assume (acc_ntower >= 1 && acc_ntower <= MAX_SLICES);
    assume (acc_nresult >= 1 && acc_nresult <= MAX_SLICES);

    if (started && rst_n) begin
`ifdef CHECK_ORDER
      // accept response
      assert (resp_valid == accept_q);
      if (resp_valid) begin
        assert (resp_keep == kept_q);
        if (kept_q) begin
          assert (resp_slot == {4'd0, slot_q});
        end
      end

      // header of the oldest queued event
      if (transfer && !in_event) begin
        assert (count_reg != 0);
        assert (tdata[63:56] == 8'hB1);
        assert (tdata[23:0] == {21'd0, entry_tag[head_reg]});
        assert (tdata[38:36] == entry_ntower[head_reg]);
        assert (tdata[41:39] == entry_nresult[head_reg]);
        assert (tdata[42] == entry_truncated[head_reg]);
        assert (tdata[43] == entry_lost[head_reg]);
        assert (tdata[44] == slot_empty[head_reg]);
        assert (!tlast);
      end

      // trailer of the same event, exactly once
      if (trailer) begin
        assert (in_event);
        assert (count_reg != 0);
        assert (tdata[63:56] == 8'hE0);
        assert (tdata[39:16] == {21'd0, entry_tag[head_reg]});
      end

`endif

`ifdef CHECK_HOLD
      // stream holds while stalled
      if (stalled) begin
        assert (tvalid && tdata == stalled_data && tlast == stalled_last);
      end
`endif

`ifdef CHECK_PROGRESS
      assert (wait_reg < WAIT_LIMIT);
`endif
    end

    if (!rst_n) begin
      next_tag         <= 3'd0;
      head_reg         <= 2'd0;
      count_reg        <= 3'd0;
      tower_free_reg   <= STORE;
      result_free_reg  <= STORE;
      lost_pending_reg <= 1'b0;
      accept_q         <= 1'b0;
      queued_q         <= 1'b0;
      kept_q           <= 1'b0;
      in_event         <= 1'b0;
      stalled          <= 1'b0;
      copy_history     <= 2'b00;
      wait_reg         <= 8'd0;
      trailers_seen    <= 3'd0;
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        announced[slot]  <= 1'b0;
        tower_due[slot]  <= 3'd0;
        result_due[slot] <= 3'd0;
      end
    end else begin
      // accept decision
      if (acc_valid) begin
        next_tag <= next_tag + 1'b1;
        lost_pending_reg <= lost;
      end
      if (kept) begin
        entry_tag[tail]       <= next_tag;
        entry_truncated[tail] <= truncated;
        entry_lost[tail]      <= lost_pending_reg;
        entry_ntower[tail]    <= truncated ? 3'd0 : acc_ntower;
        entry_nresult[tail]   <= truncated ? 3'd0 : acc_nresult;
        announced[tail]       <= 1'b0;
        slot_empty[tail]      <= 1'b0;
      end
      accept_q <= acc_valid;
      queued_q <= kept;
      kept_q <= kept && !truncated;
      slot_q <= tail;
      ntower_q <= acc_ntower;
      nresult_q <= acc_nresult;

      // queue and store occupancy
      count_reg <= count_reg + {2'd0, kept} - {2'd0, trailer};
      tower_free_reg <= tower_free_reg - ((kept && !truncated) ? {1'b0, acc_ntower} : 4'd0) +
                        (trailer ? {1'b0, entry_ntower[head_reg]} : 4'd0);
      result_free_reg <= result_free_reg - ((kept && !truncated) ? {1'b0, acc_nresult} : 4'd0) +
                         (trailer ? {1'b0, entry_nresult[head_reg]} : 4'd0);
      if (trailer) begin
        head_reg <= head_reg + 1'b1;
        trailers_seen <= (trailers_seen == 3'd7) ? 3'd7 : trailers_seen + 1'b1;
      end

      // copies of an announced slot, slices in order, slots in any order
      if (queued_q) begin
        announced[slot_q] <= 1'b1;
      end
      if (kept_q) begin
        tower_due[slot_q]    <= ntower_q;
        tower_index[slot_q]  <= 3'd0;
        result_due[slot_q]   <= nresult_q;
        result_index[slot_q] <= 3'd0;
      end
      if (tcopy_valid) begin
        tower_due[tcopy_pick]   <= tower_due[tcopy_pick] - 1'b1;
        tower_index[tcopy_pick] <= tower_index[tcopy_pick] + 1'b1;
        if (tcopy_empty) begin
          slot_empty[tcopy_pick] <= 1'b1;
        end
      end
      if (rcopy_valid) begin
        result_due[rcopy_pick]   <= result_due[rcopy_pick] - 1'b1;
        result_index[rcopy_pick] <= result_index[rcopy_pick] + 1'b1;
        if (rcopy_empty) begin
          slot_empty[rcopy_pick] <= 1'b1;
        end
      end

      // port
      if (transfer) begin
        in_event <= !tlast;
      end
      stalled      <= tvalid && !tready;
      stalled_data <= tdata;
      stalled_last <= tlast;

      // quiet cycles spent on a ready head
      copy_history <= {copy_history[0], tcopy_valid || rcopy_valid};
      if (trailer) begin
        wait_reg <= 8'd0;
      end else if (head_ready && quiet && wait_reg != 8'hff) begin
        wait_reg <= wait_reg + 1'b1;
      end
    end
  end

`ifdef CHECK_COVER
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (trailer && trailers_seen == 3'd0);
    end
  end
`endif

endmodule
