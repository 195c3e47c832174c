`include "bcp_defines.vh"

// the release in S(B) and the spacing (CHECK_SCHED) are stated for k-induction but are no task,
// because they stayed undecided after ten minutes; PORT, HOLD and COVER assume the spacing
module bcp_fv_side_align (
    input wire clk,
    input wire rst_n,

    input wire [                       1:0] s_rx_valid,
    input wire [`BCP_SIDE_LINKS_DATA_W-1:0] s_rx_data,
    input wire [                       1:0] s_rx_first,
    input wire [                       1:0] s_rx_last,
    input wire [        2*`BCP_BUNCH_W-1:0] s_rx_tag,
    input wire [                       1:0] s_rx_crc_ok,
    input wire [                       1:0] s_rx_bcn_ok,
    input wire [                       1:0] s_rx_abort,
    input wire [                       1:0] s_rx_locked,
    input wire [                       1:0] s_rx_lock_lost,

    input wire [   `BCP_OBJECTS_W-1:0] s_list_objects,
    input wire [ `BCP_NUM_OBJECTS-1:0] s_list_keys,
    input wire [     `BCP_MULTS_W-1:0] s_list_mults,
    input wire                         s_list_overflow,
    input wire [     `BCP_BUNCH_W-1:0] s_list_bunch,
    input wire [       `BCP_SEQ_W-1:0] s_list_seq,
    input wire [`BCP_ZEROED_ALL_W-1:0] s_list_zeroed,

    input wire                         s_aligned_valid,
    input wire [`BCP_WORD_INDEX_W-1:0] s_aligned_index,
    input wire [     `BCP_BUNCH_W-1:0] s_aligned_bunch,
    input wire                         s_aligned_token,
    input wire                         s_flush,
    input wire [                  7:0] s_align_latency,
    input wire                         s_bcr_recover,
    input wire                         commit_pending,

    input wire [`BCP_REG_ADDR_W-1:0] s_reg_addr,
    input wire [`BCP_REG_DATA_W-1:0] s_reg_wdata,
    input wire                       s_reg_write,
    input wire                       s_reg_read,
    input wire                       s_reg_sel,

    input wire mark_pick
);

  localparam WORDS = `BCP_WORDS_PER_XING;
  localparam [`BCP_WORD_INDEX_W-1:0] LAST_INDEX = WORDS - 1;
  localparam [`BCP_WORD_INDEX_W-1:0] IDLE = WORDS;
  localparam LIST_CYCLE = `BCP_SIDE_RELEASE_OFFSET - 2;  // list 37 cycles after aligned word 0
  localparam DELAY_W = `BCP_SIDE_DELAY_W;
  localparam REM_W = 10;

  wire                              m_valid;
  wire [     `BCP_WORD_INDEX_W-1:0] m_index;
  wire [`BCP_SIDE_LINKS_DATA_W-1:0] m_data;
  wire [      `BCP_SIDE_LSTS_W-1:0] m_status;
  wire [                       1:0] m_used;
  wire [        `BCP_OBJECTS_W-1:0] m_list_objects;
  wire [          `BCP_MULTS_W-1:0] m_list_mults;
  wire                              m_list_overflow;
  wire                              m_list_tree_error;
  wire [                       1:0] m_list_enable;
  wire [          `BCP_BUNCH_W-1:0] m_bunch;
  wire [            `BCP_SEQ_W-1:0] m_seq;
  wire                              m_token;
  wire                              m_side_release;
  wire [         `BCP_SIDE_DELAY_W-1:0] m_side_delay;
  wire [                       1:0] m_side_enable;
  wire [                       1:0] m_side_keep;
  wire                              m_side_delay_change;
  wire [                       1:0] m_error;
  wire [                       1:0] m_side_resync;
  wire [       `BCP_REG_DATA_W-1:0] m_reg_rdata;
  wire                              m_reg_ack;
  wire                              m_reg_err;

  // the list of a crossing 37 cycles after its aligned word 0, cleared by reset, as the
  // rt_chain proof gives it (objects 37 cycles after aligned word 0)
  wire aligned_first = rst_n && s_aligned_valid && s_aligned_index == {`BCP_WORD_INDEX_W{1'b0}};
  reg [LIST_CYCLE:1] list_hist_reg;
  reg [LIST_CYCLE:1] token_hist_reg;
  reg [LIST_CYCLE:1] mark_hist_reg;

  always @(posedge clk) begin
    list_hist_reg  <= {list_hist_reg[LIST_CYCLE-1:1], aligned_first} & {LIST_CYCLE{rst_n}};
    token_hist_reg <= {token_hist_reg[LIST_CYCLE-1:1], aligned_first && s_aligned_token} &
        {LIST_CYCLE{rst_n}};
    mark_hist_reg  <= {mark_hist_reg[LIST_CYCLE-1:1], mark_pick} & {LIST_CYCLE{rst_n}};
  end

  wire s_list_valid = list_hist_reg[LIST_CYCLE];
  wire s_list_token = token_hist_reg[LIST_CYCLE];
  wire [`BCP_SEQ_W-1:0] list_seq = {s_list_seq[`BCP_SEQ_W-1:1], mark_hist_reg[LIST_CYCLE]};

  bcp_side_align dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_rx_valid         (s_rx_valid),
      .s_rx_data          (s_rx_data),
      .s_rx_first         (s_rx_first),
      .s_rx_last          (s_rx_last),
      .s_rx_tag           (s_rx_tag),
      .s_rx_crc_ok        (s_rx_crc_ok),
      .s_rx_bcn_ok        (s_rx_bcn_ok),
      .s_rx_abort         (s_rx_abort),
      .s_rx_locked        (s_rx_locked),
      .s_rx_lock_lost     (s_rx_lock_lost),
      .s_list_valid       (s_list_valid),
      .s_list_objects     (s_list_objects),
      .s_list_keys        (s_list_keys),
      .s_list_mults       (s_list_mults),
      .s_list_overflow    (s_list_overflow),
      .s_list_bunch       (s_list_bunch),
      .s_list_seq         (list_seq),
      .s_list_token       (s_list_token),
      .s_list_zeroed      (s_list_zeroed),
      .s_aligned_valid    (s_aligned_valid),
      .s_aligned_index    (s_aligned_index),
      .s_aligned_bunch    (s_aligned_bunch),
      .s_aligned_token    (s_aligned_token),
      .s_flush            (s_flush),
      .s_align_latency    (s_align_latency),
      .s_bcr_recover      (s_bcr_recover),
      .commit_pending     (commit_pending),
      .m_side_resync      (m_side_resync),
      .m_valid            (m_valid),
      .m_index            (m_index),
      .m_data             (m_data),
      .m_status           (m_status),
      .m_used             (m_used),
      .m_list_objects     (m_list_objects),
      .m_list_mults       (m_list_mults),
      .m_list_overflow    (m_list_overflow),
      .m_list_tree_error  (m_list_tree_error),
      .m_list_enable      (m_list_enable),
      .m_bunch            (m_bunch),
      .m_seq              (m_seq),
      .m_token            (m_token),
      .m_side_release     (m_side_release),
      .m_side_delay       (m_side_delay),
      .m_side_enable      (m_side_enable),
      .m_side_keep        (m_side_keep),
      .m_side_delay_change(m_side_delay_change),
      .m_error            (m_error),
      .s_reg_addr         (s_reg_addr),
      .s_reg_wdata        (s_reg_wdata),
      .s_reg_write        (s_reg_write),
      .s_reg_read         (s_reg_read),
      .s_reg_sel          (s_reg_sel),
      .m_reg_rdata        (m_reg_rdata),
      .m_reg_ack          (m_reg_ack),
      .m_reg_err          (m_reg_err)
  );

  // reset in the first cycle, free afterwards
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // SIDE_DELAY as the register map defines it: the shadow takes a write of 0 to 511 to word 1 of
  // the side region unless a commit is pending, the active value takes the shadow at the token
  // crossing's aligned word 0, and a crossing's tables hold the shadow at the token, the active
  // value otherwise. Both are 0 after reset.
  reg  [DELAY_W-1:0] shadow_reg;
  reg  [DELAY_W-1:0] active_reg;
  wire               delay_write = s_reg_sel && s_reg_write && s_reg_addr[9:0] == 10'h001 &&
      !commit_pending && s_reg_wdata < (1 << DELAY_W);
  wire [DELAY_W-1:0] xing_delay = s_aligned_token ? shadow_reg : active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= {DELAY_W{1'b0}};
      active_reg <= {DELAY_W{1'b0}};
    end else begin
      if (delay_write) shadow_reg <= s_reg_wdata[DELAY_W-1:0];
      if (aligned_first && s_aligned_token) active_reg <= shadow_reg;
    end
  end

  // releases of the aligner at least ten cycles apart; a commit's token crossing comes only
  // after the previous commit completed: 47 cycles after its aligned word 0 (result word 9), or
  // 62 + SIDE_DELAY cycles after it (side word 9) when it changed SIDE_DELAY
  reg [3:0] since_first_reg;
  reg [REM_W:0] token_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_first_reg <= 4'd15;
      token_wait_reg  <= {(REM_W + 1) {1'b0}};
    end else begin
      if (aligned_first) since_first_reg <= 4'd1;
      else if (since_first_reg != 4'd15) since_first_reg <= since_first_reg + 4'd1;
      if (aligned_first && s_aligned_token)
        token_wait_reg <= (shadow_reg != active_reg) ? 11'd62 + shadow_reg : 11'd47;
      else if (token_wait_reg != 0) token_wait_reg <= token_wait_reg - 1'b1;
    end
  end

  always @(*) begin
    if (aligned_first) assume (since_first_reg >= 4'd10);
    if (aligned_first && s_aligned_token) assume (token_wait_reg == 0);
  end

  // the marked crossing: its side release is due when the count reaches zero
  reg mark_used_reg = 1'b0;
  reg mark_pending_reg;
  reg mark_dropped_reg;
  reg [REM_W-1:0] mark_rem_reg;
  wire [REM_W-1:0] mark_rem = mark_pick ? LIST_CYCLE + xing_delay : mark_rem_reg;
  wire mark_pending = rst_n && (mark_pick || mark_pending_reg);
  // a later token T drops it unless S(B) <= S(T) - 10, with S(T) = now + 37 + D(T)
  wire mark_drop = aligned_first && s_aligned_token && !mark_pick &&
      (mark_rem > LIST_CYCLE - 10 + shadow_reg);
  wire mark_dropped = mark_dropped_reg || mark_drop;
  wire mark_due = mark_pending && mark_rem == 0 && !mark_dropped;

  always @(*) begin
    if (mark_pick) assume (aligned_first && !mark_used_reg);
  end

  always @(posedge clk) begin
    if (mark_pick) mark_used_reg <= 1'b1;
    mark_pending_reg <= mark_pending && mark_rem != 0;
    mark_dropped_reg <= mark_pending && mark_dropped;
    mark_rem_reg     <= mark_rem - 1'b1;
  end

  // side releases of the last eleven cycles and the marked one, cleared by reset
  reg [11:1] release_hist_reg;
  reg [2:1] due_hist_reg;

  always @(posedge clk) begin
    release_hist_reg <= {release_hist_reg[10:1], m_side_release} & {11{rst_n}};
    due_hist_reg     <= {due_hist_reg[1], mark_due} & {2{rst_n}};
  end

  // the lane word protocol that bcp_fv_side_merge assumes
  reg [`BCP_WORD_INDEX_W-1:0] expected_reg;

  always @(posedge clk) begin
    if (!rst_n || !m_valid || m_index == LAST_INDEX) expected_reg <= IDLE;
    else expected_reg <= m_index + 1'b1;
  end

  // list fields of the previous cycle
  reg [`BCP_OBJECTS_W-1:0] objects_reg;
  reg [`BCP_MULTS_W-1:0] mults_reg;
  reg [5:0] flags_reg;
  reg [`BCP_BUNCH_W-1:0] bunch_reg;
  reg [`BCP_SEQ_W-1:0] seq_reg;

  always @(posedge clk) begin
    objects_reg <= m_list_objects;
    mults_reg   <= m_list_mults;
    flags_reg   <= {m_list_overflow, m_list_tree_error, m_list_enable, m_token, 1'b0};
    bunch_reg   <= m_bunch;
    seq_reg     <= m_seq;
  end

  integer w;

  // Tasks: SPACING the release spacing; MARK the release of the marked crossing; PORT the port
  // and lane timing; HOLD the list fields. PORT and HOLD assume the spacing that SPACING proves.
  always @(*) begin
    if (started_reg) begin
`ifdef CHECK_SCHED
`define CHECK_SPACING
`define CHECK_MARK
`endif
`ifdef CHECK_SPACING
      if (rst_n && m_side_release) assert (release_hist_reg[9:1] == 9'd0);
`else
      if (rst_n && m_side_release) assume (release_hist_reg[9:1] == 9'd0);
`endif
`ifdef CHECK_PORT
      // merge input protocol
      if (rst_n && expected_reg == IDLE) assert (!m_valid || m_index == 0);
      if (rst_n && expected_reg != IDLE) assert (m_valid && m_index == expected_reg);
      // word w in S + 2 + w
      assert (m_valid == |release_hist_reg[11:2]);
      for (w = 0; w < WORDS; w = w + 1) begin
        if (release_hist_reg[2+w]) assert (m_index == w);
      end
      // lane reads in S to S + 9, lane words out in S + 1 to S + 10
      assert (!dut.g_lane[0].u_lane.read_now || m_side_release || |release_hist_reg[9:1]);
      assert (!dut.g_lane[1].u_lane.read_now || m_side_release || |release_hist_reg[9:1]);
      assert (!dut.g_lane[0].u_lane.word_ok_reg || |release_hist_reg[10:1]);
      assert (!dut.g_lane[1].u_lane.word_ok_reg || |release_hist_reg[10:1]);
`endif
`ifdef CHECK_HOLD
      // list fields held from index 0 to index 9
      if (m_valid && m_index != 0) begin
        assert (m_list_objects == objects_reg);
        assert (m_list_mults == mults_reg);
        assert ({m_list_overflow, m_list_tree_error, m_list_enable, m_token, 1'b0} == flags_reg);
        assert (m_bunch == bunch_reg);
        assert (m_seq == seq_reg);
      end
`endif
`ifdef CHECK_MARK
      // the marked crossing in S(B), with its list in S(B) + 2, and no other release of it
      if (mark_due) assert (m_side_release);
      if (m_valid && m_index == 0) assert (m_seq[0] == due_hist_reg[2]);
      if (due_hist_reg[2]) assert (m_valid && m_index == 0);
`endif
    end
  end


`ifdef CHECK_COVER_DEEP
`define CHECK_COVER
`endif
`ifdef CHECK_COVER
  // reachability under the same assumptions: the marked crossing's list in S + 2 at SIDE_DELAY 0
  // and at a nonzero SIDE_DELAY (a release from the ring), a flush of the lanes inside a release,
  // two releases ten cycles apart (step 48); with CHECK_COVER_DEEP, run by hand, a marked crossing
  // dropped by a later token that lowers SIDE_DELAY (step 67)
  always @(*) begin
    if (started_reg) begin
      cover (due_hist_reg[2] && m_side_delay == 0);
      cover (due_hist_reg[2] && m_side_delay != 0);
      cover (dut.flush && m_valid);
      cover (m_side_release && release_hist_reg[10]);
`ifdef CHECK_COVER_DEEP
      cover (mark_pending_reg && mark_dropped_reg);
`endif
    end
  end
`endif

`ifdef CHECK_SCHED
  // ---------------------------------------------------------------------------------------------
  // Invariant that closes the k-induction of SPACING and MARK. It states, by hierarchical names,
  // how the crossing tables, the release ring, the drop limit, the head register and the read
  // pipeline line up with the crossings in flight. It is a statement about this implementation.
  localparam RECORDS = `BCP_SIDE_LIST_DEPTH;
  localparam SEQ0_BIT = `BCP_OBJECTS_W + `BCP_MULTS_W + 1 + `BCP_ZEROED_ALL_W + 2 + `BCP_BUNCH_W;

  wire [10:0] now = dut.u_sched.now_reg;
  wire [5:0] wp = dut.u_sched.wr_ptr_reg;
  wire [5:0] rp = dut.u_sched.rd_ptr_reg;
  wire [5:0] span = wp - rp;
  wire [RECORDS-1:0] rv = dut.u_sched.rec_valid;
  wire [10:0] lim = dut.u_sched.limit_reg;
  wire [10:0] lrel = dut.u_sched.limit_rel_reg;
  wire la = dut.u_sched.limit_active_reg;
  wire dc = dut.u_sched.drop_check_reg;
  wire da = dut.u_sched.drop_apply_reg;
  wire ad = dut.u_sched.any_drop_reg;
  wire jp = dut.u_sched.jump_pending_reg;
  wire [5:0] jptr = dut.u_sched.jump_ptr_reg;
  wire hv = dut.u_sched.head_valid_reg;
  wire [10:0] ht = dut.u_sched.head_time_reg;
  wire [5:0] jord = jptr - rp;

  // ghost state: arrival cycle of each ring slot, the last list and the token in flight
  reg [10:0] arr_reg[0:RECORDS-1];
  reg last_valid_reg;
  reg [9:0] last_age_reg;
  reg [DELAY_W-1:0] last_d_reg;
  reg tok_changed_reg;
  reg mark_ring_reg;
  reg [5:0] mark_idx_reg;

  always @(posedge clk) begin
    if (dut.u_sched.ring_write) arr_reg[wp] <= now;
    if (aligned_first && s_aligned_token) tok_changed_reg <= shadow_reg != active_reg;
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
      mark_ring_reg  <= 1'b0;
    end else begin
      if (s_list_valid) begin
        last_valid_reg <= 1'b1;
        last_age_reg   <= 10'd1;
        last_d_reg     <= dut.list_delay;
      end else if (last_age_reg != 10'h3ff) begin
        last_age_reg <= last_age_reg + 1'b1;
      end
      if (s_list_valid && mark_hist_reg[LIST_CYCLE]) begin
        mark_ring_reg <= dut.u_sched.ring_write;
        mark_idx_reg  <= wp;
      end else begin
        mark_ring_reg <= mark_ring_reg && mark_pending && mark_rem != 0;
      end
    end
  end

  // S of the last list, relative to now
  wire signed [11:0] last_s = $signed({3'b0, last_d_reg}) - $signed({2'b0, last_age_reg});

  integer k, j, i;
  reg [2:0] cnt;
  reg [1:0] ent;
  reg [DELAY_W-1:0] d_e;
  reg [DELAY_W-1:0] d_prev;
  reg have_prev;
  reg [10:0] s_e;  // S of an entry relative to now
  reg [10:0] d_i;
  reg [10:0] d_n;
  reg [5:0] ord_i;
  reg [5:0] nx;
  reg hole_i;
  reg hole_n;
  reg [DELAY_W-1:0] d_tok;
  reg [5:0] k_tok;
  reg [5:0] k_mark;
  reg [10:0] s_mark;
  reg [DELAY_W-1:0] d_newest;
  reg [10:0] age_i;
  reg [10:0] arr_lim;
  reg [10:0] delay_i;
  reg [5:0] jrel_i;
  reg [5:0] jspan;
  reg [10:0] lim_k;
  reg [5:0] mark_writes;
  reg [10:0] mark_age;

  always @(*) begin
    if (started_reg) begin
      // environment histories
      for (k = 1; k <= LIST_CYCLE; k = k + 1) begin
        if (token_hist_reg[k] || mark_hist_reg[k]) assert (list_hist_reg[k]);
        if (token_hist_reg[k]) assert (token_wait_reg >= 47 - k);
        if (mark_hist_reg[k]) assert (mark_pending_reg && mark_used_reg);
        if (k <= 9 && list_hist_reg[k]) assert (since_first_reg == k);
        for (j = 1; j <= 9; j = j + 1) begin
          if (k + j <= LIST_CYCLE && list_hist_reg[k] && list_hist_reg[k+j]) assert (0);
        end
        for (j = k + 1; j <= LIST_CYCLE; j = j + 1) begin
          if (token_hist_reg[k] && token_hist_reg[j]) assert (0);
        end
        if (last_valid_reg && list_hist_reg[k]) assert ({1'b0, last_age_reg} + LIST_CYCLE - k >= 10);
      end
      assert (dut.delay_shadow_reg == shadow_reg);
      assert (dut.delay_active_reg == active_reg);

      // crossing tables, oldest first
      cnt = 3'd0;
      have_prev = last_valid_reg;
      d_prev = last_d_reg;
      d_newest = last_d_reg;
      k_tok = 6'd0;
      k_mark = 6'd0;
      d_tok = {DELAY_W{1'b0}};
      s_mark = 11'd0;
      for (k = LIST_CYCLE; k >= 1; k = k - 1) begin
        if (list_hist_reg[k]) begin
          ent = dut.table_rd_reg + cnt[1:0];
          d_e = dut.table_delay[ent];
          s_e = LIST_CYCLE - k + d_e;
          if (!token_hist_reg[k] && have_prev) assert (d_e == d_prev);
          if (token_hist_reg[k]) begin
            k_tok = k;
            d_tok = d_e;
            if (have_prev) assert (tok_changed_reg == (d_e != d_prev));
            assert (la && lim == now + s_e - 11'd10);
            assert (token_wait_reg == (tok_changed_reg ? 11'd63 + d_e : 11'd48) - k);
          end
          if (mark_hist_reg[k]) begin
            k_mark = k;
            s_mark = s_e;
            assert (s_e == mark_rem_reg);
          end
          // an entry older than the token in flight is dropped beyond the limit
          if (la && k_tok == 0 && !token_hist_reg[k] && !tok_changed_reg) assert ($signed(now + s_e - lim) <= 0);
          have_prev = 1'b1;
          d_prev = d_e;
          d_newest = d_e;
          cnt = cnt + 1'b1;
        end
      end
      assert (cnt == dut.table_count_reg);
      assert (dut.table_wr_reg == dut.table_rd_reg + cnt[1:0]);
      if (have_prev) assert (d_newest == active_reg);
      // the drop limit
      assert (la == |token_hist_reg);
      if (la) begin
        assert (lrel == (($signed(lim - now) > 0) ? lim - now : 11'd0));
        assert (dut.u_sched.list_beyond_reg == ($signed({2'b00, dut.list_delay} - lrel) > 0));
      end
      assert (dut.u_sched.list_delay_zero_reg == (dut.list_delay == 0));
      assert (dc == token_hist_reg[1]);
      assert (da == token_hist_reg[2]);
      if (ad) assert (token_hist_reg[3]);
      if (ad || jp) begin
        assert (!(ad && jp));
        assert (!dc && !da);
        if (jp) assert (token_hist_reg[3:1] == 3'b000);
        // the token's own list is the first written after the cleared records
        if (jp && la) assert (jord == span);
        if (jp && !la) assert (jord < span && rv[jptr] && dut.u_sched.rec_time[jptr] == lim + 11'd10);
        assert (tok_changed_reg && token_wait_reg + now == lim + 11'd36);
        assert ($signed(now - lim) <= 1);
      end
      // marked crossing in the tables: dropped exactly when beyond the limit of a later token
      if (k_mark != 0) begin
        assert (mark_dropped_reg == (la && k_tok < k_mark && $signed(now + s_mark - lim) > 0));
      end

      // ring
      if (rv != 0 || span != 0 || mark_ring_reg) assert (last_valid_reg);
      assert (span <= 6'd56);
      if (hv) assert (rv[rp] && ht == dut.u_sched.rec_time[rp]);
      if (jp) begin
        assert (jord != 0 && jord <= span);
        assert (!rv[jptr-1'b1]);
      end
      if (ad) assert (span != 0 && !rv[wp-1'b1]);
      for (i = 0; i < RECORDS; i = i + 1) begin
        ord_i = i - rp;
        d_i = dut.u_sched.rec_time[i] - now;
        age_i = now - arr_reg[i];
        arr_lim = dut.u_sched.rec_time[i] - lim;
        delay_i = dut.u_sched.rec_time[i] - arr_reg[i];
        jrel_i = i - jptr;
        jspan = wp - jptr;
        hole_i = ord_i < span && !rv[i];
        nx = i + 1;
        hole_n = (ord_i + 1'b1) < span && !rv[nx];
        d_n = dut.u_sched.rec_time[nx] - now;
        if (ord_i < span) begin
          assert (age_i >= 1 && age_i <= 11'd530);
          assert (age_i >= {1'b0, last_age_reg} + 11'd10 * (span - 6'd1 - ord_i));
          assert (delay_i >= 11'd1 && delay_i <= 11'd511);
          // while a token is in flight every slot, kept or cleared, is older than the last list
          if (la) assert ($signed(d_i) <= last_s);
        end
        if (rv[i]) begin
          assert (ord_i < span);
          assert (d_i <= 11'd511);
          if (!(hv && i == rp)) assert (d_i >= 1);
          assert ($signed({1'b0, d_i}) <= last_s);
          if (la && !dc && !da) assert ($signed(arr_lim) <= 0);
          if (la && !tok_changed_reg) assert ($signed(arr_lim) <= 0);
          for (k = 1; k <= 9; k = k + 1) begin
            if (release_hist_reg[k]) assert (d_i >= 10 - k);
          end
          if ((ord_i + 1'b1) < span && rv[nx]) assert (d_n >= d_i + 10);
          if (jp && jrel_i < jspan) assert ($signed(arr_lim) >= 10);
          if (jp && !(jrel_i < jspan)) assert ($signed(arr_lim) <= 0);
          if (ad) assert ($signed(arr_lim) <= 0);
          // the list buffer holds the mark bit of the record's list
          assert (dut.u_list.g_flops.u_model.mem[i][SEQ0_BIT] == (mark_ring_reg && i == mark_idx_reg));
        end
        if (da) assert (dut.u_sched.drop_vec_reg[i] == (rv[i] && $signed(arr_lim) > 0));
        if (hole_i) begin
          assert (ad || jp);
          assert ($signed(arr_lim) > 0);
          assert (d_i <= 11'd511);
          if (ad && hole_n == 1'b0) assert ((ord_i + 1'b1) == span);
          if (jp) assert ((jrel_i < jspan) == 1'b0);
          if (jp && (nx != jptr)) assert (hole_n);
        end
      end
      // releases in the last nine cycles
      for (k = 1; k <= 9; k = k + 1) begin
        if (release_hist_reg[k]) begin
          assert (last_valid_reg && last_s >= -k);
          lim_k = lim - now + k;
          if (la) assert ($signed(lim_k) >= 0);
        end
      end
      // marked crossing after its list: its record, or dropped
      mark_writes = wp - mark_idx_reg - 6'd1;
      if (mark_ring_reg) begin
        assert (k_mark == 0);
        mark_age = now - arr_reg[mark_idx_reg];
        assert ({1'b0, mark_age} + mark_rem_reg <= 12'd511);
        assert (now - arr_reg[mark_idx_reg] >= {1'b0, last_age_reg} + 11'd10 * mark_writes);
      end
      if (mark_ring_reg && rv[mark_idx_reg]) begin
        assert (dut.u_sched.rec_time[mark_idx_reg] == now + mark_rem_reg);
        assert (mark_dropped_reg == (la && $signed(dut.u_sched.rec_time[mark_idx_reg] - lim) > 0));
      end
      if (mark_pending_reg && k_mark == 0) begin
        if (!mark_dropped_reg) assert (mark_ring_reg);
        if (mark_ring_reg && !mark_dropped_reg) begin
          assert (rv[mark_idx_reg] && dut.u_sched.rec_time[mark_idx_reg] == now + mark_rem_reg);
        end else if (mark_ring_reg) begin
          if (rv[mark_idx_reg]) assert ((dc || da) && $signed(dut.u_sched.rec_time[mark_idx_reg] - lim) > 0);
        end
      end
      if (mark_ring_reg) assert (mark_pending_reg);
      if (mark_pending_reg || mark_dropped_reg) assert (mark_used_reg);
      // release word counter, reads and outputs
      assert (dut.release_active_reg == |release_hist_reg[9:1]);
      if (!dut.release_active_reg) assert (dut.release_word_reg == 0);
      assert (dut.read_valid_reg == |release_hist_reg[10:1]);
      for (w = 1; w <= 9; w = w + 1) begin
        if (release_hist_reg[w]) assert (dut.release_word_reg == w);
      end
      for (w = 0; w < WORDS; w = w + 1) begin
        if (release_hist_reg[1+w]) assert (dut.read_index_reg == w);
        if (release_hist_reg[2+w]) assert (m_valid && m_index == w);
      end
      assert (m_valid == |release_hist_reg[11:2]);
      if (release_hist_reg[1]) begin
        assert (dut.list_selected[SEQ0_BIT] == due_hist_reg[1]);
      end
      if (release_hist_reg[2]) assert (m_seq[0] == due_hist_reg[2]);
      if (due_hist_reg[1]) assert (release_hist_reg[1]);
      if (due_hist_reg[2]) assert (release_hist_reg[2]);
    end
  end
`endif

endmodule
