`include "bcp_defines.vh"

// rows of one released crossing as the pipeline must hold them
class rp_rows;
  bit [`BCP_SLICE_BITS-1:0] tower;
  bit [`BCP_ROW_BITS-1:0] result;
  bit [`BCP_JET_SLICE_BITS-1:0] jet;
  bit [`BCP_STRIP_SLICE_BITS-1:0] strip;
  bit [`BCP_SIDE_ROW_BITS-1:0] side;
endclass

// what the units upstream present for one released crossing
class rp_release;
  int crossing;
  int seq;
  int bunch;
  longint release_cycle;
  bit [63:0] aligned[10][12];
  bit [7:0] status[12];
  bit [11:0] zeroed;
  bit [`BCP_NUM_SLOTS-1:0] enable;
  bit [7:0] version;
  bit [63:0] result[10];
  bit [63:0] jet[10];
  bit [63:0] strip_aligned[10][10];
  bit [7:0] strip_status[10];
  bit [9:0] strip_enabled;
  bit [9:0] strip_zeroed;
  bit [`BCP_NUM_STRIP_GROUPS-1:0] group_enable;
  bit [7:0] strip_version;
  bit [63:0] side[10];
  longint side_cycle;
  rp_rows rows;
endclass

// a kept accept and the copies it still waits for
class rp_accept;
  int crossing;
  int event_number;
  int count[5];
  int offset[5];
  bit [4:0] seen[5];
  int entries;
  int words;
endclass

