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
    input logic [ 2:0] s_acc_ntower,
    input logic [ 2:0] s_acc_nstrip,
    input logic [ 2:0] s_acc_nresult,
    input logic [ 2:0] s_acc_njet,
    input logic [ 2:0] s_acc_nside,
    input logic        m_acc_resp_valid,
    input logic [ 5:0] m_acc_resp_slot,
    input logic        m_acc_resp_keep,
    input logic        s_tcopy_valid,
    input logic [ 5:0] s_tcopy_slot,
    input logic [ 5:0] s_rcopy_slot,
    input logic        s_jcopy_valid,
    input logic [ 5:0] s_jcopy_slot,
    input logic [ 2:0] s_jcopy_index,
    input logic        s_scopy_valid,
    input logic [ 5:0] s_scopy_slot,
    input logic [ 2:0] s_scopy_index,
    input logic        s_xcopy_valid,
    input logic [ 5:0] s_xcopy_slot,
    input logic [ 2:0] s_xcopy_index,
    input logic        acc_lost,
    input logic        acc_alloc,
    input logic [31:0] queued_reg,
    input logic [31:0] tower_free_reg,
    input logic [31:0] result_free_reg,
    input logic        s1_push,
    input logic        item_full,
    input logic        out_push,
    input logic        out_full,
    input logic        s_rcopy_valid,
    input logic [ 4:0] acc_count_reg,
    input logic [ 1:0] group_count_reg,
    input logic        busy,
    input logic        margin_short,
    input logic        commit_armed,
    input logic [ 3:0] busy_events_reg,
    input logic [ 2:0] s_cfg_ntower_active,
    input logic [ 2:0] s_cfg_nresult_active,
    input logic [ 2:0] s_cfg_ntower_shadow,
    input logic [ 2:0] s_cfg_nresult_shadow,
    input logic [ 2:0] s_cfg_njet_active,
    input logic [ 2:0] s_cfg_njet_shadow,
    input logic [ 2:0] s_cfg_nstrip_active,
    input logic [ 2:0] s_cfg_nstrip_shadow,
    input logic [ 2:0] s_cfg_nside_active,
    input logic [ 2:0] s_cfg_nside_shadow
);

  // busy and the ARM margin from the free counts and the settings of the cycle before
  function automatic bit short_of(int free_tower, int free_result, int queued, int events,
                                  int ntower, int nentries);
    return free_tower < (events + 1) * ntower || free_result < (events + 1) * nentries
        || EVQ_DEPTH - queued < events + 1;
  endfunction

  function automatic int larger(int a, int b);
    return (a > b) ? a : b;
  endfunction

  logic busy_expected;
  logic margin_expected;
  logic settings_known;
  int   events_past;
  int   tower_active_past;
  int   result_active_past;
  int   tower_larger_past;
  int   result_larger_past;
  logic armed_past;

  // tower entries of one accept, Ng = Nt + Nf, and result entries, Ns = Nr + Nj + Nx
  int   active_groups;
  int   shadow_groups;
  int   active_entries;
  int   shadow_entries;

  assign active_groups = int'(s_cfg_ntower_active) + int'(s_cfg_nstrip_active);
  assign shadow_groups = int'(s_cfg_ntower_shadow) + int'(s_cfg_nstrip_shadow);
  assign active_entries = int'(s_cfg_nresult_active) + int'(s_cfg_njet_active) +
      int'(s_cfg_nside_active);
  assign shadow_entries = int'(s_cfg_nresult_shadow) + int'(s_cfg_njet_shadow) +
      int'(s_cfg_nside_shadow);

  always @(posedge clk) begin
    settings_known     <= rst_n;
    events_past        <= busy_events_reg;
    tower_active_past  <= active_groups;
    result_active_past <= active_entries;
    tower_larger_past  <= larger(active_groups, shadow_groups);
    result_larger_past <= larger(active_entries, shadow_entries);
    armed_past         <= commit_armed;
  end

  assign margin_expected = short_of(
      tower_free_reg,
      result_free_reg,
      queued_reg,
      events_past,
      tower_larger_past,
      result_larger_past
  );
  assign busy_expected = armed_past ? margin_expected : short_of(
      tower_free_reg,
      result_free_reg,
      queued_reg,
      events_past,
      tower_active_past,
      result_active_past
  );

  // rst_n as sampled at the edge, because it rises right after the edge that ends a
  // one-cycle reset, and an attempt that starts at that edge must be disabled too

  // in the first cycle after a reset the copies above still hold values from
  // before it, so the rules start one cycle later
  a_margin_rule :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) settings_known |-> margin_short == margin_expected);

  a_busy_rule :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) settings_known |-> busy == busy_expected);

  // with the commit armed in the cycle before, busy is the margin check
  a_busy_armed :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) settings_known && armed_past |-> busy == margin_short);

  // events in accept order, each exactly once
  logic [23:0] accepted        [0:255];
  logic [ 2:0] accepted_ntower [0:255];
  logic [ 2:0] accepted_nresult[0:255];
  logic [ 2:0] accepted_njet   [0:255];
  logic [ 2:0] accepted_nstrip [0:255];
  logic [ 2:0] accepted_nside  [0:255];
  logic        accepted_lost   [0:255];
  logic        accepted_kept   [0:255];
  logic        lost_pending;
  logic        queued_q;
  int          head;
  int          tail;

  always @(posedge clk) begin
    if (!rst_n) begin
      head         <= 0;
      tail         <= 0;
      lost_pending <= 1'b0;
    end else begin
      if (acc_alloc) begin
        accepted[tail%256]         <= s_acc_event;
        accepted_ntower[tail%256]  <= s_acc_ntower;
        accepted_nresult[tail%256] <= s_acc_nresult;
        accepted_njet[tail%256]    <= s_acc_njet;
        accepted_nstrip[tail%256]  <= s_acc_nstrip;
        accepted_nside[tail%256]   <= s_acc_nside;
        accepted_lost[tail%256]    <= lost_pending;
        tail                       <= tail + 1;
      end
      if (s_acc_valid) begin
        lost_pending <= acc_lost;
      end
      if (m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
        head <= head + 1;
      end
    end
  end

  // the response of a queued accept tells whether it was truncated
  always @(posedge clk) begin
    queued_q <= rst_n && acc_alloc;
    if (queued_q && m_acc_resp_valid) begin
      accepted_kept[(tail-1)%256] <= m_acc_resp_keep;
    end
  end

  // the header that opens an event names the same oldest event
  logic in_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_event <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      in_event <= !m_axis_tlast;
    end
  end

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_axis_tvalid && m_axis_tready && !in_event |-> head != tail && !m_axis_tlast &&
      m_axis_tdata[63:56] == 8'hB1 && m_axis_tdata[23:0] == accepted[head%256]);

  // the header carries the slice counts and flags of its accept
  logic [16:0] header_fields;

  always @(*) begin
    header_fields = {
      accepted_kept[head%256] ? accepted_nside[head%256] : 3'd0,
      accepted_kept[head%256] ? accepted_nstrip[head%256] : 3'd0,
      accepted_kept[head%256] ? accepted_njet[head%256] : 3'd0,
      accepted_lost[head%256],
      !accepted_kept[head%256],
      accepted_kept[head%256] ? accepted_nresult[head%256] : 3'd0,
      accepted_kept[head%256] ? accepted_ntower[head%256] : 3'd0
    };
  end

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_axis_tvalid && m_axis_tready &&
      !in_event |-> {m_axis_tdata[55:45], m_axis_tdata[43:36]} == {2'b00, header_fields});

  // the trailer closes the event that the header opened
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_axis_tvalid && m_axis_tready && m_axis_tlast |-> in_event && head != tail &&
      m_axis_tdata[63:56] == 8'hE0 && m_axis_tdata[39:16] == accepted[head%256]);

  // every accept is answered in the next cycle
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_acc_valid |=> m_acc_resp_valid);
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) !s_acc_valid |=> !m_acc_resp_valid);

  // queued accepts take the slots in turn
  logic       slot_due;
  logic [5:0] expected_slot;

  always @(posedge clk) begin
    slot_due      <= rst_n && acc_alloc;
    expected_slot <= 6'(tail % EVQ_DEPTH);
  end

  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) slot_due |-> m_acc_resp_slot == expected_slot);

  // progress: once every slice of the oldest event is copied, its trailer
  // leaves within WAIT_LIMIT cycles that have tready high and no copy in
  // flight. The limit is more than twice the longest event (five tower slices
  // of 101 words, five strip slices of 85, five result, jet and side slices,
  // header and trailer).
  localparam WAIT_LIMIT = 2048;

  logic       announced      [0:63];
  logic [2:0] towers_due     [0:63];
  logic [2:0] results_due    [0:63];
  logic [2:0] jets_expected  [0:63];
  logic [4:0] jets_copied    [0:63];
  logic [2:0] strips_expected[0:63];
  logic [4:0] strips_copied  [0:63];
  logic [2:0] sides_expected [0:63];
  logic [4:0] sides_copied   [0:63];
  logic [2:0] nside_q;
  logic       alloc_q;
  logic [2:0] ntower_q;
  logic [2:0] nresult_q;
  logic [2:0] njet_q;
  logic [2:0] nstrip_q;
  logic [5:0] head_slot;
  logic [1:0] copy_history;
  int         wait_cycles;
  logic       head_ready;
  logic       quiet;

  assign head_ready = head != tail && announced[head_slot] &&
                      towers_due[head_slot] == 0 && results_due[head_slot] == 0 &&
                      jets_copied[head_slot] == 5'((1 << jets_expected[head_slot]) - 1) &&
                      strips_copied[head_slot] == 5'((1 << strips_expected[head_slot]) - 1) &&
                      sides_copied[head_slot] == 5'((1 << sides_expected[head_slot]) - 1);
  assign quiet = m_axis_tready && !s_tcopy_valid && !s_rcopy_valid && !s_jcopy_valid &&
                 !s_scopy_valid && !s_xcopy_valid && copy_history == 2'b00;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_q      <= 1'b0;
      head_slot    <= 6'd0;
      copy_history <= 2'b00;
      wait_cycles  <= 0;
      for (int slot = 0; slot < 64; slot++) begin
        announced[slot] <= 1'b0;
        towers_due[slot] <= 3'd0;
        results_due[slot] <= 3'd0;
        jets_expected[slot] <= 3'd0;
        jets_copied[slot] <= 5'd0;
        strips_expected[slot] <= 3'd0;
        strips_copied[slot] <= 5'd0;
        sides_expected[slot] <= 3'd0;
        sides_copied[slot] <= 5'd0;
      end
    end else begin
      alloc_q   <= acc_alloc;
      ntower_q  <= s_acc_ntower;
      nresult_q <= s_acc_nresult;
      njet_q    <= s_acc_njet;
      nstrip_q  <= s_acc_nstrip;
      nside_q   <= s_acc_nside;
      if (m_acc_resp_valid && alloc_q) begin
        announced[m_acc_resp_slot] <= 1'b1;
        towers_due[m_acc_resp_slot] <= m_acc_resp_keep ? ntower_q : 3'd0;
        results_due[m_acc_resp_slot] <= m_acc_resp_keep ? nresult_q : 3'd0;
        jets_expected[m_acc_resp_slot] <= m_acc_resp_keep ? njet_q : 3'd0;
        jets_copied[m_acc_resp_slot] <= 5'd0;
        strips_expected[m_acc_resp_slot] <= m_acc_resp_keep ? nstrip_q : 3'd0;
        strips_copied[m_acc_resp_slot] <= 5'd0;
        sides_expected[m_acc_resp_slot] <= m_acc_resp_keep ? nside_q : 3'd0;
        sides_copied[m_acc_resp_slot] <= 5'd0;
      end
      if (s_tcopy_valid) begin
        towers_due[s_tcopy_slot] <= towers_due[s_tcopy_slot] - 3'd1;
      end
      if (s_rcopy_valid) begin
        results_due[s_rcopy_slot] <= results_due[s_rcopy_slot] - 3'd1;
      end
      if (s_jcopy_valid) begin
        jets_copied[s_jcopy_slot][s_jcopy_index] <= 1'b1;
      end
      if (s_scopy_valid) begin
        strips_copied[s_scopy_slot][s_scopy_index] <= 1'b1;
      end
      if (s_xcopy_valid) begin
        sides_copied[s_xcopy_slot][s_xcopy_index] <= 1'b1;
      end
      copy_history <= {
        copy_history[0],
        s_tcopy_valid || s_rcopy_valid || s_jcopy_valid || s_scopy_valid || s_xcopy_valid
      };
      if (m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
        announced[head_slot] <= 1'b0;
        head_slot <= 6'((head_slot + 1) % EVQ_DEPTH);
        wait_cycles <= 0;
      end else if (head_ready && quiet) begin
        wait_cycles <= wait_cycles + 1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) wait_cycles < WAIT_LIMIT);

  // a header is offered only once every slice of its event is copied
  a_header_after_copies :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) m_axis_tvalid && !in_event |-> head_ready);
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_tcopy_valid |-> towers_due[s_tcopy_slot] != 0);
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_rcopy_valid |-> results_due[s_rcopy_slot] != 0);

  // a jet copy goes to an announced event, with an index below its Nj, and each index once
  a_jet_copy_index :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_jcopy_valid |-> announced[s_jcopy_slot] && s_jcopy_index < jets_expected[s_jcopy_slot]);

  a_jet_copy_once :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_jcopy_valid |-> !jets_copied[s_jcopy_slot][s_jcopy_index]);

  // a strip copy likewise, and never in the cycle of a tower copy
  a_strip_copy_index :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_scopy_valid |-> announced[s_scopy_slot] && s_scopy_index < strips_expected[s_scopy_slot]);

  a_strip_copy_once :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_scopy_valid |-> !strips_copied[s_scopy_slot][s_scopy_index]);

  // a side copy likewise
  a_side_copy_index :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_xcopy_valid |-> announced[s_xcopy_slot] && s_xcopy_index < sides_expected[s_xcopy_slot]);

  a_side_copy_once :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_xcopy_valid |-> !sides_copied[s_xcopy_slot][s_xcopy_index]);

  a_copies_apart :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(s_tcopy_valid && s_scopy_valid));

  // stream stability
  property stream_holds;
    @(posedge clk) disable iff (!$sampled(
        rst_n
    )) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tlast
    );
  endproperty
  assert property (stream_holds);

  // occupancy of the queue and the stores
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) queued_reg <= EVQ_DEPTH);
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) tower_free_reg <= TSTORE_DEPTH);
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) result_free_reg <= RSTORE_DEPTH);
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) head <= tail && tail - head == queued_reg);
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) acc_count_reg <= 18);
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) group_count_reg <= 3);
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) acc_count_reg == 0 || group_count_reg == 0);

  // internal fifos never overrun
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(s1_push && item_full));
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(out_push && out_full));

  // a lost accept only with the queue full, and busy was high before it
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) s_acc_valid && acc_lost |-> queued_reg == EVQ_DEPTH && busy);
  assert property (@(posedge clk) !rst_n |-> busy && !m_axis_tvalid);

