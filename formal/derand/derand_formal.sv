`include "bcp_defines.vh"

module derand_formal (
    input wire       clk,
    input wire       rst_n,
    input wire       acc_valid,
    input wire       pick,
    input wire [2:0] acc_ntower,
    input wire [2:0] acc_nresult,
    input wire [2:0] acc_njet,
    input wire [2:0] acc_nstrip,
    input wire [2:0] acc_nside,
    input wire       tcopy_go,
    input wire [1:0] tcopy_pick,
    input wire       tcopy_empty,
    input wire       rcopy_go,
    input wire [1:0] rcopy_pick,
    input wire       rcopy_empty,
    input wire       jcopy_go,
    input wire [1:0] jcopy_pick,
    input wire       jcopy_empty,
    input wire       scopy_go,
    input wire [1:0] scopy_pick,
    input wire       scopy_empty,
    input wire       xcopy_go,
    input wire [1:0] xcopy_pick,
    input wire       xcopy_empty,
    input wire       tready
);

  localparam DEPTH = 4;
  localparam TSTORE = 16;
  localparam RSTORE = 16;
`ifdef SHORT_EVENTS
  localparam MAX_SLICES = 1;
`else
  localparam MAX_SLICES = 5;
`endif

  // an event of one slice of each kind is 28 words and takes 38 sequencer
  // cycles and a pipeline of about six, so the limit leaves a margin of four.
  // Short events carry no side slice, because nine more words would need a
  // limit above the 50-cycle bound of the progress task.
  localparam WAIT_LIMIT = 48;

  // One accept, chosen freely, carries 1 in bit 0 of its event number, and
  // every other event number is 0. When that accept is kept, the harness
  // counts the queued events ahead of it, so the marked event must open and
  // close exactly when that count reaches zero, and never at any other time.
  // The derandomizer only stores and forwards event numbers, so what holds
  // for the marked event holds for every event.
  reg         started;
  reg  [ 2:0] count_reg;
  reg  [ 1:0] tail_reg;
  reg  [ 1:0] head_reg;
  reg         chosen_reg;
  reg         marked_queued_reg;
  reg  [ 2:0] ahead_reg;
  reg         entry_truncated      [0:DEPTH-1];
  reg         entry_jets           [0:DEPTH-1];
  reg         entry_strips         [0:DEPTH-1];

  // header fields of the marked event, with truncation as responded
  reg         lost_pending_reg;
  reg         marked_q;
  reg         marked_lost_reg;
  reg         marked_truncated_reg;
  reg  [ 2:0] marked_ntower_reg;
  reg  [ 2:0] marked_nresult_reg;
  reg  [ 2:0] marked_njet_reg;
  reg  [ 2:0] marked_nstrip_reg;
  reg  [ 2:0] marked_nside_reg;
  wire        marked_truncated;
  wire [16:0] marked_fields;

  // copy source
  reg         announced            [0:DEPTH-1];
  reg  [ 2:0] tower_due            [0:DEPTH-1];
  reg  [ 2:0] tower_index          [0:DEPTH-1];
  reg  [ 2:0] result_due           [0:DEPTH-1];
  reg  [ 2:0] result_index         [0:DEPTH-1];
  reg  [ 2:0] jet_due              [0:DEPTH-1];
  reg  [ 2:0] jet_index            [0:DEPTH-1];
  reg  [ 2:0] strip_due            [0:DEPTH-1];
  reg  [ 2:0] strip_index          [0:DEPTH-1];
  reg  [ 2:0] side_due             [0:DEPTH-1];
  reg  [ 2:0] side_index           [0:DEPTH-1];

  // accept seen one cycle ago
  reg         accept_q;
  reg         queued_q;
  reg  [ 1:0] slot_q;
  reg  [ 2:0] ntower_q;
  reg  [ 2:0] nresult_q;
  reg  [ 2:0] njet_q;
  reg  [ 2:0] nstrip_q;
  reg  [ 2:0] nside_q;

  // port
  reg         in_event;
  reg         stalled;
  reg  [63:0] stalled_data;
  reg         stalled_last;
  reg  [ 1:0] copy_history;
  reg  [ 7:0] wait_reg;

  // cover marks
  reg  [ 2:0] trailers_seen;
  reg         truncated_left;
  reg         marked_left;
  reg         whole_left;
  reg         jets_left;
  reg         strips_left;
  reg         stall_seen;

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
  wire        jcopy_valid;
  wire        scopy_valid;
  wire        xcopy_valid;
  wire        lost;
  wire        kept;
  wire        mark;
  wire        marked_head;
  wire        transfer;
  wire        opening;
  wire        trailer;
  wire        head_ready;
  wire        quiet;

  assign tcopy_valid = tcopy_go && (tower_due[tcopy_pick] != 0);
  assign rcopy_valid = rcopy_go && (result_due[rcopy_pick] != 0);
  assign jcopy_valid = jcopy_go && (jet_due[jcopy_pick] != 0);
  // the pipeline never sends a strip copy in the cycle of a tower copy
  assign scopy_valid = scopy_go && (strip_due[scopy_pick] != 0) && !tcopy_valid;
  assign xcopy_valid = xcopy_go && (side_due[xcopy_pick] != 0);
  assign lost = (count_reg == DEPTH);
  assign kept = acc_valid && !lost;
  assign mark = pick && !chosen_reg;
  assign marked_head = marked_queued_reg && (ahead_reg == 3'd0);
  assign marked_truncated = marked_q ? !resp_keep : marked_truncated_reg;
  assign marked_fields = {
    marked_truncated ? 3'd0 : marked_nside_reg,
    marked_truncated ? 3'd0 : marked_nstrip_reg,
    marked_truncated ? 3'd0 : marked_njet_reg,
    marked_lost_reg,
    marked_truncated,
    marked_truncated ? 3'd0 : marked_nresult_reg,
    marked_truncated ? 3'd0 : marked_ntower_reg
  };
  assign transfer = tvalid && tready;
  assign opening = transfer && !in_event;
  assign trailer = transfer && tlast;

  // the head has been announced and every one of its slices copied
  assign head_ready  = (count_reg != 0) && announced[head_reg] &&
                       (tower_due[head_reg] == 0) && (result_due[head_reg] == 0) &&
                       (jet_due[head_reg] == 0) && (strip_due[head_reg] == 0) &&
                       (side_due[head_reg] == 0);
  assign quiet = tready && !tcopy_valid && !rcopy_valid && !jcopy_valid && !scopy_valid &&
      !xcopy_valid &&
      (copy_history == 2'b00);

  bcp_derand #(
      .EVQ_DEPTH    (DEPTH),
      .EVQ_ADDR_W   (2),
      .TSTORE_DEPTH (TSTORE),
      .TSTORE_ADDR_W(4),
      .RSTORE_DEPTH (RSTORE),
      .RSTORE_ADDR_W(4)
  ) u_derand (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_acc_valid         (acc_valid),
      .s_acc_event         ({23'd0, mark}),
      .s_acc_bunch         (12'd0),
      .s_acc_ntower        (acc_ntower),
      .s_acc_nstrip        (acc_nstrip),
      .s_acc_nresult       (acc_nresult),
      .s_acc_njet          (acc_njet),
      .s_acc_nside         (acc_nside),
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
      .s_jcopy_valid       (jcopy_valid),
      .s_jcopy_slot        ({4'd0, jcopy_pick}),
      .s_jcopy_index       (jet_index[jcopy_pick]),
      .s_jcopy_empty       (jcopy_empty),
      .s_jcopy_data        ({`BCP_JET_SLICE_BITS{1'b0}}),
      .s_scopy_valid       (scopy_valid),
      .s_scopy_slot        ({4'd0, scopy_pick}),
      .s_scopy_index       (strip_index[scopy_pick]),
      .s_scopy_empty       (scopy_empty),
      .s_scopy_data        ({`BCP_STRIP_SLICE_BITS{1'b0}}),
      .s_xcopy_valid       (xcopy_valid),
      .s_xcopy_slot        ({4'd0, xcopy_pick}),
      .s_xcopy_index       (side_index[xcopy_pick]),
      .s_xcopy_empty       (xcopy_empty),
      .s_xcopy_data        ({`BCP_SIDE_ROW_BITS{1'b0}}),
      .s_cfg_ntower_active (3'd1),
      .s_cfg_nresult_active(3'd1),
      .s_cfg_ntower_shadow (3'd1),
      .s_cfg_nresult_shadow(3'd1),
      .s_cfg_njet_active   (3'd0),
      .s_cfg_njet_shadow   (3'd0),
      .s_cfg_nstrip_active (3'd0),
      .s_cfg_nstrip_shadow (3'd0),
      .s_cfg_nside_active  (3'd0),
      .s_cfg_nside_shadow  (3'd0),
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
    assume (acc_njet <= MAX_SLICES);
    assume (acc_nstrip <= MAX_SLICES);
    assume (acc_nside <= MAX_SLICES);
`ifdef SHORT_EVENTS
    assume (acc_nside == 3'd0);
`endif

    if (started && rst_n) begin
`ifdef CHECK_ORDER
      // accept response, slots in accept order
      assert (resp_valid == accept_q);
      if (resp_valid && queued_q) begin
        assert (resp_slot == {4'd0, slot_q});
      end

      // an event opens with a header, the marked one exactly when it is the oldest
      if (opening) begin
        assert (count_reg != 0);
        assert (!tlast);
        assert (tdata[63:56] == 8'hB1);
        assert (tdata[0] == marked_head);
        if (marked_head) begin
          assert ({tdata[53:45], tdata[43:36]} == marked_fields);
        end
      end

      // and closes with a trailer of the same event
      if (trailer) begin
        assert (in_event);
        assert (count_reg != 0);
        assert (tdata[63:56] == 8'hE0);
        assert (tdata[16] == marked_head);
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
      count_reg         <= 3'd0;
      tail_reg          <= 2'd0;
      head_reg          <= 2'd0;
      chosen_reg        <= 1'b0;
      marked_queued_reg <= 1'b0;
      ahead_reg         <= 3'd0;
      lost_pending_reg  <= 1'b0;
      marked_q          <= 1'b0;
      accept_q          <= 1'b0;
      queued_q          <= 1'b0;
      in_event          <= 1'b0;
      stalled           <= 1'b0;
      copy_history      <= 2'b00;
      wait_reg          <= 8'd0;
      trailers_seen     <= 3'd0;
      truncated_left    <= 1'b0;
      whole_left        <= 1'b0;
      jets_left         <= 1'b0;
      strips_left       <= 1'b0;
      marked_left       <= 1'b0;
      stall_seen        <= 1'b0;
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        announced[slot]  <= 1'b0;
        tower_due[slot]  <= 3'd0;
        result_due[slot] <= 3'd0;
        jet_due[slot]    <= 3'd0;
        strip_due[slot]  <= 3'd0;
        side_due[slot]   <= 3'd0;
      end
    end else begin
      // queue, and the marked event's place in it
      if (kept) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (trailer) begin
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_reg + {2'd0, kept} - {2'd0, trailer};
      if (acc_valid) begin
        lost_pending_reg <= lost;
      end
      marked_q <= kept && mark;
      if (marked_q) begin
        marked_truncated_reg <= !resp_keep;
      end
      if (kept && mark) begin
        marked_lost_reg    <= lost_pending_reg;
        marked_ntower_reg  <= acc_ntower;
        marked_nresult_reg <= acc_nresult;
        marked_njet_reg    <= acc_njet;
        marked_nstrip_reg  <= acc_nstrip;
        marked_nside_reg   <= acc_nside;
      end
      if (kept && mark) begin
        chosen_reg        <= 1'b1;
        marked_queued_reg <= 1'b1;
        ahead_reg         <= count_reg - {2'd0, trailer};
      end else if (trailer && marked_queued_reg) begin
        if (ahead_reg == 3'd0) begin
          marked_queued_reg <= 1'b0;
        end else begin
          ahead_reg <= ahead_reg - 1'b1;
        end
      end
      accept_q  <= acc_valid;
      queued_q  <= kept;
      slot_q    <= tail_reg;
      ntower_q  <= acc_ntower;
      nresult_q <= acc_nresult;
      njet_q    <= acc_njet;
      nstrip_q  <= acc_nstrip;
      nside_q   <= acc_nside;

      // copies of an announced slot, slices in order, slots in any order
      // the copy source follows the response, so truncated events get no copies
      if (queued_q) begin
        announced[slot_q]       <= 1'b1;
        entry_truncated[slot_q] <= !resp_keep;
        entry_jets[slot_q]      <= resp_keep && (njet_q != 0);
        entry_strips[slot_q]    <= resp_keep && (nstrip_q != 0);
      end
      if (queued_q && resp_keep) begin
        tower_due[slot_q]    <= ntower_q;
        tower_index[slot_q]  <= 3'd0;
        result_due[slot_q]   <= nresult_q;
        result_index[slot_q] <= 3'd0;
        jet_due[slot_q]      <= njet_q;
        jet_index[slot_q]    <= 3'd0;
        strip_due[slot_q]    <= nstrip_q;
        strip_index[slot_q]  <= 3'd0;
        side_due[slot_q]     <= nside_q;
        side_index[slot_q]   <= 3'd0;
      end
      if (tcopy_valid) begin
        tower_due[tcopy_pick]   <= tower_due[tcopy_pick] - 1'b1;
        tower_index[tcopy_pick] <= tower_index[tcopy_pick] + 1'b1;
      end
      if (rcopy_valid) begin
        result_due[rcopy_pick]   <= result_due[rcopy_pick] - 1'b1;
        result_index[rcopy_pick] <= result_index[rcopy_pick] + 1'b1;
      end
      if (jcopy_valid) begin
        jet_due[jcopy_pick]   <= jet_due[jcopy_pick] - 1'b1;
        jet_index[jcopy_pick] <= jet_index[jcopy_pick] + 1'b1;
      end
      if (scopy_valid) begin
        strip_due[scopy_pick]   <= strip_due[scopy_pick] - 1'b1;
        strip_index[scopy_pick] <= strip_index[scopy_pick] + 1'b1;
      end
      if (xcopy_valid) begin
        side_due[xcopy_pick]   <= side_due[xcopy_pick] - 1'b1;
        side_index[xcopy_pick] <= side_index[xcopy_pick] + 1'b1;
      end

      // port
      if (transfer) begin
        in_event <= !tlast;
      end
      stalled <= tvalid && !tready;
      stalled_data <= tdata;
      stalled_last <= tlast;

      // quiet cycles spent on a ready head
      copy_history <= {
        copy_history[0], tcopy_valid || rcopy_valid || jcopy_valid || scopy_valid || xcopy_valid
      };
      if (trailer) begin
        wait_reg <= 8'd0;
      end else if (head_ready && quiet && wait_reg != 8'hff) begin
        wait_reg <= wait_reg + 1'b1;
      end

      // what the cover asks for
      if (trailer) begin
        trailers_seen <= (trailers_seen == 3'd7) ? 3'd7 : trailers_seen + 1'b1;
        if (marked_head) begin
          marked_left <= 1'b1;
        end
        if (entry_truncated[head_reg]) begin
          truncated_left <= 1'b1;
        end else begin
          whole_left <= 1'b1;
        end
        if (entry_jets[head_reg]) begin
          jets_left <= 1'b1;
        end
        if (entry_strips[head_reg]) begin
          strips_left <= 1'b1;
        end
      end
      if (tvalid && !tready) begin
        stall_seen <= 1'b1;
      end
    end
  end

`ifdef CHECK_ORDER
  // Invariant of the order proof. Under the zero store reads every word
  // other than a header or trailer is zero, so the words in flight, read
  // from the port backwards, must be whole events in queue order. The
  // sequencer, the descriptor queue and the counters must continue them.
  localparam PIPE = 19;
  localparam [1:0] ITEM_WORD = 2'd0;
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DESC = 4'd1;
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
  localparam ITEM_W = 135;
  localparam OUT_W = 73;
  localparam DESC_W = 61;
  localparam EVENT_BIT = 8;

  reg                  pipe_valid    [0:PIPE-1];
  reg     [      64:0] pipe_word     [0:PIPE-1];
  reg     [ITEM_W-1:0] item_entry;
  reg     [ OUT_W-1:0] out_entry;
  reg                  pipe_ok;
  reg                  item_ok;
  reg                  scan_open;
  reg     [       4:0] scan_index;
  reg                  in_progress;
  reg                  header_issued;
  reg     [       4:0] queued_after;
  reg                  queue_ok;
  reg     [       1:0] queue_slot;
  reg     [DESC_W-1:0] queue_entry;
  reg                  queue_marked;
  integer              position;

  function automatic marked_at(input [4:0] index);
    marked_at = marked_queued_reg && ({2'd0, ahead_reg} == index);
  endfunction

  // side, strip and jet slices, lost, truncated, result and tower slices, as the header orders them
  function automatic [16:0] desc_fields(input [DESC_W-1:0] entry);
    desc_fields = {
      entry[DESC_W-15-:3],
      entry[DESC_W-12-:3],
      entry[DESC_W-3-:3],
      entry[DESC_W-1-:2],
      entry[DESC_W-6-:6]
    };
  endfunction

  function automatic [16:0] header_fields(input [64:0] word);
    header_fields = {word[53:45], word[43:36]};
  endfunction

  always @(*) begin
    // port side first: output fifo head, then its memory in order
    out_entry = u_derand.u_format.u_out_fifo.fresh_reg ? u_derand.u_format.u_out_fifo.u_ram.g_flops.u_model.rd_data :
        u_derand.u_format.u_out_fifo.hold_reg;
    pipe_valid[0] = u_derand.u_format.u_out_fifo.head_valid_reg;
    pipe_word[0] = out_entry[64:0];
    for (position = 0; position < 8; position = position + 1) begin
      out_entry = u_derand.u_format.u_out_fifo.u_ram.g_flops.u_model.mem[
          u_derand.u_format.u_out_fifo.rd_ptr_reg + position[2:0]];
      pipe_valid[1+position] = (position < u_derand.u_format.u_out_fifo.ram_count_reg);
      pipe_word[1+position] = out_entry[64:0];
    end

    // item fifo, word items only
    item_entry = u_derand.u_format.u_item_fifo.fresh_reg ? u_derand.u_format.u_item_fifo.u_ram.g_flops.u_model.rd_data :
        u_derand.u_format.u_item_fifo.hold_reg;
    item_ok = !u_derand.u_format.u_item_fifo.head_valid_reg || !item_entry[ITEM_W-2];
    pipe_valid[9] = u_derand.u_format.u_item_fifo.head_valid_reg &&
        (item_entry[ITEM_W-1-:2] == ITEM_WORD);
    pipe_word[9] = {item_entry[ITEM_W-3], item_entry[63:0]};
    for (position = 0; position < 8; position = position + 1) begin
      item_entry = u_derand.u_format.u_item_fifo.u_ram.g_flops.u_model.mem[
          u_derand.u_format.u_item_fifo.rd_ptr_reg + position[2:0]];
      pipe_valid[10+position] = (position < u_derand.u_format.u_item_fifo.ram_count_reg) &&
          (item_entry[ITEM_W-1-:2] == ITEM_WORD);
      if (position < u_derand.u_format.u_item_fifo.ram_count_reg && item_entry[ITEM_W-2]) begin
        item_ok = 1'b0;
      end
      pipe_word[10+position] = {item_entry[ITEM_W-3], item_entry[63:0]};
    end

    // issue stage
    pipe_valid[18] = u_derand.u_format.s1_valid_reg && !u_derand.u_format.s1_meta_reg &&
        (u_derand.u_format.s1_type_reg == ITEM_WORD);
    pipe_word[18] = {
      u_derand.u_format.s1_last_reg,
      u_derand.u_format.s1_result_reg ? 64'd0 : u_derand.u_format.s1_word_reg
    };

    // whole events: header, zero words, trailer
    pipe_ok = 1'b1;
    scan_open = !in_event;
    scan_index = 5'd0;
    for (position = 0; position < PIPE; position = position + 1) begin
      if (pipe_valid[position]) begin
        if (scan_open) begin
          if (pipe_word[position][63:56] != 8'hB1 || pipe_word[position][64] ||
              pipe_word[position][0] != marked_at(
                  scan_index
              ) || (marked_at(
                  scan_index
              ) && header_fields(
                  pipe_word[position]
              ) != marked_fields)) begin
            pipe_ok = 1'b0;
          end
          scan_open = 1'b0;
        end else if (pipe_word[position][64]) begin
          if (pipe_word[position][63:56] != 8'hE0 || pipe_word[position][16] != marked_at(
                  scan_index
              )) begin
            pipe_ok = 1'b0;
          end
          scan_open  = 1'b1;
          scan_index = scan_index + 1'b1;
        end else if (pipe_word[position][63:56] != 8'h00 || pipe_word[position][16] || pipe_word[position][0]) begin
          pipe_ok = 1'b0;
        end
      end
    end

    // the sequencer continues the last event, or starts the next
    in_progress = (u_derand.u_format.state_reg != ST_IDLE);
    case (u_derand.u_format.state_reg)
      ST_SLICE_WORDS, ST_PACK, ST_FLUSH, ST_RESULT, ST_JET, ST_SIDE, ST_TRAILER:
      header_issued = 1'b1;
      ST_META, ST_META_WAIT:
      header_issued = (u_derand.u_format.slice_reg != 0) || u_derand.u_format.strip_phase_reg;
      default: header_issued = 1'b0;
    endcase

    // and the queue holds the events after it
    queued_after = {2'd0, count_reg} - scan_index - {4'd0, in_progress};
    queue_ok = 1'b1;
    for (position = 0; position < DEPTH; position = position + 1) begin
      queue_slot   = u_derand.start_slot_reg + {1'b0, in_progress} + position[1:0];
      queue_entry  = u_derand.u_desc_ram.g_flops.u_model.mem[queue_slot];
      queue_marked = marked_at(scan_index + {4'd0, in_progress} + position[4:0]);
      if (position < u_derand.unstarted_reg &&
          (queue_entry[EVENT_BIT] != queue_marked || (queue_marked && desc_fields(
              queue_entry
          ) != marked_fields))) begin
        queue_ok = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (started) begin
      // harness against the queue
      assert (count_reg <= DEPTH);
      assert (count_reg == u_derand.queued_reg);
      assert (tail_reg == u_derand.alloc_slot_reg);
      assert (lost_pending_reg == u_derand.lost_pending_reg);
      assert (!marked_queued_reg || (chosen_reg && ahead_reg < count_reg));

      // fifos
      assert (u_derand.u_format.u_item_fifo.ram_count_reg <= 8);
      assert (u_derand.u_format.u_item_fifo.wr_ptr_reg - u_derand.u_format.u_item_fifo.rd_ptr_reg ==
              u_derand.u_format.u_item_fifo.ram_count_reg[2:0]);
      assert (!u_derand.u_format.u_item_fifo.fresh_reg || u_derand.u_format.u_item_fifo.head_valid_reg);
      assert ({1'b0, u_derand.u_format.u_item_fifo.stored} + {4'd0, u_derand.u_format.s1_push} <= 5'd8);
      assert (u_derand.u_format.u_out_fifo.ram_count_reg <= 8);
      assert (u_derand.u_format.u_out_fifo.wr_ptr_reg - u_derand.u_format.u_out_fifo.rd_ptr_reg ==
              u_derand.u_format.u_out_fifo.ram_count_reg[2:0]);
      assert (!u_derand.u_format.u_out_fifo.fresh_reg || u_derand.u_format.u_out_fifo.head_valid_reg);
      assert (u_derand.u_format.acc_count_reg == 0);
      assert (u_derand.u_format.group_count_reg == 0);
      assert (!u_derand.u_format.s1_valid_reg || !u_derand.u_format.s1_type_reg[0]);
      assert (item_ok);
      assert (u_derand.u_format.state_reg <= ST_SIDE);

      // words in flight, sequencer and queue
      assert (pipe_ok);
      assert (in_progress ? (scan_open == !header_issued) : scan_open);
      assert (scan_index + {4'd0, in_progress} + {2'd0, u_derand.unstarted_reg} == {2'd0, count_reg});
      assert (u_derand.alloc_slot_reg == u_derand.start_slot_reg + {1'b0, in_progress} + queued_after[1:0]);
      if (u_derand.u_format.state_reg == ST_DESC) begin
        assert (u_derand.u_desc_ram.g_flops.u_model.rd_data[EVENT_BIT] == marked_at(scan_index));
        if (marked_at(scan_index)) begin
          assert (desc_fields(u_derand.u_desc_ram.g_flops.u_model.rd_data) == marked_fields);
        end
      end else if (in_progress) begin
        assert (u_derand.u_format.desc_reg[EVENT_BIT] == marked_at(scan_index));
        if (marked_at(scan_index)) begin
          assert (desc_fields(u_derand.u_format.desc_reg) == marked_fields);
        end
      end
      assert (queue_ok);

      // tower and strip slices of the current event stay below their counts
      case (u_derand.u_format.state_reg)
        ST_META, ST_META_WAIT, ST_SLICE_WORDS, ST_PACK, ST_FLUSH: begin
          assert (u_derand.u_format.slice_reg < u_derand.u_format.phase_slices);
        end
        ST_HEADER: begin
          assert (u_derand.u_format.slice_reg == 0);
          assert (!u_derand.u_format.strip_phase_reg);
        end
        default: ;
      endcase
    end
  end
`endif

`ifdef CHECK_COVER
  // The stimulus is fixed, which only narrows the search: reset in the first
  // cycle only, accepts of one tower, one result and up to one jet slice in
  // cycles 3 to 7 with the second marked,
  // copies as early as possible and tready low in cycles 10 to 14. The free
  // counts at the port decide truncation. They need two cycles to empty a
  // store, so the accepts start late.
  reg [5:0] cycle_reg;

  always @(posedge clk) begin
    if (!started) begin
      cycle_reg <= 6'd0;
    end else if (cycle_reg != 6'd63) begin
      cycle_reg <= cycle_reg + 1'b1;
    end
  end

  // COVER_STRIPS runs one accept of one tower, one strip and one result
  // slice in cycle 3 with tready high, in a task of its own, because the
  // strip event is three steps deeper than the others and each step there
  // costs minutes.
  always @(*) begin
    assume (tcopy_go && rcopy_go && jcopy_go && scopy_go && xcopy_go);
    assume (!started || rst_n);
`ifdef COVER_STRIPS
    assume (acc_ntower == 3'd1 && acc_nresult == 3'd1 && acc_njet == 3'd0 && acc_nstrip == 3'd1 &&
            acc_nside == 3'd0);
    assume (acc_valid == (started && cycle_reg == 6'd3));
    assume (pick == (cycle_reg == 6'd3));
    assume (tready);
`else
    assume (acc_ntower == 3'd1 && acc_nresult == 3'd1 && acc_njet <= 3'd1 && acc_nstrip == 3'd0 &&
            acc_nside == 3'd0);
    assume (acc_valid == (started && cycle_reg >= 6'd3 && cycle_reg <= 6'd7));
    assume (pick == (cycle_reg == 6'd4));
    assume (tready == (cycle_reg < 6'd10 || cycle_reg > 6'd14));
`endif
  end

  // Four events leave, the marked one among them, with the port stalled at
  // least once; a truncated event leaves after a whole one; an event with a
  // jet slice leaves; an accept is lost. A whole event takes about 24 cycles, so the first two covers are
  // separate to keep the depth short.
  always @(posedge clk) begin
    if (started && rst_n) begin
`ifdef COVER_STRIPS
      cover (trailer && marked_head && entry_strips[head_reg]);
`else
      cover (trailer && trailers_seen == 3'd3 && truncated_left && stall_seen && (marked_left || marked_head));
      cover (trailer && whole_left && entry_truncated[head_reg]);
      cover (trailer && entry_jets[head_reg]);
      cover (resp_valid && !queued_q);
`endif
    end
  end
`endif

`ifdef CHECK_FIRST
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (trailer && trailers_seen == 3'd0);
    end
  end
`endif

endmodule