module tb;

  localparam int TOWER = 0;
  localparam int RESULT = 1;
  localparam int JET = 2;
  localparam int STRIP = 3;
  localparam int SIDE = 4;
  localparam int KINDS = 5;
  localparam int TOWER_STORE = 64;
  localparam int RESULT_WORD0 = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // inputs
  logic                               xing_valid = 1'b0;
  logic [           `BCP_BUNCH_W-1:0] xing_bunch = '0;
  logic [             `BCP_SEQ_W-1:0] xing_seq = '0;
  logic                               xing_accept = 1'b0;
  logic [           `BCP_EVENT_W-1:0] xing_event = '0;
  logic                               xing_commit = 1'b0;
  logic                               aligned_valid = 1'b0;
  logic [      `BCP_WORD_INDEX_W-1:0] aligned_index = '0;
  logic [      `BCP_LINKS_DATA_W-1:0] aligned_data = '0;
  logic [           `BCP_BUNCH_W-1:0] aligned_bunch = '0;
  logic [             `BCP_SEQ_W-1:0] aligned_seq = '0;
  logic [            `BCP_LSTS_W-1:0] aligned_status = '0;
  logic                               row_valid = 1'b0;
  logic [         `BCP_NUM_LINKS-1:0] row_zeroed = '0;
  logic [         `BCP_NUM_SLOTS-1:0] row_enable = '0;
  logic [     `BCP_MAP_VERSION_W-1:0] row_map_version = '0;
  logic [`BCP_STRIP_LINKS_DATA_W-1:0] aligned_strip_data = '0;
  logic [      `BCP_STRIP_LSTS_W-1:0] aligned_strip_status = '0;
  logic                               strip_row_valid = 1'b0;
  logic [   `BCP_NUM_STRIP_LINKS-1:0] strip_row_zeroed = '0;
  logic [  `BCP_NUM_STRIP_GROUPS-1:0] strip_row_enable = '0;
  logic [     `BCP_MAP_VERSION_W-1:0] strip_row_map_version = '0;
  logic [            `BCP_WORD_W-1:0] result_data = '0;
  logic                               result_valid = 1'b0;
  logic                               result_sof = 1'b0;
  logic [             `BCP_SEQ_W-1:0] result_seq = '0;
  logic [            `BCP_WORD_W-1:0] jet_data = '0;
  logic                               jet_valid = 1'b0;
  logic                               jet_sof = 1'b0;
  logic [            `BCP_WORD_W-1:0] side_data = '0;
  logic                               side_valid = 1'b0;
  logic                               side_sof = 1'b0;
  logic [             `BCP_SEQ_W-1:0] side_seq = '0;
  logic                               acc_resp_valid = 1'b0;
  logic [             `BCP_EVQ_W-1:0] acc_resp_slot = '0;
  logic                               acc_resp_keep = 1'b0;
  logic [        `BCP_REG_ADDR_W-1:0] reg_addr = '0;
  logic [        `BCP_REG_DATA_W-1:0] reg_wdata = '0;
  logic                               reg_write = 1'b0;
  logic                               reg_read = 1'b0;
  logic                               reg_sel = 1'b0;

  // outputs
  wire                                acc_valid;
  wire  [           `BCP_EVENT_W-1:0] acc_event;
  wire  [           `BCP_BUNCH_W-1:0] acc_bunch;
  wire  [       `BCP_SLICE_CNT_W-1:0] acc_ntower;
  wire  [       `BCP_SLICE_CNT_W-1:0] acc_nresult;
  wire  [       `BCP_SLICE_CNT_W-1:0] acc_njet;
  wire  [       `BCP_SLICE_CNT_W-1:0] acc_nstrip;
  wire  [       `BCP_SLICE_CNT_W-1:0] acc_nside;
  wire                                xcopy_valid;
  wire  [             `BCP_EVQ_W-1:0] xcopy_slot;
  wire  [       `BCP_SLICE_CNT_W-1:0] xcopy_index;
  wire                                xcopy_empty;
  wire  [     `BCP_SIDE_ROW_BITS-1:0] xcopy_data;
  wire  [       `BCP_SLICE_CNT_W-1:0] cfg_nside_active;
  wire  [       `BCP_SLICE_CNT_W-1:0] cfg_nside_shadow;
  wire                                cfg_side_too_many;
  wire                                scopy_valid;
  wire  [             `BCP_EVQ_W-1:0] scopy_slot;
  wire  [       `BCP_SLICE_CNT_W-1:0] scopy_index;
  wire                                scopy_empty;
  wire  [  `BCP_STRIP_SLICE_BITS-1:0] scopy_data;
  wire  [       `BCP_SLICE_CNT_W-1:0] cfg_nstrip_active;
  wire  [       `BCP_SLICE_CNT_W-1:0] cfg_nstrip_shadow;
  wire                                tcopy_valid;
  wire  [             `BCP_EVQ_W-1:0] tcopy_slot;
  wire  [       `BCP_SLICE_CNT_W-1:0] tcopy_index;
  wire                                tcopy_empty;
  wire  [        `BCP_SLICE_BITS-1:0] tcopy_data;
  wire                                rcopy_valid;
  wire  [             `BCP_EVQ_W-1:0] rcopy_slot;
  wire  [       `BCP_SLICE_CNT_W-1:0] rcopy_index;
  wire                                rcopy_empty;
  wire  [          `BCP_ROW_BITS-1:0] rcopy_data;
  wire                                jcopy_valid;
  wire  [             `BCP_EVQ_W-1:0] jcopy_slot;
  wire  [       `BCP_SLICE_CNT_W-1:0] jcopy_index;
  wire                                jcopy_empty;
  wire  [    `BCP_JET_SLICE_BITS-1:0] jcopy_data;
  wire  [       `BCP_SLICE_CNT_W-1:0] cfg_ntower_active;
  wire  [       `BCP_SLICE_CNT_W-1:0] cfg_nresult_active;
  wire  [       `BCP_SLICE_CNT_W-1:0] cfg_ntower_shadow;
  wire  [       `BCP_SLICE_CNT_W-1:0] cfg_nresult_shadow;
  wire  [       `BCP_SLICE_CNT_W-1:0] cfg_njet_active;
  wire  [       `BCP_SLICE_CNT_W-1:0] cfg_njet_shadow;
  wire  [        `BCP_REG_DATA_W-1:0] reg_rdata;
  wire                                reg_ack;
  wire                                reg_err;

  bcp_readout_pipe dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_xing_valid           (xing_valid),
      .s_xing_bunch           (xing_bunch),
      .s_xing_seq             (xing_seq),
      .s_xing_accept          (xing_accept),
      .s_xing_event           (xing_event),
      .s_xing_commit          (xing_commit),
      .s_aligned_valid        (aligned_valid),
      .s_aligned_index        (aligned_index),
      .s_aligned_data         (aligned_data),
      .s_aligned_bunch        (aligned_bunch),
      .s_aligned_seq          (aligned_seq),
      .s_aligned_status       (aligned_status),
      .s_aligned_strip_data   (aligned_strip_data),
      .s_aligned_strip_status (aligned_strip_status),
      .s_row_valid            (row_valid),
      .s_row_zeroed           (row_zeroed),
      .s_row_enable           (row_enable),
      .s_row_map_version      (row_map_version),
      .s_strip_row_valid      (strip_row_valid),
      .s_strip_row_zeroed     (strip_row_zeroed),
      .s_strip_row_enable     (strip_row_enable),
      .s_strip_row_map_version(strip_row_map_version),
      .s_result_data          (result_data),
      .s_result_valid         (result_valid),
      .s_result_sof           (result_sof),
      .s_result_seq           (result_seq),
      .s_jet_data             (jet_data),
      .s_jet_valid            (jet_valid),
      .s_jet_sof              (jet_sof),
      .s_side_data            (side_data),
      .s_side_valid           (side_valid),
      .s_side_sof             (side_sof),
      .s_side_seq             (side_seq),
      .m_acc_valid            (acc_valid),
      .m_acc_event            (acc_event),
      .m_acc_bunch            (acc_bunch),
      .m_acc_ntower           (acc_ntower),
      .m_acc_nstrip           (acc_nstrip),
      .m_acc_nresult          (acc_nresult),
      .m_acc_njet             (acc_njet),
      .m_acc_nside            (acc_nside),
      .s_acc_resp_valid       (acc_resp_valid),
      .s_acc_resp_slot        (acc_resp_slot),
      .s_acc_resp_keep        (acc_resp_keep),
      .m_tcopy_valid          (tcopy_valid),
      .m_tcopy_slot           (tcopy_slot),
      .m_tcopy_index          (tcopy_index),
      .m_tcopy_empty          (tcopy_empty),
      .m_tcopy_data           (tcopy_data),
      .m_scopy_valid          (scopy_valid),
      .m_scopy_slot           (scopy_slot),
      .m_scopy_index          (scopy_index),
      .m_scopy_empty          (scopy_empty),
      .m_scopy_data           (scopy_data),
      .m_rcopy_valid          (rcopy_valid),
      .m_rcopy_slot           (rcopy_slot),
      .m_rcopy_index          (rcopy_index),
      .m_rcopy_empty          (rcopy_empty),
      .m_rcopy_data           (rcopy_data),
      .m_jcopy_valid          (jcopy_valid),
      .m_jcopy_slot           (jcopy_slot),
      .m_jcopy_index          (jcopy_index),
      .m_jcopy_empty          (jcopy_empty),
      .m_jcopy_data           (jcopy_data),
      .m_xcopy_valid          (xcopy_valid),
      .m_xcopy_slot           (xcopy_slot),
      .m_xcopy_index          (xcopy_index),
      .m_xcopy_empty          (xcopy_empty),
      .m_xcopy_data           (xcopy_data),
      .m_cfg_ntower_active    (cfg_ntower_active),
      .m_cfg_nresult_active   (cfg_nresult_active),
      .m_cfg_ntower_shadow    (cfg_ntower_shadow),
      .m_cfg_nresult_shadow   (cfg_nresult_shadow),
      .m_cfg_njet_active      (cfg_njet_active),
      .m_cfg_njet_shadow      (cfg_njet_shadow),
      .m_cfg_nstrip_active    (cfg_nstrip_active),
      .m_cfg_nstrip_shadow    (cfg_nstrip_shadow),
      .m_cfg_nside_active     (cfg_nside_active),
      .m_cfg_nside_shadow     (cfg_nside_shadow),
      .m_cfg_side_too_many    (cfg_side_too_many),
      .s_reg_addr             (reg_addr),
      .s_reg_wdata            (reg_wdata),
      .s_reg_write            (reg_write),
      .s_reg_read             (reg_read),
      .s_reg_sel              (reg_sel),
      .m_reg_rdata            (reg_rdata),
      .m_reg_ack              (reg_ack),
      .m_reg_err              (reg_err)
  );

  // run settings
  string                              test_name;
  int                                 seed;
  int                                 crossings_to_run;
  int                                 accept_percent;
  int                                 keep_percent;
  int                                 latency;
  int                                 latency_change_percent;
  int                                 commit_every;
  int                                 reset_at;
  int                                 shadow                 [KINDS];
  int                                 offset_shadow          [KINDS];
  bit                                 strip_commits;
  bit                                 accept_on_commit;
  bit                                 tower_store;
  bit                                 strip_wrap_wanted;
  int                                 disable_percent;
  int                                 resync_percent;
  int                                 resync_every;
  int                                 resync_burst;
  int                                 resync_left;

  // settings in force, as the pipeline holds them
  int                                 active                 [KINDS];
  int                                 active_offset          [KINDS];
  bit                                 commit_seen;

  // state
  longint                             cycle;
  longint                             epoch_cycle;
  longint                             next_start;
  longint                             record_cycle;
  int                                 crossing;
  int                                 epoch_start;
  int                                 seq_base;
  int                                 event_counter;
  longint                             last_release;
  int                                 first_released;
  bit                                 resetting;
  int                                 errors;
  rp_release                          releases               [    $];
  rp_rows                             rows                   [int];
  rp_accept                           waiting                [int];
  rp_accept                           slots                  [int];
  int                                 next_slot;
  bit                                 skipped                [int];

  // figures that show the run reached its cases
  int                                 accepts;
  int                                 kept;
  int                                 copies                 [KINDS];
  int                                 empty_copies           [KINDS];
  int                                 strip_wraps;
  int                                 expected_copies        [KINDS];
  int                                 strip_commit_accepts;
  longint                             strip_changed_cycle;
  int                                 store_refusals;
  int                                 both_in_cycle;
  int                                 tower_free;
  rp_accept                           port_queue             [    $];
  longint                             port_free_cycle;
  longint                             free_cycle             [    $];
  int                                 free_entries           [    $];
  int                                 skipped_crossings;
  int                                 commits;
  int                                 deferred_accepts;
  int                                 walk_past_result;
  int                                 resyncs;
  int                                 resync_accepts;
  int                                 cancelled_releases;

  // side frames come from a generator of their own, so a run without side
  // slices draws the same stimulus as before the side rows existed
  bit        [                  63:0] side_state;
  bit                                 side_on;
  int                                 side_delay;
  int                                 side_delay_percent;
  bit                                 side_extremes;
  rp_release                          side_queue             [    $];
  bit        [`BCP_SIDE_ROW_BITS-1:0] side_rows              [int];
  int                                 last_side_row;
  int                                 side_drops;
  int                                 side_deferred;
  int                                 side_wraps;
  int                                 side_lag_max;
  int                                 last_row_crossing;
  bit                                 stray_on;
  int                                 stray_before;
  int                                 stray_run;
  int                                 stray_run_max;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // pipeline row of a crossing
  function automatic int row_of(int crossing_number);
    return ((seq_base + crossing_number - epoch_start) % 256 + 256) % 256;
  endfunction

  function automatic bit [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit [63:0] side_random();
    side_state ^= side_state << 13;
    side_state ^= side_state >> 7;
    side_state ^= side_state << 17;
    return side_state;
  endfunction

  // a released crossing with random contents; bits the rows do not name are random as well
  function automatic rp_release make_release(int crossing_number, longint release_cycle);
    rp_release rel = new();
    rel.crossing = crossing_number;
    rel.seq = (seq_base + crossing_number - epoch_start) % 1024;
    rel.bunch = (crossing_number - epoch_start) % 3564;
    rel.release_cycle = release_cycle;
    rel.zeroed = 12'($urandom());
    rel.version = 8'($urandom());
    for (int slot = 0; slot < `BCP_NUM_SLOTS; slot++) rel.enable[slot] = $urandom_range(0, 1);
    for (int word = 0; word < 10; word++) begin
      for (int link = 0; link < 12; link++) rel.aligned[word][link] = random_word();
      rel.result[word] = random_word();
      rel.jet[word] = random_word();
    end
    for (int link = 0; link < 12; link++) rel.status[link] = 8'($urandom());

    // strip links: a disabled one releases zero words and status 0, and is never zeroed
    rel.strip_version = 8'($urandom());
    for (int link = 0; link < 10; link++) begin
      rel.strip_enabled[link] = $urandom_range(0, 99) >= disable_percent;
      rel.strip_zeroed[link]  = rel.strip_enabled[link] && $urandom_range(0, 1);
      rel.strip_status[link]  = rel.strip_enabled[link] ? {1'b0, 7'($urandom())} : 8'd0;
      for (int word = 0; word < 10; word++)
      rel.strip_aligned[word][link] = rel.strip_enabled[link] ? random_word() : 64'd0;
      for (int group = 0; group < 16; group++)
      rel.group_enable[16*link+group] = rel.strip_enabled[link] && $urandom_range(0, 1);
    end

    // expected rows, from the pipeline row formats of the interface specification
    rel.rows = new();
    for (int link = 0; link < 12; link++) begin
      bit [639:0] row = '0;
      row[15:0]  = rel.aligned[0][link][15:0];
      row[63:16] = rel.enable[48*link+:48];
      for (int word = 1; word <= 8; word++) row[64*word+:60] = rel.aligned[word][link][59:0];
      row[64*9+:32] = rel.aligned[9][link][31:0];
      row[64*9+32+:8] = {rel.zeroed[link], rel.status[link][6:0]};
      row[64*9+40+:12] = rel.bunch[11:0];
      row[64*9+52+:8] = rel.version;
      rel.rows.tower[640*link+:640] = row;
    end
    for (int link = 0; link < 10; link++) begin
      bit [639:0] row = '0;
      row[15:0]  = rel.strip_aligned[0][link][15:0];
      row[31:16] = rel.group_enable[16*link+:16];
      for (int word = 1; word <= 8; word++) row[64*word+:64] = rel.strip_aligned[word][link];
      row[64*9+:32] = rel.strip_aligned[9][link][31:0];
      row[64*9+32+:8] = {rel.strip_zeroed[link], rel.strip_status[link][6:0]};
      row[64*9+40+:12] = rel.bunch[11:0];
      row[64*9+52+:8] = rel.strip_version;
      rel.rows.strip[640*link+:640] = row;
    end
    for (int word = 0; word < 10; word++) rel.rows.result[64*word+:64] = rel.result[word];
    for (int word = 0; word < 6; word++) rel.rows.jet[64*word+:64] = rel.jet[word];
    for (int word = 0; word < 10; word++) rel.side[word] = side_random();
    for (int word = 0; word < 9; word++) rel.rows.side[64*word+:64] = rel.side[word];
    return rel;
  endfunction

  // register bus, one request at a time
  task automatic reg_access(input bit write, input bit [17:0] byte_addr, input bit [31:0] data,
                            output bit [31:0] rdata, output bit err);
    @(posedge clk);
    reg_addr  <= byte_addr[17:2];
    reg_wdata <= data;
    reg_write <= write;
    reg_read  <= !write;
    reg_sel   <= 1'b1;
    @(posedge clk);
    reg_write <= 1'b0;
    reg_read  <= 1'b0;
    for (int wait_cycles = 0; wait_cycles < 8; wait_cycles++) begin
      @(posedge clk);
      if (reg_ack) begin
        rdata = reg_rdata;
        err   = reg_err;
        reg_sel <= 1'b0;
        return;
      end
    end
    fail($sformatf("no register answer at 0x%05h", byte_addr));
    rdata = 0;
    err   = 1;
  endtask

  task automatic reg_write_check(input bit [17:0] byte_addr, input bit [31:0] data,
                                 input bit expect_err);
    bit [31:0] rdata;
    bit        err;
    reg_access(1, byte_addr, data, rdata, err);
    if (err !== expect_err)
      fail($sformatf(
           "write 0x%08h to 0x%05h: expected err %0d, seen %0d", data, byte_addr, expect_err, err));
  endtask

  task automatic reg_read_check(input bit [17:0] byte_addr, input bit [31:0] expected);
    bit [31:0] rdata;
    bit        err;
    reg_access(0, byte_addr, 0, rdata, err);
    if (err || rdata !== expected)
      fail($sformatf(
           "read 0x%05h: expected 0x%08h, seen 0x%08h err %0d", byte_addr, expected, rdata, err));
  endtask

  function automatic bit [31:0] pipe_status();
    return {
      1'b0,
      3'(active[STRIP]),
      1'b0,
      3'(active[JET]),
      1'b0,
      3'(active[RESULT]),
      1'b0,
      3'(active[TOWER]),
      8'(active_offset[RESULT]),
      8'(active_offset[TOWER])
    };
  endfunction

  task automatic write_shadows();
    reg_write_check(`BCP_ADDR_RO_TOWER_OFFSET, offset_shadow[TOWER], 0);
    reg_write_check(`BCP_ADDR_RO_RESULT_OFFSET, offset_shadow[RESULT], 0);
    reg_write_check(`BCP_ADDR_RO_TOWER_SLICES, shadow[TOWER], 0);
    reg_write_check(`BCP_ADDR_RO_RESULT_SLICES, shadow[RESULT], 0);
    reg_write_check(`BCP_ADDR_RO_JET_SLICES, shadow[JET], 0);
    reg_read_check(`BCP_ADDR_RO_JET_SLICES, shadow[JET]);
    write_strip_shadows();
    reg_write_check(`BCP_ADDR_RO_SIDE_SLICES, shadow[SIDE], 0);
    reg_read_check(`BCP_ADDR_RO_SIDE_SLICES, shadow[SIDE]);
    if (cfg_nside_shadow !== shadow[SIDE]) fail("m_cfg_nside_shadow does not follow SIDE_SLICES");
    if (cfg_side_too_many !== (shadow[SIDE] > shadow[RESULT]))
      fail("m_cfg_side_too_many does not compare SIDE_SLICES with RESULT_SLICES");
  endtask

  task automatic write_strip_shadows();
    reg_write_check(`BCP_ADDR_RO_FINE_SLICES, shadow[STRIP], 0);
    reg_read_check(`BCP_ADDR_RO_FINE_SLICES, shadow[STRIP]);
    if (cfg_nstrip_shadow !== shadow[STRIP])
      fail("m_cfg_nstrip_shadow does not follow FINE_SLICES");
  endtask

  // one copy port: the slot must wait for this slice, and the slice must hold its crossing
  function automatic void check_copy(int kind, bit [5:0] slot, bit [2:0] index, bit empty,
                                     bit [`BCP_SLICE_BITS-1:0] data);
    string names[KINDS] = '{"tower", "result", "jet", "strip", "side"};
    rp_accept acc;
    int slice;
    bit expect_empty;
    bit [`BCP_SLICE_BITS-1:0] expected;
    string name = names[kind];
    if (!slots.exists(slot)) begin
      fail($sformatf("%s copy for slot %0d, which waits for nothing", name, slot));
      return;
    end
    acc = slots[slot];
    if (index >= acc.count[kind] || acc.seen[kind][index]) begin
      fail($sformatf(
           "%s copy %0d of slot %0d: %0d wanted, seen mask %b",
           name,
           index,
           slot,
           acc.count[kind],
           acc.seen[kind]
           ));
      return;
    end
    acc.seen[kind][index] = 1'b1;
    copies[kind]++;
    slice = acc.crossing - acc.offset[kind] + index;
    if (kind == SIDE) begin
      expect_empty = slice < first_released || !side_rows.exists(slice);
      if (slice >= first_released && slice > last_side_row)
        fail($sformatf(
             "side copy %0d of event %0d (crossing %0d) before a side row of that crossing or later",
             index,
             acc.event_number,
             slice
             ));
    end else begin
      expect_empty = slice < first_released || !rows.exists(slice);
    end
    if (expect_empty) empty_copies[kind]++;
    if (empty !== expect_empty) begin
      fail($sformatf(
           "%s copy %0d of event %0d (crossing %0d): empty %b, expected %b",
           name,
           index,
           acc.event_number,
           slice,
           empty,
           expect_empty
           ));
      return;
    end
    if (expect_empty) return;
    case (kind)
      TOWER:   expected = rows[slice].tower;
      RESULT:  expected = rows[slice].result;
      JET:     expected = rows[slice].jet;
      SIDE:    expected = `BCP_SLICE_BITS'(side_rows[slice]);
      default: expected = rows[slice].strip;
    endcase
    if (data !== expected)
      fail($sformatf(
           "%s copy %0d of event %0d (crossing %0d): data differs",
           name,
           index,
           acc.event_number,
           slice
           ));
  endfunction

  function automatic int acc_missing(rp_accept acc, int kind);
    return acc.count[kind] - $countones(acc.seen[kind]);
  endfunction

  function automatic bit accept_done(rp_accept acc);
    for (int kind = 0; kind < KINDS; kind++)
    if (acc.seen[kind] != (5'(1) << acc.count[kind]) - 5'(1)) return 0;
    return 1;
  endfunction

  // crossings ended by timing resyncs whose strobes come in phase 7 to 9, in runs
  function automatic int crossing_length();
    int position = crossing - epoch_start;
    bit start = resync_percent > 0 && resync_left == 0 && position >= 2;
    if (resync_every > 0 && position % resync_every >= resync_every - resync_burst) return 7;
    if (start && $urandom_range(0, 99) < resync_percent) resync_left = $urandom_range(4, 8);
    if (resync_left > 0) begin
      resync_left--;
      return $urandom_range(0, 4) == 0 ? $urandom_range(8, 9) : 7;
    end
    return 10;
  endfunction

  // the resync strobe cancels every release that has not started by then
  function automatic void cancel_releases(longint strobe_cycle);
    while (releases.size() > 0 && releases[$].release_cycle >= strobe_cycle) begin
      rp_release rel = releases.pop_back();
      foreach (side_queue[i]) begin
        if (side_queue[i] == rel) begin
          side_queue.delete(i);
          break;
        end
      end
      skipped[rel.crossing] = 1'b1;
      skipped_crossings++;
      cancelled_releases++;
    end
    last_release = releases.size() > 0 ? releases[$].release_cycle : -1000;
  endfunction

  function automatic void start_crossing();
    longint    p0 = cycle;
    rp_release rel;
    bit        accept;
    int        length;
    length = crossing_length();
    next_start = p0 + length;
    record_cycle = p0 + 6;
    accept = ($urandom_range(0, 99) < accept_percent) && (crossing - epoch_start >= 1) &&
        (crossing - epoch_start < crossings_to_run - 40);
    if (accept_on_commit && (crossing - epoch_start) % commit_every == 0 &&
        crossing - epoch_start >= 1 && crossing - epoch_start < crossings_to_run - 40)
      accept = 1;
    if (length < 10 && crossing - epoch_start < crossings_to_run - 40) accept = 1;
    if (accept && length < 10) resync_accepts++;
    xing_accept <= accept;
    xing_bunch  <= 12'((crossing - epoch_start) % 3564);
    xing_seq    <= 10'((seq_base + crossing - epoch_start) % 1024);
    xing_event  <= 24'(event_counter);
    if (accept) begin
      rp_accept acc = new();
      acc.crossing = crossing;
      acc.event_number = event_counter;
      waiting[p0+8] = acc;
      event_counter++;
    end

    // release, unless closer than ten cycles to the previous one
    if (latency_change_percent > 0 && $urandom_range(0, 99) < latency_change_percent)
      latency = $urandom_range(8, 255);
    if (p0 + latency >= last_release + 10) begin
      rel = make_release(crossing, p0 + latency);
      releases.push_back(rel);
      schedule_side(rel);
      last_release = p0 + latency;
      if (first_released < 0) first_released = crossing;
    end else begin
      skipped[crossing] = 1'b1;
      skipped_crossings++;
    end
    if (length < 10) begin
      resyncs++;
      cancel_releases(next_start);
    end
  endfunction

  // Side word 0 leaves 55 + SIDE_DELAY cycles after the release. A side frame
  // that would start less than ten cycles before the new one is dropped, the
  // rule of a SIDE_DELAY change, and with an unchanged delay nothing is.
  function automatic void schedule_side(rp_release rel);
    if (side_delay_percent > 0 && side_random() % 100 < side_delay_percent)
      side_delay = side_extremes ? (side_delay == 0 ? 511 : 0) : int'(side_random() % 512);
    rel.side_cycle = rel.release_cycle + 55 + side_delay;
    while (side_queue.size() > 0 && side_queue[$].side_cycle > rel.side_cycle - 10) begin
      void'(side_queue.pop_back());
      side_drops++;
    end
    side_queue.push_back(rel);
  endfunction

  // drive what the release schedule has for the next cycle
  function automatic void drive_releases(longint next_cycle);
    bit any_aligned = 0;
    bit any_row = 0;
    bit any_frame = 0;
    bit any_side = 0;
    foreach (side_queue[i]) begin
      rp_release rel = side_queue[i];
      longint    offset = next_cycle - rel.side_cycle;
      if (offset >= 0 && offset <= 9) begin
        any_side = 1;
        side_valid <= 1'b1;
        side_sof   <= offset == 0;
        side_data  <= rel.side[offset];
        side_seq   <= rel.seq[9:0];
      end
      if (offset == 9) begin
        side_rows[rel.crossing] = rel.rows.side;
        last_side_row = rel.crossing;
        if (last_row_crossing - rel.crossing > side_lag_max)
          side_lag_max = last_row_crossing - rel.crossing;
      end
    end
    // Stray words outside a frame break the side port rules on purpose. The
    // model takes no row from them, so any row they write fails the run.
    if (any_side) begin
      stray_run = 0;
    end else if (stray_on && side_random() % 2 == 0) begin
      side_valid <= 1'b1;
      side_sof   <= 1'b0;
      side_data  <= side_random();
      side_seq   <= 10'(side_random());
      if (last_side_row < 0) begin
        stray_before++;
      end else begin
        stray_run++;
        if (stray_run > stray_run_max) stray_run_max = stray_run;
      end
    end else begin
      side_valid <= 1'b0;
      side_sof   <= 1'b0;
      side_data  <= '0;
    end
    while (side_queue.size() > 0 && next_cycle >= side_queue[0].side_cycle + 9)
    void'(side_queue.pop_front());
    foreach (releases[i]) begin
      rp_release rel = releases[i];
      longint    offset = next_cycle - rel.release_cycle;
      if (offset >= 2 && offset <= 11) begin
        int word = offset - 2;
        any_aligned = 1;
        aligned_valid <= 1'b1;
        aligned_index <= word[3:0];
        for (int link = 0; link < 12; link++) aligned_data[64*link+:64] <= rel.aligned[word][link];
        aligned_bunch <= rel.bunch[11:0];
        aligned_seq   <= rel.seq[9:0];
        for (int link = 0; link < 12; link++)
        aligned_status[8*link+:8] <= (word == 9) ? {1'b0, rel.status[link][6:0]} : 8'($urandom());
        for (int link = 0; link < 10; link++) begin
          aligned_strip_data[64*link+:64] <= rel.strip_aligned[word][link];
          if (word == 9 || !rel.strip_enabled[link])
            aligned_strip_status[8*link+:8] <= rel.strip_status[link];
          else aligned_strip_status[8*link+:8] <= 8'($urandom());
        end
      end
      if (offset == 12) begin
        any_row = 1;
        row_valid             <= 1'b1;
        row_zeroed            <= rel.zeroed;
        row_enable            <= rel.enable;
        row_map_version       <= rel.version;
        strip_row_valid       <= 1'b1;
        strip_row_zeroed      <= rel.strip_zeroed;
        strip_row_enable      <= rel.group_enable;
        strip_row_map_version <= rel.strip_version;
        rows[rel.crossing] = rel.rows;
        last_row_crossing  = rel.crossing;
      end
      if (offset >= RESULT_WORD0 && offset <= RESULT_WORD0 + 9) begin
        any_frame = 1;
        result_valid <= 1'b1;
        result_sof   <= offset == RESULT_WORD0;
        result_data  <= rel.result[offset-RESULT_WORD0];
        result_seq   <= rel.seq[9:0];
        jet_valid    <= 1'b1;
        jet_sof      <= offset == RESULT_WORD0;
        jet_data     <= rel.jet[offset-RESULT_WORD0];
      end
    end
    if (!any_aligned) aligned_valid <= 1'b0;
    if (!any_aligned) begin
      aligned_strip_data   <= {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      aligned_strip_status <= {$urandom(), $urandom(), $urandom()};
    end
    if (!any_row) begin
      row_valid <= 1'b0;
      strip_row_valid <= 1'b0;
      strip_row_zeroed <= 10'($urandom());
      strip_row_enable <= {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    end
    if (!any_frame) begin
      result_valid <= 1'b0;
      result_sof   <= 1'b0;
      jet_valid    <= 1'b0;
      jet_sof      <= 1'b0;
      jet_data     <= random_word();
    end
    while (releases.size() > 0 && next_cycle > releases[0].release_cycle + RESULT_WORD0 + 9)
    void'(releases.pop_front());
  endfunction

  // observe cycle `cycle`, then drive cycle + 1
  always @(posedge clk) begin
    if (rst_n && !resetting) begin
      // accept offered two cycles after its record, with the settings active then
      if (acc_valid !== waiting.exists(cycle)) fail("accept not in P0 + 8");
      acc_resp_valid <= 1'b0;
      if (waiting.exists(cycle)) begin
        rp_accept acc;
        bit       keep;
        acc = waiting[cycle];
        for (int kind = 0; kind < KINDS; kind++) begin
          acc.count[kind] = active[kind];
          acc.offset[kind] = kind == JET || kind == SIDE ? active_offset[RESULT] :
              kind == STRIP ? active_offset[TOWER] : active_offset[kind];
        end
        acc.entries = acc.count[TOWER] + acc.count[STRIP];
        acc.words   = 2 + 5 * acc.entries + 10 * acc.count[RESULT] + 6 * acc.count[JET];
        if (acc_event !== acc.event_number[23:0] || acc_bunch !== 12'((acc.crossing - epoch_start) % 3564)
            || acc_ntower !== acc.count[TOWER] || acc_nresult !== acc.count[RESULT]
            || acc_njet !== acc.count[JET] || acc_nstrip !== acc.count[STRIP]
            || acc_nside !== acc.count[SIDE])
          fail($sformatf(
               "accept of event %0d: seen event %0d bunch %0d slices %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
               acc.event_number,
               acc_event,
               acc_bunch,
               acc_ntower,
               acc_nresult,
               acc_njet,
               acc_nstrip,
               acc.count[TOWER],
               acc.count[RESULT],
               acc.count[JET],
               acc.count[STRIP]
               ));
        accepts++;
        if (strip_changed_cycle == cycle - 1) strip_commit_accepts++;
        keep = ($urandom_range(0, 99) < keep_percent) && !slots.exists(next_slot);

        // the derandomizer keeps an accept only with Nt + Nf free tower entries
        while (free_cycle.size() > 0 && free_cycle[0] <= cycle - 1) begin
          tower_free += free_entries.pop_front();
          void'(free_cycle.pop_front());
        end
        if (keep && tower_store && tower_free < acc.entries) begin
          keep = 0;
          store_refusals++;
        end
        acc_resp_valid <= 1'b1;
        acc_resp_slot  <= 6'(next_slot);
        acc_resp_keep  <= keep;
        if (keep) begin
          slots[next_slot] = acc;
          kept++;
          foreach (acc.count[kind]) expected_copies[kind] += acc.count[kind];
          if (tower_store) begin
            tower_free -= acc.entries;
            port_queue.push_back(acc);
          end
          if (acc.count[STRIP] > 0 && row_of(
                  acc.crossing - acc.offset[STRIP]
              ) + acc.count[STRIP] - 1 > 255)
            strip_wraps++;
          if (acc.count[JET] > acc.count[RESULT]) walk_past_result++;
          if (!rows.exists(acc.crossing - acc.offset[RESULT] + acc.count[RESULT] - 1))
            deferred_accepts++;
          if (acc.count[SIDE] > 0) begin
            int last;
            last = acc.crossing - acc.offset[SIDE] + acc.count[SIDE] - 1;
            if (last >= first_released && last > last_side_row) side_deferred++;
            if (row_of(acc.crossing - acc.offset[SIDE]) + acc.count[SIDE] - 1 > 255) side_wraps++;
          end
        end
        next_slot = (next_slot + 1) % 64;
        waiting.delete(cycle);
      end

      if (tcopy_valid) check_copy(TOWER, tcopy_slot, tcopy_index, tcopy_empty, tcopy_data);
      if (rcopy_valid) check_copy(RESULT, rcopy_slot, rcopy_index, rcopy_empty, rcopy_data);
      if (jcopy_valid) check_copy(JET, jcopy_slot, jcopy_index, jcopy_empty, jcopy_data);
      if (scopy_valid) check_copy(STRIP, scopy_slot, scopy_index, scopy_empty, scopy_data);
      if (xcopy_valid)
        check_copy(SIDE, xcopy_slot, xcopy_index, xcopy_empty, `BCP_SLICE_BITS'(xcopy_data));
      if (tcopy_valid && scopy_valid) begin
        both_in_cycle++;
        fail("tower and strip copy in one cycle");
      end

      // events leave the port in order, at one word a cycle, once their slices are in
      if (port_queue.size() > 0 && cycle >= port_free_cycle && accept_done(port_queue[0])) begin
        port_free_cycle = cycle + port_queue[0].words;
        free_cycle.push_back(port_free_cycle - 1);
        free_entries.push_back(port_queue[0].entries);
        void'(port_queue.pop_front());
      end
      begin
        int done[$];
        done.delete();
        foreach (slots[slot]) if (accept_done(slots[slot])) done.push_back(slot);
        foreach (done[i]) slots.delete(done[i]);
      end

      // the commit of the previous record is in force, and the outputs follow it
      if (commit_seen) begin
        if (active[STRIP] != shadow[STRIP]) strip_changed_cycle = cycle;
        active = shadow;
        active_offset = offset_shadow;
        commits++;
      end
      commit_seen = xing_valid && xing_commit;
      if (cfg_ntower_active !== active[TOWER] || cfg_nresult_active !== active[RESULT] ||
          cfg_njet_active !== active[JET] || cfg_nstrip_active !== active[STRIP] ||
          cfg_nside_active !== active[SIDE])
        fail("active slice counts differ from the last commit");
    end else begin
      acc_resp_valid <= 1'b0;
    end

    cycle++;
    if (rst_n && !resetting) begin
      if (cycle == next_start && crossing - epoch_start < crossings_to_run) begin
        start_crossing();
      end
      if (cycle == record_cycle) begin
        xing_valid  <= 1'b1;
        xing_commit <= commit_every > 0 && (crossing - epoch_start) % commit_every == 0;
        crossing++;
      end else begin
        xing_valid  <= 1'b0;
        xing_commit <= 1'b0;
      end
      drive_releases(cycle);
    end else begin
      xing_valid    <= 1'b0;
      xing_commit   <= 1'b0;
      aligned_valid <= 1'b0;
      row_valid     <= 1'b0;
      result_valid  <= 1'b0;
      result_sof    <= 1'b0;
      jet_valid     <= 1'b0;
      jet_sof       <= 1'b0;
      side_valid    <= 1'b0;
      side_sof      <= 1'b0;
    end
  end

  function automatic void begin_epoch(longint start_cycle);
    epoch_cycle = start_cycle;
    next_start = start_cycle;
    record_cycle = -1;
    epoch_start = crossing;
    seq_base = $urandom_range(0, 1023);
    event_counter = 0;
    last_release = -1000;
    first_released = -1;
    commit_seen = 0;
    active = '{1, 1, 0, 0, 0};
    active_offset = '{0, 0, 0, 0, 0};
    last_side_row = -1;
    stray_run = 0;
    tower_free = TOWER_STORE;
    port_queue.delete();
    free_cycle.delete();
    free_entries.delete();
    port_free_cycle = 0;
    strip_changed_cycle = -1;
    next_slot = $urandom_range(0, 63);
    resetting = 0;
  endfunction

  // new shadow settings between commits
  function automatic void pick_settings();
    shadow[TOWER] = $urandom_range(1, 5);
    shadow[RESULT] = $urandom_range(1, 5);
    shadow[JET] = $urandom_range(0, 5);
    shadow[STRIP] = $urandom_range(0, 5);
    offset_shadow[TOWER] = $urandom_range(0, 255);
    offset_shadow[RESULT] = $urandom_range(0, 255);
    shadow[SIDE] = side_on ? int'(side_random() % (shadow[RESULT] + 1)) : 0;
  endfunction

  task automatic shadow_writer();
    forever begin
      @(posedge clk);
      if (!resetting && crossing - epoch_start < crossings_to_run &&
          (crossing - epoch_start) % commit_every == commit_every / 2) begin
        if (strip_commits) begin
          shadow[TOWER] = $urandom_range(1, 5);
          shadow[STRIP] = $urandom_range(0, 5);
          reg_write_check(`BCP_ADDR_RO_TOWER_SLICES, shadow[TOWER], 0);
          write_strip_shadows();
        end else begin
          pick_settings();
          write_shadows();
        end
        repeat (20) @(posedge clk);
      end
    end
  endtask

  localparam bit [31:0] refused_fine[7] = '{6, 7, 8, 32'h9, 32'h13, 32'h100, 32'h80000002};

  task automatic register_checks();
    reg_read_check(`BCP_ADDR_RO_PIPE_STATUS, 32'h00110000);
    reg_read_check(`BCP_ADDR_RO_JET_SLICES, 0);
    reg_write_check(`BCP_ADDR_RO_JET_SLICES, 6, 1);
    reg_write_check(`BCP_ADDR_RO_JET_SLICES, 32'h103, 1);
    reg_write_check(`BCP_ADDR_RO_JET_SLICES, 32'h80000000, 1);
    reg_read_check(`BCP_ADDR_RO_JET_SLICES, 0);
    for (int count = 0; count <= 5; count++) begin
      reg_write_check(`BCP_ADDR_RO_JET_SLICES, count, 0);
      reg_read_check(`BCP_ADDR_RO_JET_SLICES, count);
      if (cfg_njet_shadow !== count) fail("m_cfg_njet_shadow does not follow JET_SLICES");
    end
    reg_write_check(`BCP_ADDR_RO_TOWER_SLICES, 0, 1);
    reg_write_check(`BCP_ADDR_RO_RESULT_SLICES, 6, 1);
    reg_write_check(`BCP_ADDR_RO_PIPE_STATUS, 0, 1);

    // FINE_SLICES
    reg_read_check(`BCP_ADDR_RO_FINE_SLICES, 0);
    if (cfg_nstrip_shadow !== 0 || cfg_nstrip_active !== 0)
      fail("strip slice counts not 0 after reset");
    for (int count = 0; count <= 5; count++) begin
      reg_write_check(`BCP_ADDR_RO_FINE_SLICES, count, 0);
      reg_read_check(`BCP_ADDR_RO_FINE_SLICES, count);
      if (cfg_nstrip_shadow !== count) fail("m_cfg_nstrip_shadow does not follow FINE_SLICES");
    end
    foreach (refused_fine[i]) begin
      reg_write_check(`BCP_ADDR_RO_FINE_SLICES, refused_fine[i], 1);
      reg_read_check(`BCP_ADDR_RO_FINE_SLICES, 5);
    end
    if (cfg_nstrip_active !== 0) fail("FINE_SLICES write changed the active count before a commit");
    reg_write_check(`BCP_ADDR_RO_FINE_SLICES, 0, 0);
    reg_read_check(`BCP_ADDR_RO_PIPE_STATUS, 32'h00110000);

    // SIDE_SLICES, checked against the reset RESULT_SLICES of 1
    reg_read_check(`BCP_ADDR_RO_SIDE_SLICES, 0);
    reg_read_check(`BCP_ADDR_RO_SIDE_PIPE_STATUS, 0);
    if (cfg_nside_shadow !== 0 || cfg_nside_active !== 0 || cfg_side_too_many !== 0)
      fail("side slice counts not 0 after reset");
    for (int count = 0; count <= 5; count++) begin
      reg_write_check(`BCP_ADDR_RO_SIDE_SLICES, count, 0);
      reg_read_check(`BCP_ADDR_RO_SIDE_SLICES, count);
      if (cfg_nside_shadow !== count) fail("m_cfg_nside_shadow does not follow SIDE_SLICES");
      if (cfg_side_too_many !== (count > 1))
        fail("m_cfg_side_too_many wrong against RESULT_SLICES 1");
    end
    foreach (refused_fine[i]) begin
      reg_write_check(`BCP_ADDR_RO_SIDE_SLICES, refused_fine[i], 1);
      reg_read_check(`BCP_ADDR_RO_SIDE_SLICES, 5);
    end
    reg_write_check(`BCP_ADDR_RO_RESULT_SLICES, 5, 0);
    if (cfg_side_too_many !== 0)
      fail("m_cfg_side_too_many set with SIDE_SLICES 5, RESULT_SLICES 5");
    reg_write_check(`BCP_ADDR_RO_RESULT_SLICES, 4, 0);
    if (cfg_side_too_many !== 1)
      fail("m_cfg_side_too_many clear with SIDE_SLICES 5, RESULT_SLICES 4");
    reg_write_check(`BCP_ADDR_RO_RESULT_SLICES, 1, 0);
    if (cfg_nside_active !== 0) fail("SIDE_SLICES write changed the active count before a commit");
    reg_write_check(`BCP_ADDR_RO_SIDE_PIPE_STATUS, 0, 1);
    reg_write_check(`BCP_ADDR_RO_SIDE_SLICES, 0, 0);
    reg_read_check(`BCP_ADDR_RO_SIDE_PIPE_STATUS, 0);
  endtask

  task automatic mid_run_reset();
    $display("reset at crossing %0d", crossing - epoch_start);
    resetting = 1;
    rst_n <= 1'b0;
    repeat ($urandom_range(1, 5)) @(posedge clk);
    rst_n <= 1'b1;
    waiting.delete();
    foreach (slots[slot])
      foreach (expected_copies[kind]) expected_copies[kind] -= acc_missing(slots[slot], kind);
    slots.delete();
    releases.delete();
    rows.delete();
    side_queue.delete();
    side_rows.delete();
    write_shadows();
    begin_epoch(cycle + 40);
    crossings_to_run = crossings_to_run - reset_at;
    reset_at = -1;
  endtask

  initial begin
    longint watchdog;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    side_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    side_on = $test$plusargs("side");
    void'($value$plusargs("side_delay=%d", side_delay));
    void'($value$plusargs("side_delay_percent=%d", side_delay_percent));
    side_extremes = $test$plusargs("side_extremes");
    stray_on = $test$plusargs("side_stray");
    crossings_to_run = 2000;
    accept_percent = 20;
    keep_percent = 90;
    latency = $urandom_range(8, 255);
    latency_change_percent = 0;
    commit_every = 0;
    reset_at = -1;
    pick_settings();
    strip_commits = 0;
    accept_on_commit = 0;
    tower_store = 0;
    disable_percent = 25;
    resync_percent = 0;
    resync_every = 0;
    resync_burst = 6;
    resync_left = 0;
    case (test_name)
      "gaps":  latency_change_percent = 4;
      "wrap": begin
        crossings_to_run = 3000;
        accept_percent   = 30;
      end
      "every": begin
        accept_percent   = 100;
        crossings_to_run = 1500;
        shadow[STRIP]    = 0;
      end
      "commit": begin
        commit_every = 23;
        accept_percent = 50;
        latency_change_percent = 2;
      end
      "reset": begin
        reset_at = $urandom_range(300, 1500);
        accept_percent = 40;
        latency_change_percent = 2;
      end
      "resync_burst": begin
        accept_percent = 0;
        keep_percent   = 100;
        resync_every   = 300;
      end
      "resync": begin
        crossings_to_run = 6000;
        accept_percent   = 3;
        resync_percent   = 2;
      end
      default: ;
    endcase
    void'($value$plusargs("tower_offset=%d", offset_shadow[TOWER]));
    void'($value$plusargs("result_offset=%d", offset_shadow[RESULT]));
    void'($value$plusargs("tower_slices=%d", shadow[TOWER]));
    void'($value$plusargs("result_slices=%d", shadow[RESULT]));
    void'($value$plusargs("jet_slices=%d", shadow[JET]));
    if (side_on) shadow[SIDE] = 1 + int'(side_random() % shadow[RESULT]);
    void'($value$plusargs("side_slices=%d", shadow[SIDE]));
    if (shadow[SIDE] > shadow[RESULT]) shadow[SIDE] = shadow[RESULT];
    strip_wrap_wanted = $value$plusargs("fine_slices=%d", shadow[STRIP]) && test_name == "wrap";
    void'($value$plusargs("commit_every=%d", commit_every));
    void'($value$plusargs("disable_percent=%d", disable_percent));
    void'($value$plusargs("keep_percent=%d", keep_percent));
    void'($value$plusargs("resync_percent=%d", resync_percent));
    strip_commits = $test$plusargs("strip_commits");
    accept_on_commit = $test$plusargs("accept_on_commit");
    tower_store = $test$plusargs("tower_store");
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("crossings=%d", crossings_to_run));
    $display("test %s seed %0d: offsets %0d/%0d slices %0d/%0d/%0d/%0d latency %0d", test_name,
             seed, offset_shadow[TOWER], offset_shadow[RESULT], shadow[TOWER], shadow[RESULT],
             shadow[JET], shadow[STRIP], latency);

    resetting = 1;
    crossing  = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    register_checks();
    write_shadows();

    // the first record commits the settings
    begin_epoch(cycle + 40);
    if (commit_every > 0)
      fork
        shadow_writer();
      join_none
    else commit_every = crossings_to_run + 1;

    watchdog = 0;
    while (!(crossing - epoch_start >= crossings_to_run && waiting.size() == 0 && slots.size() == 0
             && releases.size() == 0 && side_queue.size() == 0)) begin
      @(posedge clk);
      watchdog++;
      if (reset_at >= 0 && crossing - epoch_start == reset_at && !resetting) mid_run_reset();
      if (watchdog > 12 * crossings_to_run + 20_000)
        $fatal(
            1,
            "watchdog: %0d accepts still wait for copies, crossing %0d of %0d",
            slots.size(),
            crossing - epoch_start,
            crossings_to_run
        );
    end
    repeat (20) @(posedge clk);
    reg_read_check(`BCP_ADDR_RO_PIPE_STATUS, pipe_status());
    reg_read_check(`BCP_ADDR_RO_SIDE_PIPE_STATUS, active[SIDE]);

    $display("accepts %0d, kept %0d (%0d walk past the result count), commits %0d", accepts, kept,
             walk_past_result, commits);
    $display("accepts with result slices not yet written %0d", deferred_accepts);
    $display("copies tower %0d result %0d jet %0d, empty %0d/%0d/%0d, skipped crossings %0d",
             copies[TOWER], copies[RESULT], copies[JET], empty_copies[TOWER], empty_copies[RESULT],
             empty_copies[JET], skipped_crossings);
    $display("strip copies %0d, empty %0d, accepts with strip rows across the wrap %0d",
             copies[STRIP], empty_copies[STRIP], strip_wraps);
    $display("accepts on a commit that changed FINE_SLICES %0d, refused for the tower store %0d",
             strip_commit_accepts, store_refusals);
    $display("timing resyncs %0d with %0d accepts, cancelled releases %0d", resyncs,
             resync_accepts, cancelled_releases);
    $display(
        "side copies %0d, empty %0d, dropped side frames %0d, side slices deferred %0d, across the wrap %0d",
        copies[SIDE], empty_copies[SIDE], side_drops, side_deferred, side_wraps);
    $display("largest distance from the newest tower row to a side row written %0d crossings",
             side_lag_max);
    if (stray_on)
      $display(
          "stray side words before the first frame %0d, most between two frames %0d",
          stray_before,
          stray_run_max
      );
    for (int kind = 0; kind < KINDS; kind++)
    if (copies[kind] != expected_copies[kind])
      fail($sformatf(
           "%0d copies of kind %0d, expected %0d", copies[kind], kind, expected_copies[kind]));
    if (active[STRIP] > 0 && copies[STRIP] == 0) fail("no strip copy");
    if (strip_wrap_wanted && strip_wraps == 0) fail("no strip slices across the pipeline wrap");
    if (strip_commits && strip_commit_accepts < 10)
      fail("too few accepts on commits that changed FINE_SLICES");
    if (tower_store && store_refusals == 0) fail("the tower store never filled");
    if (kept == 0) fail("no accept kept");
    if (side_on && copies[SIDE] == 0) fail("no side copy");
    if ($test$plusargs("expect_side_deferred") && side_deferred == 0)
      fail("no side slice waited for its side row");
    if ($test$plusargs("expect_side_drops") && (side_drops == 0 || empty_copies[SIDE] == 0))
      fail("no dropped side frame read as an empty side slice");
    if ($test$plusargs("expect_side_late") && side_lag_max < 50)
      fail("no side row written 50 or more crossings after its crossing's rows");
    if (stray_on && (stray_before < 10 || stray_run_max < 16))
      fail("too few stray side words before the first frame or between two frames");
    if (side_on && test_name == "wrap" && side_wraps == 0)
      fail("no side slices across the pipeline wrap");
    if (active[JET] > 0 && copies[JET] == 0) fail("no jet copy");
    if (test_name == "gaps" && skipped_crossings == 0) fail("no crossing skipped");
    if ((resync_every > 0 || resync_percent > 0) && (resync_accepts == 0 || cancelled_releases == 0))
      fail("no accept on a crossing ended by a timing resync");
    if (test_name == "commit" && !strip_commits &&
        (commits < 10 || walk_past_result == 0 || copies[JET] == 0))
      fail("commits did not reach a jet count above the result count");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