endmodule

bind bcp_derand bcp_derand_sva #(
    .EVQ_DEPTH   (EVQ_DEPTH),
    .TSTORE_DEPTH(TSTORE_DEPTH),
    .RSTORE_DEPTH(RSTORE_DEPTH)
) u_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axis_tvalid       (m_axis_tvalid),
    .m_axis_tready       (m_axis_tready),
    .m_axis_tlast        (m_axis_tlast),
    .m_axis_tdata        (m_axis_tdata),
    .s_acc_valid         (s_acc_valid),
    .s_acc_event         (s_acc_event),
    .s_acc_ntower        (s_acc_ntower),
    .s_acc_nstrip        (s_acc_nstrip),
    .s_acc_nresult       (s_acc_nresult),
    .s_acc_njet          (s_acc_njet),
    .s_acc_nside         (s_acc_nside),
    .m_acc_resp_valid    (m_acc_resp_valid),
    .m_acc_resp_slot     (m_acc_resp_slot),
    .m_acc_resp_keep     (m_acc_resp_keep),
    .s_tcopy_valid       (s_tcopy_valid),
    .s_tcopy_slot        (s_tcopy_slot),
    .s_rcopy_slot        (s_rcopy_slot),
    .s_jcopy_valid       (s_jcopy_valid),
    .s_jcopy_slot        (s_jcopy_slot),
    .s_jcopy_index       (s_jcopy_index),
    .s_scopy_valid       (s_scopy_valid),
    .s_scopy_slot        (s_scopy_slot),
    .s_scopy_index       (s_scopy_index),
    .s_xcopy_valid       (s_xcopy_valid),
    .s_xcopy_slot        (s_xcopy_slot),
    .s_xcopy_index       (s_xcopy_index),
    .acc_lost            (acc_lost),
    .acc_alloc           (acc_alloc),
    .queued_reg          (32'(queued_reg)),
    .tower_free_reg      (32'(tower_free_reg)),
    .result_free_reg     (32'(result_free_reg)),
    .s1_push             (s1_push),
    .item_full           (item_full),
    .out_push            (out_push),
    .out_full            (out_full),
    .s_rcopy_valid       (s_rcopy_valid),
    .acc_count_reg       (acc_count_reg),
    .group_count_reg     (group_count_reg),
    .busy                (busy),
    .margin_short        (margin_short),
    .commit_armed        (commit_armed),
    .busy_events_reg     (busy_events_reg),
    .s_cfg_ntower_active (s_cfg_ntower_active),
    .s_cfg_nresult_active(s_cfg_nresult_active),
    .s_cfg_ntower_shadow (s_cfg_ntower_shadow),
    .s_cfg_nresult_shadow(s_cfg_nresult_shadow),
    .s_cfg_njet_active   (s_cfg_njet_active),
    .s_cfg_njet_shadow   (s_cfg_njet_shadow),
    .s_cfg_nstrip_active (s_cfg_nstrip_active),
    .s_cfg_nstrip_shadow (s_cfg_nstrip_shadow),
    .s_cfg_nside_active  (s_cfg_nside_active),
    .s_cfg_nside_shadow  (s_cfg_nside_shadow)
);

module bcp_derand_tower_store_sva #(
    parameter TILE_WIDTH = 6144
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  copy_valid,
    input logic                  copy_strip,
    input logic                  s_tower_empty,
    input logic                  s_strip_empty,
    input logic [TILE_WIDTH-1:0] copy_tiles
);

  // a copy writes known bits into every tile, those a strip slice does not use as zeros.
  // empty slices are left out: their data from the pipe may be unknown, and are never read
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) copy_valid && !(copy_strip ? s_strip_empty : s_tower_empty) |-> !$isunknown(
      copy_tiles
  ));

endmodule

bind bcp_derand_tower_store bcp_derand_tower_store_sva #(
    .TILE_WIDTH(TILES * TILE_BITS)
) u_store_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .copy_valid   (copy_valid),
    .copy_strip   (copy_strip),
    .s_tower_empty(s_tower_empty),
    .s_strip_empty(s_strip_empty),
    .copy_tiles   (copy_tiles)
);
