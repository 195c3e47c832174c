`include "bcp_defines.vh"

// tower row of one crossing as the pipeline should hold it
class ro_tower_row;
  bit [15:0] header[12];
  bit [47:0] enable[12];
  bit [9:0] tower[12][48];
  bit [31:0] crc[12];
  bit [7:0] status[12];
  bit [11:0] bunch;
  bit [7:0] version;
endclass

// strip row of one crossing; a disabled link has no group enabled and status 0
class ro_strip_row;
  bit [15:0] header[10];
  bit [15:0] enable[10];
  bit [63:0] strips[10][8];
  bit [31:0] crc[10];
  bit [7:0] status[10];
  bit [11:0] bunch;
  bit [7:0] version;
endclass

class ro_event;
  int     event_number;
  int     bunch;
  int     ntower;
  int     nstrip;
  int     nresult;
  int     njet;
  int     nside;
  int     crossing;
  int     tower_offset;
  int     result_offset;
  int     epoch_start;
  bit     truncated;
  bit     lost_flag;
  bit     side_only_empty;
  longint decided;
endclass

// readout reference model written from the interface specification
class ro_model;
  ro_tower_row        tower_rows[int];
  ro_strip_row        strip_rows[int];
  bit          [63:0] result_rows[int]    [10];
  bit          [63:0] jet_rows[int]       [ 6];
  bit          [63:0] side_rows[int]      [ 9];
  ro_event            queue           [$];
  int                 tower_free;
  int                 result_free;
  bit                 lost_pending;
  int                 accepts;
  int                 truncated;
  int                 lost;
  int                 enable_mode;
  bit          [ 9:0] strip_links;

  function void reset();
    queue.delete();
    tower_free   = `BCP_TSTORE_DEPTH;
    result_free  = `BCP_RSTORE_DEPTH;
    lost_pending = 0;
  endfunction

  function ro_tower_row make_tower_row(int crossing, int bunch, int version);
    ro_tower_row row = new();
    int          chosen;
    row.bunch   = bunch[11:0];
    row.version = version[7:0];
    for (int link = 0; link < 12; link++) begin
      row.header[link] = 16'($urandom());
      row.crc[link]    = $urandom();
      row.status[link] = 8'($urandom()) & 8'h7f;
      for (int slot = 0; slot < 48; slot++) begin
        row.tower[link][slot] = 10'($urandom());
        chosen = 48 * link + slot;
        case (enable_mode)
          0: row.enable[link][slot] = (chosen < `BCP_NUM_POS);
          1: row.enable[link][slot] = ($urandom_range(0, 3) != 0);
          2: row.enable[link][slot] = ($urandom_range(0, 9) == 0);
          default:
          row.enable[link][slot] = (crossing % 3 == 0) ? 1'b0 : ($urandom_range(0, 1) == 1);
        endcase
      end
    end
    return row;
  endfunction

  function ro_strip_row make_strip_row(int crossing, int bunch, int version);
    ro_strip_row row = new();
    row.bunch   = bunch[11:0];
    row.version = version[7:0];
    for (int link = 0; link < 10; link++) begin
      row.crc[link] = $urandom();
      for (int w = 0; w < 8; w++) row.strips[link][w] = {$urandom(), $urandom()};
      if (!strip_links[link]) begin
        row.header[link] = 16'd0;
        row.status[link] = 8'd0;
        row.enable[link] = 16'd0;
        continue;
      end
      row.header[link] = 16'($urandom());
      row.status[link] = 8'($urandom()) & 8'h7f;
      for (int group = 0; group < 16; group++) begin
        case (enable_mode)
          0: row.enable[link][group] = (16 * link + group < `BCP_NUM_STRIP_POS);
          1: row.enable[link][group] = ($urandom_range(0, 3) != 0);
          2: row.enable[link][group] = ($urandom_range(0, 9) == 0);
          default:
          row.enable[link][group] = (crossing % 3 == 0) ? 1'b0 : ($urandom_range(0, 1) == 1);
        endcase
      end
    end
    return row;
  endfunction

  function void strip_slice(int crossing, int epoch_start, ref bit [63:0] words[$], ref bit empty);
    ro_strip_row        row;
    bit          [31:0] packed_groups[$];
    bit          [63:0] word;
    int                 n;
    empty = (crossing < epoch_start) || !strip_rows.exists(crossing);
    if (empty) begin
      words.push_back({8'hF5, 35'd0, 1'b1, 20'd0});
      repeat (4) words.push_back(64'd0);
      return;
    end
    row = strip_rows[crossing];
    for (int link = 0; link < 10; link++) begin
      for (int group = 0; group < 16; group++) begin
        if (row.enable[link][group])
          packed_groups.push_back(row.strips[link][group/2][32*(group%2)+:32]);
      end
    end
    n = (packed_groups.size() + 1) / 2;
    word = 64'd0;
    word[63:56] = 8'hF5;
    word[38:32] = 7'(n);
    word[19:12] = row.version;
    word[11:0] = row.bunch;
    words.push_back(word);
    for (int status_word = 0; status_word < 4; status_word++) begin
      word = 64'd0;
      for (int m = 0; m < 3; m++) begin
        int link = 3 * status_word + m;
        if (link < 10) word[20*m+:20] = {row.status[link], row.header[link][11:0]};
      end
      words.push_back(word);
    end
    for (int w = 0; w < n; w++) begin
      word = 64'd0;
      for (int m = 0; m < 2; m++) begin
        if (2 * w + m < packed_groups.size()) word[32*m+:32] = packed_groups[2*w+m];
      end
      words.push_back(word);
    end
  endfunction

  function void tower_slice(int crossing, int epoch_start, ref bit [63:0] words[$], ref bit empty);
    ro_tower_row        row;
    bit          [ 9:0] packed_towers[$];
    bit          [63:0] word;
    int                 n;
    empty = (crossing < epoch_start) || !tower_rows.exists(crossing);
    if (empty) begin
      words.push_back({8'hC5, 35'd0, 1'b1, 20'd0});
      repeat (4) words.push_back(64'd0);
      return;
    end
    row = tower_rows[crossing];
    for (int link = 0; link < 12; link++) begin
      for (int slot = 0; slot < 48; slot++) begin
        if (row.enable[link][slot]) packed_towers.push_back(row.tower[link][slot]);
      end
    end
    n = (packed_towers.size() + 5) / 6;
    word = 64'd0;
    word[63:56] = 8'hC5;
    word[38:32] = 7'(n);
    word[19:12] = row.version;
    word[11:0] = row.bunch;
    words.push_back(word);
    for (int status_word = 0; status_word < 4; status_word++) begin
      word = 64'd0;
      for (int m = 0; m < 3; m++) begin
        int link = 3 * status_word + m;
        word[20*m+:20] = {row.status[link], row.header[link][11:0]};
      end
      words.push_back(word);
    end
    for (int w = 0; w < n; w++) begin
      word = 64'd0;
      for (int m = 0; m < 6; m++) begin
        if (6 * w + m < packed_towers.size()) word[10*m+:10] = packed_towers[6*w+m];
      end
      words.push_back(word);
    end
  endfunction

  function void expected_words(ro_event ev, ref bit [63:0] words[$]);
    bit [63:0] body      [$];
    bit        empty;
    bit        any_empty;
    bit [63:0] header;
    any_empty = 0;
    if (!ev.truncated) begin
      for (int k = 0; k < ev.ntower; k++) begin
        tower_slice(ev.crossing - ev.tower_offset + k, ev.epoch_start, body, empty);
        any_empty |= empty;
      end
      // strip slices use the tower offset
      for (int k = 0; k < ev.nstrip; k++) begin
        strip_slice(ev.crossing - ev.tower_offset + k, ev.epoch_start, body, empty);
        any_empty |= empty;
      end
      for (int k = 0; k < ev.nresult; k++) begin
        int crossing = ev.crossing - ev.result_offset + k;
        empty = (crossing < ev.epoch_start) || !result_rows.exists(crossing);
        any_empty |= empty;
        for (int w = 0; w < 10; w++) body.push_back(empty ? 64'd0 : result_rows[crossing][w]);
      end
      // jet slices use the result offset
      for (int k = 0; k < ev.njet; k++) begin
        int crossing = ev.crossing - ev.result_offset + k;
        empty = (crossing < ev.epoch_start) || !jet_rows.exists(crossing);
        any_empty |= empty;
        for (int w = 0; w < 6; w++) body.push_back(empty ? 64'd0 : jet_rows[crossing][w]);
      end
      // side slices too; a crossing whose side frame was dropped has no side row
      ev.side_only_empty = 0;
      for (int k = 0; k < ev.nside; k++) begin
        int crossing = ev.crossing - ev.result_offset + k;
        empty = (crossing < ev.epoch_start) || !side_rows.exists(crossing);
        if (empty && !any_empty) ev.side_only_empty = 1;
        any_empty |= empty;
        for (int w = 0; w < 9; w++) body.push_back(empty ? 64'd0 : side_rows[crossing][w]);
      end
    end
    header = {
      8'hB1,
      2'd0,
      3'(ev.truncated ? 0 : ev.nside),
      3'(ev.truncated ? 0 : ev.nstrip),
      3'(ev.truncated ? 0 : ev.njet),
      any_empty,
      ev.lost_flag,
      ev.truncated,
      3'(ev.truncated ? 0 : ev.nresult),
      3'(ev.truncated ? 0 : ev.ntower),
      12'(ev.bunch),
      24'(ev.event_number)
    };
    words.push_back(header);
    foreach (body[i]) words.push_back(body[i]);
    words.push_back({8'hE0, 16'd0, 24'(ev.event_number), 16'(body.size() + 2)});
  endfunction

  // an accept decided now; the stores hold what the port has not yet freed
  function void decide(ro_event ev);
    accepts++;
    if (queue.size() == `BCP_EVQ_DEPTH) begin
      lost++;
      lost_pending = 1;
      return;
    end
    ev.truncated = (tower_free < ev.ntower + ev.nstrip) ||
        (result_free < ev.nresult + ev.njet + ev.nside);
    ev.lost_flag = lost_pending;
    lost_pending = 0;
    if (ev.truncated) begin
      truncated++;
    end else begin
      tower_free -= ev.ntower + ev.nstrip;
      result_free -= ev.nresult + ev.njet + ev.nside;
    end
    queue.push_back(ev);
  endfunction

  function void trailer_left();
    ro_event ev = queue.pop_front();
    if (!ev.truncated) begin
      tower_free += ev.ntower + ev.nstrip;
      result_free += ev.nresult + ev.njet + ev.nside;
    end
  endfunction

  // ngroups is Ng and nentries Ns, the tower and result entries of one accept
  function bit busy(int busy_events, int ngroups, int nentries);
    return (tower_free < (busy_events + 1) * ngroups) || (result_free < (busy_events + 1) * nentries) ||
           (`BCP_EVQ_DEPTH - queue.size() < busy_events + 1);
  endfunction
endclass

class ro_release;
  int                 crossing;
  int                 seq;
  int                 bunch;
  longint             release_cycle;
  ro_tower_row        row;
  ro_strip_row        strip_row;
  bit          [ 9:0] strip_zeroed;
  bit          [11:0] zeroed;
  bit          [63:0] junk;
  longint             side_cycle;
endclass

module tb;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  // unit inputs
  logic                               xing_valid = 0;
  logic [           `BCP_BUNCH_W-1:0] xing_bunch = 0;
  logic [             `BCP_SEQ_W-1:0] xing_seq = 0;
  logic                               xing_accept = 0;
  logic [           `BCP_EVENT_W-1:0] xing_event = 0;
  logic                               xing_commit = 0;
  logic                               aligned_valid = 0;
  logic [                        3:0] aligned_index = 0;
  logic [      `BCP_LINKS_DATA_W-1:0] aligned_data = 0;
  logic [           `BCP_BUNCH_W-1:0] aligned_bunch = 0;
  logic [             `BCP_SEQ_W-1:0] aligned_seq = 0;
  logic [            `BCP_LSTS_W-1:0] aligned_status = 0;
  logic                               row_valid = 0;
  logic [                       11:0] row_zeroed = 0;
  logic [         `BCP_NUM_SLOTS-1:0] row_enable = 0;
  logic [                        7:0] row_map_version = 0;
  logic [`BCP_STRIP_LINKS_DATA_W-1:0] aligned_strip_data = 0;
  logic [      `BCP_STRIP_LSTS_W-1:0] aligned_strip_status = 0;
  logic                               strip_row_valid = 0;
  logic [   `BCP_NUM_STRIP_LINKS-1:0] strip_row_zeroed = 0;
  logic [  `BCP_NUM_STRIP_GROUPS-1:0] strip_row_enable = 0;
  logic [     `BCP_MAP_VERSION_W-1:0] strip_row_map_version = 0;
  logic [                       63:0] result_data = 0;
  logic                               result_valid = 0;
  logic                               result_sof = 0;
  logic [             `BCP_SEQ_W-1:0] result_seq = 0;
  logic [                       63:0] jet_data = 0;
  logic                               jet_valid = 0;
  logic                               jet_sof = 0;
  logic [                       63:0] side_data = 0;
  logic                               side_valid = 0;
  logic                               side_sof = 0;
  logic [             `BCP_SEQ_W-1:0] side_seq = 0;
  logic                               commit_armed = 0;
  logic                               tready = 0;
  logic [        `BCP_REG_ADDR_W-1:0] reg_addr = 0;
  logic [                       31:0] reg_wdata = 0;
  logic                               reg_write = 0;
  logic                               reg_read = 0;
  logic [                        1:0] reg_sel = 0;

  // unit outputs and the internal interface
  wire                                acc_valid;
  wire  [           `BCP_EVENT_W-1:0] acc_event;
  wire  [           `BCP_BUNCH_W-1:0] acc_bunch;
  wire  [                        2:0] acc_ntower;
  wire  [                        2:0] acc_nresult;
  wire  [                        2:0] acc_njet;
  wire  [                        2:0] acc_nstrip;
  wire  [                        2:0] acc_nside;
  wire                                xcopy_valid;
  wire  [                        5:0] xcopy_slot;
  wire  [                        2:0] xcopy_index;
  wire                                xcopy_empty;
  wire  [     `BCP_SIDE_ROW_BITS-1:0] xcopy_data;
  wire  [                        2:0] cfg_nside_active;
  wire  [                        2:0] cfg_nside_shadow;
  wire                                cfg_side_too_many;
  wire                                acc_resp_valid;
  wire  [                        5:0] acc_resp_slot;
  wire                                acc_resp_keep;
  wire                                tcopy_valid;
  wire  [                        5:0] tcopy_slot;
  wire  [                        2:0] tcopy_index;
  wire                                tcopy_empty;
  wire  [        `BCP_SLICE_BITS-1:0] tcopy_data;
  wire                                rcopy_valid;
  wire  [                        5:0] rcopy_slot;
  wire  [                        2:0] rcopy_index;
  wire                                rcopy_empty;
  wire  [          `BCP_ROW_BITS-1:0] rcopy_data;
  wire                                pipe_jcopy_valid;
  wire  [                        5:0] pipe_jcopy_slot;
  wire  [                        2:0] pipe_jcopy_index;
  wire                                pipe_jcopy_empty;
  wire  [    `BCP_JET_SLICE_BITS-1:0] pipe_jcopy_data;
  wire                                jcopy_valid;
  wire  [                        5:0] jcopy_slot;
  wire  [                        2:0] jcopy_index;
  wire                                jcopy_empty;
  wire  [    `BCP_JET_SLICE_BITS-1:0] jcopy_data;
  // jet copies made by the bench instead of the pipeline (+bench_jet_copies)
  bit                                 bench_jet_copies = 0;
  logic                               bench_jcopy_valid = 0;
  logic [                        5:0] bench_jcopy_slot = 0;
  logic [                        2:0] bench_jcopy_index = 0;
  logic                               bench_jcopy_empty = 0;
  logic [    `BCP_JET_SLICE_BITS-1:0] bench_jcopy_data = 0;

  assign jcopy_valid = bench_jet_copies ? bench_jcopy_valid : pipe_jcopy_valid;
  assign jcopy_slot  = bench_jet_copies ? bench_jcopy_slot : pipe_jcopy_slot;
  assign jcopy_index = bench_jet_copies ? bench_jcopy_index : pipe_jcopy_index;
  assign jcopy_empty = bench_jet_copies ? bench_jcopy_empty : pipe_jcopy_empty;
  assign jcopy_data  = bench_jet_copies ? bench_jcopy_data : pipe_jcopy_data;

  // strip copies made by the bench instead of the pipeline (+bench_strip_copies);
  // a copy offered in the cycle of a tower copy is held back and offered again
  bit                               bench_strip_copies = 0;
  logic                             bench_scopy_valid = 0;
  logic [                      5:0] bench_scopy_slot = 0;
  logic [                      2:0] bench_scopy_index = 0;
  logic                             bench_scopy_empty = 0;
  logic [`BCP_STRIP_SLICE_BITS-1:0] bench_scopy_data = 0;
  wire                              pipe_scopy_valid;
  wire  [                      5:0] pipe_scopy_slot;
  wire  [                      2:0] pipe_scopy_index;
  wire                              pipe_scopy_empty;
  wire  [`BCP_STRIP_SLICE_BITS-1:0] pipe_scopy_data;
  wire                              scopy_valid;
  wire  [                      5:0] scopy_slot;
  wire  [                      2:0] scopy_index;
  wire                              scopy_empty;
  wire  [`BCP_STRIP_SLICE_BITS-1:0] scopy_data;
  wire  [                      2:0] cfg_nstrip_active;
  wire  [                      2:0] cfg_nstrip_shadow;

  assign scopy_valid = bench_strip_copies ? bench_scopy_valid && !tcopy_valid : pipe_scopy_valid;
  assign scopy_slot  = bench_strip_copies ? bench_scopy_slot : pipe_scopy_slot;
  assign scopy_index = bench_strip_copies ? bench_scopy_index : pipe_scopy_index;
  assign scopy_empty = bench_strip_copies ? bench_scopy_empty : pipe_scopy_empty;
  assign scopy_data  = bench_strip_copies ? bench_scopy_data : pipe_scopy_data;
  wire [ 2:0] cfg_ntower_active;
  wire [ 2:0] cfg_nresult_active;
  wire [ 2:0] cfg_ntower_shadow;
  wire [ 2:0] cfg_nresult_shadow;
  wire [ 2:0] cfg_njet_active;
  wire [ 2:0] cfg_njet_shadow;
  wire [63:0] tdata;
  wire        tvalid;
  wire        tlast;
  wire        busy;
  wire        margin_short;
  wire [ 1:0] error;
  wire [31:0] pipe_rdata;
  wire        pipe_ack;
  wire        pipe_err;
  wire [31:0] derand_rdata;
  wire        derand_ack;
  wire        derand_err;

  bcp_readout_pipe u_pipe (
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
      .s_row_valid            (row_valid),
      .s_row_zeroed           (row_zeroed),
      .s_row_enable           (row_enable),
      .s_row_map_version      (row_map_version),
      .s_aligned_strip_data   (aligned_strip_data),
      .s_aligned_strip_status (aligned_strip_status),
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
      .m_acc_nresult          (acc_nresult),
      .m_acc_njet             (acc_njet),
      .m_acc_nstrip           (acc_nstrip),
      .m_acc_nside            (acc_nside),
      .s_acc_resp_valid       (acc_resp_valid),
      .s_acc_resp_slot        (acc_resp_slot),
      .s_acc_resp_keep        (acc_resp_keep),
      .m_tcopy_valid          (tcopy_valid),
      .m_tcopy_slot           (tcopy_slot),
      .m_tcopy_index          (tcopy_index),
      .m_tcopy_empty          (tcopy_empty),
      .m_tcopy_data           (tcopy_data),
      .m_rcopy_valid          (rcopy_valid),
      .m_rcopy_slot           (rcopy_slot),
      .m_rcopy_index          (rcopy_index),
      .m_rcopy_empty          (rcopy_empty),
      .m_rcopy_data           (rcopy_data),
      .m_jcopy_valid          (pipe_jcopy_valid),
      .m_jcopy_slot           (pipe_jcopy_slot),
      .m_jcopy_index          (pipe_jcopy_index),
      .m_jcopy_empty          (pipe_jcopy_empty),
      .m_jcopy_data           (pipe_jcopy_data),
      .m_scopy_valid          (pipe_scopy_valid),
      .m_scopy_slot           (pipe_scopy_slot),
      .m_scopy_index          (pipe_scopy_index),
      .m_scopy_empty          (pipe_scopy_empty),
      .m_scopy_data           (pipe_scopy_data),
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
      .s_reg_sel              (reg_sel[0]),
      .m_reg_rdata            (pipe_rdata),
      .m_reg_ack              (pipe_ack),
      .m_reg_err              (pipe_err)
  );

  bcp_derand u_derand (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_acc_valid         (acc_valid),
      .s_acc_event         (acc_event),
      .s_acc_bunch         (acc_bunch),
      .s_acc_ntower        (acc_ntower),
      .s_acc_nstrip        (acc_nstrip),
      .s_acc_nside         (acc_nside),
      .s_acc_nresult       (acc_nresult),
      .s_acc_njet          (acc_njet),
      .m_acc_resp_valid    (acc_resp_valid),
      .m_acc_resp_slot     (acc_resp_slot),
      .m_acc_resp_keep     (acc_resp_keep),
      .s_tcopy_valid       (tcopy_valid),
      .s_tcopy_slot        (tcopy_slot),
      .s_tcopy_index       (tcopy_index),
      .s_tcopy_empty       (tcopy_empty),
      .s_tcopy_data        (tcopy_data),
      .s_rcopy_valid       (rcopy_valid),
      .s_rcopy_slot        (rcopy_slot),
      .s_rcopy_index       (rcopy_index),
      .s_rcopy_empty       (rcopy_empty),
      .s_rcopy_data        (rcopy_data),
      .s_jcopy_valid       (jcopy_valid),
      .s_jcopy_slot        (jcopy_slot),
      .s_jcopy_index       (jcopy_index),
      .s_jcopy_empty       (jcopy_empty),
      .s_jcopy_data        (jcopy_data),
      .s_scopy_valid       (scopy_valid),
      .s_scopy_slot        (scopy_slot),
      .s_scopy_index       (scopy_index),
      .s_scopy_empty       (scopy_empty),
      .s_scopy_data        (scopy_data),
      .s_xcopy_valid       (xcopy_valid),
      .s_xcopy_slot        (xcopy_slot),
      .s_xcopy_index       (xcopy_index),
      .s_xcopy_empty       (xcopy_empty),
      .s_xcopy_data        (xcopy_data),
      .s_cfg_ntower_active (cfg_ntower_active),
      .s_cfg_nresult_active(cfg_nresult_active),
      .s_cfg_ntower_shadow (cfg_ntower_shadow),
      .s_cfg_nresult_shadow(cfg_nresult_shadow),
      .s_cfg_njet_active   (cfg_njet_active),
      .s_cfg_njet_shadow   (cfg_njet_shadow),
      .s_cfg_nstrip_active (cfg_nstrip_active),
      .s_cfg_nstrip_shadow (cfg_nstrip_shadow),
      .s_cfg_nside_active  (cfg_nside_active),
      .s_cfg_nside_shadow  (cfg_nside_shadow),
      .commit_armed        (commit_armed),
      .m_axis_tdata        (tdata),
      .m_axis_tvalid       (tvalid),
      .m_axis_tready       (tready),
      .m_axis_tlast        (tlast),
      .busy                (busy),
      .margin_short        (margin_short),
      .error               (error),
      .s_reg_addr          (reg_addr),
      .s_reg_wdata         (reg_wdata),
      .s_reg_write         (reg_write),
      .s_reg_read          (reg_read),
      .s_reg_sel           (reg_sel[1]),
      .m_reg_rdata         (derand_rdata),
      .m_reg_ack           (derand_ack),
      .m_reg_err           (derand_err)
  );

  // run settings
  string            test_name;
  int               seed;
  int               crossings_to_run;
  int               accept_permille;
  int               min_spacing;
  int               ready_drop_percent;
  int               stall_percent;
  bit               obey_busy;
  int               latency;
  int               latency_change_percent;
  int               tower_offset;
  int               result_offset;
  int               tower_slices;
  int               result_slices;
  int               jet_slices;
  int               strip_slices;
  bit               strips;
  bit               toggle_fine_slices;
  bit               expect_armed_strip_busy;
  bit               expect_no_lost;
  bit               expect_jet_truncation;
  bit               expect_jet_busy;
  int               busy_events;
  int               reset_at_event;
  int               commit_every;
  bit               expect_no_loss;
  bit               keep_busy_events;
  int               side_slices;

  // side frames come from a generator of their own, so a run without side
  // slices draws the same stimulus as before the side rows existed
  bit        [63:0] side_state;
  bit               sides;
  int               side_delay;
  int               side_delay_percent;
  bit               side_extremes;
  ro_release        side_queue              [$];
  int               side_drops;
  int               side_truncations;
  longint           side_busy_cycles;
  int               side_empty_events;
  int               side_deferred_events;
  int               last_side_row;

  // state
  ro_model          model;
  ro_release        releases                [$];
  longint           cycle;
  longint           epoch_cycle;
  int               crossing;
  int               epoch_start;
  int               event_counter;
  int               last_accept;
  longint           last_release;
  int               errors;
  int               events_seen;
  int               busy_lag;
  bit               busy_expected;
  bit               ready_stuck;
  int               stall_left;
  bit               resetting;
  int               reset_done;
  int               accepts_since_busy;
  int               busy_limit;
  bit               busy_at_strobe          [int];
  // settings in force, as the units hold them
  int active_ntower, active_nresult, active_njet, active_nstrip, active_toffset, active_roffset;
  int shadow_ntower, shadow_nresult, shadow_njet, shadow_nstrip, shadow_toffset, shadow_roffset;
  int active_nside, shadow_nside;
  int             busy_events_now;
  int             commit_target;
  longint         armed_since;
  // ARM as the control unit takes it: refused while the margin check says short
  bit             arm_request;
  bit             writing_shadow;
  bit             margin_expected;
  int             arms_taken;
  int             arms_refused;
  longint         margin_only_cycles;
  longint         margin_larger_shadow_cycles;
  longint         margin_smaller_shadow_cycles;
  longint         jet_busy_cycles;
  longint         armed_strip_busy_cycles;
  longint         strip_copies_held;
  int             jet_truncations;
  // port
  bit      [63:0] words_seen                   [$];
  bit             hold_valid;
  bit      [63:0] hold_data;
  bit             hold_last;
  longint         waiting_cycles;
  longint         ready_waiting_cycles;
  longint         transfers;
  int             decisions_pending            [longint];
  ro_event        pending_accepts              [longint];
  ro_event        responded;
  typedef struct {
    int slot;
    int index;
    int crossing;
    int epoch_start;
    longint not_before;
  } jet_copy_t;
  jet_copy_t jet_copies_due     [$];
  int        jet_written_upto;
  jet_copy_t strip_copies_due   [$];
  int        strip_written_upto;

  function void fail(string what);
    errors++;
    $error("%0t cycle %0d: %s", $time, cycle, what);
  endfunction

  // register bus access, one at a time
  task automatic reg_access(input bit write, input bit [17:0] byte_addr, input bit [31:0] data,
                            output bit [31:0] rdata, output bit err);
    bit to_derand = (byte_addr >= 18'h0A100);
    @(posedge clk);
    reg_addr  <= byte_addr[17:2];
    reg_wdata <= data;
    reg_write <= write;
    reg_read  <= !write;
    reg_sel   <= to_derand ? 2'b10 : 2'b01;
    @(posedge clk);
    reg_write <= 0;
    reg_read  <= 0;
    for (int wait_cycles = 0; wait_cycles < 8; wait_cycles++) begin
      @(posedge clk);
      if (pipe_ack || derand_ack) begin
        rdata = pipe_rdata | derand_rdata;
        err   = pipe_err | derand_err;
        reg_sel <= 0;
        return;
      end
    end
    fail($sformatf("no register answer at 0x%05h", byte_addr));
    err   = 1;
    rdata = 0;
  endtask

  bit commit_seen;
  int busy_events_pending = -1;
  int shadow_ntower_pending = -1;
  int shadow_nresult_pending = -1;
  int shadow_njet_pending = -1;
  int shadow_nstrip_pending = -1;
  int shadow_nside_pending = -1;

  task automatic reg_write_check(input bit [17:0] byte_addr, input bit [31:0] data,
                                 input bit expect_err);
    bit [31:0] rdata;
    bit        err;
    reg_access(1, byte_addr, data, rdata, err);
    if (err !== expect_err)
      fail($sformatf(
           "write 0x%08h to 0x%05h: expected err %0d, seen %0d", data, byte_addr, expect_err, err));
  endtask

  task automatic reg_read_check(input bit [17:0] byte_addr, input bit [31:0] expected,
                                input bit [31:0] mask);
    bit [31:0] rdata;
    bit        err;
    reg_access(0, byte_addr, 0, rdata, err);
    if (err || ((rdata & mask) !== (expected & mask)))
      fail($sformatf(
           "read 0x%05h: expected 0x%08h (mask 0x%08h), seen 0x%08h err %0d",
           byte_addr,
           expected,
           mask,
           rdata,
           err
           ));
  endtask

  task automatic program_settings();
    reg_write_check(`BCP_ADDR_RO_TOWER_OFFSET, tower_offset, 0);
    reg_write_check(`BCP_ADDR_RO_RESULT_OFFSET, result_offset, 0);
    reg_write_check(`BCP_ADDR_RO_TOWER_SLICES, tower_slices, 0);
    reg_write_check(`BCP_ADDR_RO_RESULT_SLICES, result_slices, 0);
    reg_write_check(`BCP_ADDR_RO_JET_SLICES, jet_slices, 0);
    reg_write_check(`BCP_ADDR_RO_FINE_SLICES, strip_slices, 0);
    reg_write_check(`BCP_ADDR_RO_SIDE_SLICES, side_slices, 0);
    reg_write_check(`BCP_ADDR_RO_BUSY_EVENTS, busy_events, 0);
  endtask

  function automatic bit [63:0] side_random();
    side_state ^= side_state << 13;
    side_state ^= side_state >> 7;
    side_state ^= side_state << 17;
    return side_state;
  endfunction

  // Side word 0 leaves 15 + SIDE_DELAY cycles after result word 0. A side
  // frame that would start less than ten cycles before the new one is
  // dropped, the rule of a SIDE_DELAY change.
  function automatic void schedule_side(ro_release rel);
    if (side_delay_percent > 0 && side_random() % 100 < side_delay_percent)
      side_delay = side_extremes ? (side_delay == 0 ? 511 : 0) : int'(side_random() % 512);
    rel.side_cycle = rel.release_cycle + 34 + 15 + side_delay;
    while (side_queue.size() > 0 && side_queue[$].side_cycle > rel.side_cycle - 10) begin
      void'(side_queue.pop_back());
      side_drops++;
    end
    side_queue.push_back(rel);
  endfunction

  // crossing schedule: record at P0+6, release at P0+L
  function automatic void start_crossing();
    longint    p0 = epoch_cycle + 10 * (crossing - epoch_start);
    int        this_latency = latency;
    ro_release rel;
    bit        accept;
    int        seq = (crossing - epoch_start) % 1024;
    int        bunch = (crossing - epoch_start) % 3564;

    // accept source
    busy_at_strobe[crossing] = busy;
    // the promise holds for the busy events in force when busy rose
    if (busy) accepts_since_busy++;
    else accepts_since_busy = 0;
    if (!busy) busy_limit = busy_events_now;
    else if (busy_events_now < busy_limit) busy_limit = busy_events_now;
    accept = ($urandom_range(0, 999) < accept_permille) && (crossing - last_accept >= min_spacing);
    if (obey_busy && busy && accepts_since_busy > busy_limit) accept = 0;
    // the source pauses for a wanted ARM, so that the stores drain to the margin
    if (toggle_fine_slices && arm_request) accept = 0;
    if (crossing - epoch_start < 1 || crossing - epoch_start > crossings_to_run - 40) accept = 0;
    if ($test$plusargs("trace"))
      $display(
          "crossing %0d: busy %0b count %0d limit %0d accept %0b free %0d/%0d queued %0d active %0d/%0d shadow %0d/%0d armed %0b be %0d target %0d",
          crossing,
          busy,
          accepts_since_busy,
          busy_limit,
          accept,
          model.tower_free,
          model.result_free,
          model.queue.size(),
          active_ntower,
          active_nresult,
          shadow_ntower,
          shadow_nresult,
          commit_armed,
          busy_events_now,
          commit_target
      );

    // a commit is wanted on a chosen crossing; the ARM is retried until the margin allows it
    if (commit_every > 0 && (crossing - epoch_start) % commit_every == commit_every - 1)
      arm_request = 1;

    xing_valid  <= 0;
    xing_accept <= accept;
    xing_bunch  <= bunch[11:0];
    xing_seq    <= seq[9:0];
    xing_event  <= event_counter[23:0];
    xing_commit <= 0;
    if (accept) begin
      ro_event ev = new();
      ev.event_number       = event_counter;
      ev.bunch              = bunch;
      ev.crossing           = crossing;
      ev.epoch_start        = epoch_start;
      pending_accepts[p0+8] = ev;
      event_counter++;
      last_accept = crossing;
    end

    // release, unless closer than ten cycles to the previous one
    if (latency_change_percent > 0 && $urandom_range(0, 99) < latency_change_percent)
      latency = $urandom_range(8, 255);
    if (p0 + latency >= last_release + 10) begin
      rel               = new();
      rel.crossing      = crossing;
      rel.seq           = seq;
      rel.bunch         = bunch;
      rel.release_cycle = p0 + latency;
      rel.row           = model.make_tower_row(crossing, bunch, $urandom_range(0, 255));
      rel.strip_row     = model.make_strip_row(crossing, bunch, $urandom_range(0, 255));
      rel.zeroed        = 12'($urandom());
      rel.junk          = {$urandom(), $urandom()};
      for (int link = 0; link < 12; link++) rel.row.status[link][7] = rel.zeroed[link];
      // a disabled strip link is never zeroed
      rel.strip_zeroed = 10'($urandom()) & model.strip_links;
      for (int link = 0; link < 10; link++) rel.strip_row.status[link][7] = rel.strip_zeroed[link];
      releases.push_back(rel);
      last_release = p0 + latency;
      for (int w = 0; w < 10; w++) model.result_rows[crossing][w] = {$urandom(), $urandom()};
      for (int w = 0; w < 6; w++) model.jet_rows[crossing][w] = {$urandom(), $urandom()};
      model.jet_rows[crossing][0][63:56] = 8'h1E;
      schedule_side(rel);
    end
  endfunction

  // drive what the release schedule has for the next cycle
  function automatic void drive_releases(longint next_cycle);
    bit any_aligned = 0;
    bit any_row = 0;
    bit any_result = 0;
    bit any_side = 0;
    foreach (side_queue[i]) begin
      ro_release rel = side_queue[i];
      longint    offset = next_cycle - rel.side_cycle;
      bit [63:0] word;
      if (offset >= 0 && offset <= 9) begin
        word = (offset == 0) ? {52'(rel.crossing), rel.bunch[11:0]} : side_random();
        any_side = 1;
        side_valid <= 1;
        side_sof   <= (offset == 0);
        side_data  <= word;
        side_seq   <= rel.seq[9:0];
        if (offset < 9) model.side_rows[rel.crossing][offset] = word;
        else last_side_row = rel.crossing;
      end
    end
    if (!any_side) begin
      side_valid <= 0;
      side_sof   <= 0;
      side_data  <= 0;
    end
    while (side_queue.size() > 0 && next_cycle >= side_queue[0].side_cycle + 9)
    void'(side_queue.pop_front());
    foreach (releases[i]) begin
      ro_release rel = releases[i];
      longint    offset = next_cycle - rel.release_cycle;
      if (offset >= 2 && offset <= 11) begin
        int w = offset - 2;
        logic [767:0] data = 0;
        logic [95:0] status = 0;
        for (int link = 0; link < 12; link++) begin
          logic [63:0] word = rel.junk ^ {link[7:0], 56'd0};
          if (w == 0) word[15:0] = rel.row.header[link];
          else if (w <= 8)
            for (int m = 0; m < 6; m++) word[10*m+:10] = rel.row.tower[link][6*(w-1)+m];
          else word[31:0] = rel.row.crc[link];
          data[64*link+:64] = word;
          status[8*link+:8] = {1'b0, rel.row.status[link][6:0]};
        end
        any_aligned = 1;
        aligned_valid  <= 1;
        aligned_index  <= w[3:0];
        aligned_data   <= data;
        aligned_bunch  <= rel.bunch[11:0];
        aligned_seq    <= rel.seq[9:0];
        aligned_status <= (w == 9) ? status : 96'($urandom());
        // a disabled strip link releases zero words and status 0
        for (int link = 0; link < 10; link++) begin
          logic [63:0] word = rel.junk ^ {8'(link + 12), 56'd0};
          if (w == 0) word[15:0] = rel.strip_row.header[link];
          else if (w <= 8) word = rel.strip_row.strips[link][w-1];
          else word[31:0] = rel.strip_row.crc[link];
          if (!model.strip_links[link]) word = 64'd0;
          aligned_strip_data[64*link+:64] <= word;
          aligned_strip_status[8*link+:8] <= (w == 9 || !model.strip_links[link]) ?
              {1'b0, rel.strip_row.status[link][6:0]} : 8'($urandom());
        end
      end
      if (offset == 12) begin
        logic [575:0] enable = 0;
        logic [159:0] strip_enable = 0;
        for (int link = 0; link < 12; link++) enable[48*link+:48] = rel.row.enable[link];
        any_row = 1;
        row_valid       <= 1;
        row_zeroed      <= rel.zeroed;
        row_enable      <= enable;
        row_map_version <= rel.row.version;
        for (int link = 0; link < 10; link++)
        strip_enable[16*link+:16] = rel.strip_row.enable[link];
        strip_row_valid       <= 1;
        strip_row_zeroed      <= rel.strip_zeroed;
        strip_row_enable      <= strip_enable;
        strip_row_map_version <= rel.strip_row.version;
        model.tower_rows[rel.crossing] = rel.row;
        model.strip_rows[rel.crossing] = rel.strip_row;
        strip_written_upto = rel.crossing;
      end
      if (offset == 43) jet_written_upto = rel.crossing;
      if (offset >= 34 && offset <= 43) begin
        any_result = 1;
        result_valid <= 1;
        result_sof   <= (offset == 34);
        result_data  <= model.result_rows[rel.crossing][offset-34];
        result_seq   <= rel.seq[9:0];
        jet_valid    <= 1;
        jet_sof      <= (offset == 34);
        if (offset - 34 < 6) jet_data <= model.jet_rows[rel.crossing][offset-34];
        else if (offset == 43) jet_data <= {32'd0, $urandom()};
        else jet_data <= 64'd0;
      end
    end
    if (!any_aligned) aligned_valid <= 0;
    if (!any_row) begin
      row_valid       <= 0;
      strip_row_valid <= 0;
    end
    if (!any_result) begin
      result_valid <= 0;
      result_sof   <= 0;
      jet_valid    <= 0;
      jet_sof      <= 0;
    end
    while (releases.size() > 0 && next_cycle > releases[0].release_cycle + 43)
    void'(releases.pop_front());
  endfunction

  function automatic void check_event();
    bit [63:0] expected[$];
    ro_event ev;
    if (model.queue.size() == 0) begin
      fail($sformatf("event of %0d words with no accept waiting", words_seen.size()));
      return;
    end
    ev = model.queue[0];
    model.expected_words(ev, expected);
    if (expected.size() != words_seen.size() && $test$plusargs("dump"))
      foreach (words_seen[i])
      $display(
          "  word %0d seen %016h expected %016h",
          i,
          words_seen[i],
          i < expected.size() ? expected[i] : 64'hx
      );
    if (expected.size() != words_seen.size())
      fail($sformatf(
           "event %0d (crossing %0d, offsets %0d/%0d, slices %0d/%0d): expected %0d words, seen %0d",
           ev.event_number,
           ev.crossing,
           ev.tower_offset,
           ev.result_offset,
           ev.ntower,
           ev.nresult,
           expected.size(),
           words_seen.size()
           ));
    for (int i = 0; i < expected.size() && i < words_seen.size(); i++) begin
      if (expected[i] !== words_seen[i]) begin
        fail($sformatf(
             "event %0d (crossing %0d, offsets %0d/%0d, slices %0d/%0d) word %0d: expected %016h, seen %016h",
             ev.event_number,
             ev.crossing,
             ev.tower_offset,
             ev.result_offset,
             ev.ntower,
             ev.nresult,
             i,
             expected[i],
             words_seen[i]
             ));
        break;
      end
    end
    if (ev.truncated && !busy_at_strobe[ev.crossing])
      fail($sformatf("event %0d truncated though busy was low at its strobe", ev.event_number));
    if (ev.side_only_empty) side_empty_events++;
    events_seen++;
  endfunction

  // one iteration per clock: observe cycle `cycle`, then drive cycle + 1
  always @(posedge clk) begin
    if (rst_n && !resetting) begin
      if (margin_short !== margin_expected)
        fail($sformatf(
             "margin_short %0b, expected %0b (tower free %0d, result free %0d, queued %0d)",
             margin_short,
             margin_expected,
             model.tower_free,
             model.result_free,
             model.queue.size()
             ));

      // busy from the state at the end of the previous cycle
      if (busy !== busy_expected)
        fail($sformatf(
             "busy %0b, expected %0b (tower free %0d, result free %0d, queued %0d)",
             busy,
             busy_expected,
             model.tower_free,
             model.result_free,
             model.queue.size()
             ));

      // stream rules
      if (hold_valid && (!tvalid || tdata !== hold_data || tlast !== hold_last))
        fail("tdata or tlast changed, or tvalid dropped, before tready");
      hold_valid = tvalid && !tready;
      hold_data  = tdata;
      hold_last  = tlast;
      if (model.queue.size() > 0) begin
        waiting_cycles++;
        if (tready) ready_waiting_cycles++;
      end

      // jet copies the bench owes to the accept answered in this cycle
      if (bench_jet_copies && acc_resp_valid && acc_resp_keep && responded != null) begin
        for (int k = 0; k < responded.njet; k++) begin
          jet_copy_t copy;
          copy.slot        = acc_resp_slot;
          copy.index       = k;
          copy.crossing    = responded.crossing - responded.result_offset + k;
          copy.epoch_start = responded.epoch_start;
          copy.not_before  = cycle + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 300) : 0);
          jet_copies_due.push_back(copy);
        end
      end
      // and strip copies
      if (bench_strip_copies && acc_resp_valid && acc_resp_keep && responded != null) begin
        for (int k = 0; k < responded.nstrip; k++) begin
          jet_copy_t copy;
          copy.slot        = acc_resp_slot;
          copy.index       = k;
          copy.crossing    = responded.crossing - responded.tower_offset + k;
          copy.epoch_start = responded.epoch_start;
          copy.not_before  = cycle + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 300) : 0);
          strip_copies_due.push_back(copy);
        end
      end
      responded = null;
      if (bench_scopy_valid && !scopy_valid) strip_copies_held++;

      // decision in P0 + 8 sees trailers up to the previous cycle
      if (acc_valid !== pending_accepts.exists(cycle)) fail("accept decision not in P0 + 8");
      if (pending_accepts.exists(cycle)) begin
        ro_event ev;
        ev               = pending_accepts[cycle];
        ev.ntower        = active_ntower;
        ev.nresult       = active_nresult;
        ev.njet          = active_njet;
        ev.nstrip        = active_nstrip;
        ev.nside         = active_nside;
        ev.tower_offset  = active_toffset;
        ev.result_offset = active_roffset;
        ev.decided       = cycle;
        if (acc_event !== ev.event_number[23:0] || acc_bunch !== ev.bunch[11:0] ||
            acc_ntower !== ev.ntower[2:0] || acc_nresult !== ev.nresult[2:0] ||
            acc_njet !== ev.njet[2:0] || acc_nstrip !== ev.nstrip[2:0] ||
            acc_nside !== ev.nside[2:0])
          fail($sformatf(
               "accept record of event %0d: seen event %0d bunch %0d slices %0d/%0d/%0d/%0d",
               ev.event_number,
               acc_event,
               acc_bunch,
               acc_ntower,
               acc_nresult,
               acc_njet,
               acc_nstrip
               ));
        if (model.queue.size() < `BCP_EVQ_DEPTH && model.tower_free >= ev.ntower + ev.nstrip &&
            model.result_free >= ev.nresult && model.result_free < ev.nresult + ev.njet)
          jet_truncations++;
        if (model.queue.size() < `BCP_EVQ_DEPTH && model.tower_free >= ev.ntower + ev.nstrip &&
            model.result_free >= ev.nresult + ev.njet &&
            model.result_free < ev.nresult + ev.njet + ev.nside)
          side_truncations++;
        if (ev.nside > 0 && ev.crossing - ev.result_offset + ev.nside - 1 > last_side_row)
          side_deferred_events++;
        model.decide(ev);
        responded = ev;
        if (ev.truncated)
          $display(
              "cycle %0d: event %0d of crossing %0d truncated, slices %0d/%0d, busy at strobe %0b, busy events %0d, accepts in busy %0d",
              cycle,
              ev.event_number,
              ev.crossing,
              ev.ntower,
              ev.nresult,
              busy_at_strobe[ev.crossing],
              busy_events_now,
              accepts_since_busy
          );
        pending_accepts.delete(cycle);
      end

      if (tvalid && tready) begin
        transfers++;
        words_seen.push_back(tdata);
        if (tlast) begin
          check_event();
          model.trailer_left();
          words_seen.delete();
        end
      end

      // settings written or committed in the previous cycle are in force in this one
      if (busy_events_pending >= 0) busy_events_now = busy_events_pending;
      if (shadow_ntower_pending >= 0) shadow_ntower = shadow_ntower_pending;
      if (shadow_nresult_pending >= 0) shadow_nresult = shadow_nresult_pending;
      if (shadow_njet_pending >= 0) shadow_njet = shadow_njet_pending;
      if (shadow_nstrip_pending >= 0) shadow_nstrip = shadow_nstrip_pending;
      if (shadow_nside_pending >= 0) shadow_nside = shadow_nside_pending;
      if (commit_seen) begin
        active_nside   = shadow_nside;
        active_nstrip  = shadow_nstrip;
        active_ntower  = shadow_ntower;
        active_nresult = shadow_nresult;
        active_njet    = shadow_njet;
        active_toffset = shadow_toffset;
        active_roffset = shadow_roffset;
      end
      busy_events_pending = -1;
      shadow_ntower_pending = -1;
      shadow_nresult_pending = -1;
      shadow_njet_pending = -1;
      shadow_nstrip_pending = -1;
      shadow_nside_pending = -1;
      commit_seen = xing_valid && xing_commit;
      if (reg_write && |reg_sel) begin
        case ({
          reg_addr, 2'b00
        })
          `BCP_ADDR_RO_BUSY_EVENTS:
          if (reg_wdata >= 1 && reg_wdata <= 15) busy_events_pending = reg_wdata;
          `BCP_ADDR_RO_TOWER_SLICES:
          if (reg_wdata >= 1 && reg_wdata <= 5) shadow_ntower_pending = reg_wdata;
          `BCP_ADDR_RO_RESULT_SLICES:
          if (reg_wdata >= 1 && reg_wdata <= 5) shadow_nresult_pending = reg_wdata;
          `BCP_ADDR_RO_JET_SLICES: if (reg_wdata <= 5) shadow_njet_pending = reg_wdata;
          `BCP_ADDR_RO_FINE_SLICES: if (reg_wdata <= 5) shadow_nstrip_pending = reg_wdata;
          `BCP_ADDR_RO_SIDE_SLICES: if (reg_wdata <= 5) shadow_nside_pending = reg_wdata;
          `BCP_ADDR_RO_TOWER_OFFSET: shadow_toffset = reg_wdata[7:0];
          `BCP_ADDR_RO_RESULT_OFFSET: shadow_roffset = reg_wdata[7:0];
          default: ;
        endcase
      end
      margin_expected = model.busy(
        busy_events_now,
        shadow_groups() > active_groups() ? shadow_groups() : active_groups(),
        shadow_entries() > active_entries() ? shadow_entries() : active_entries()
      );
      busy_expected = commit_armed ? margin_expected :
          model.busy(busy_events_now, active_groups(), active_entries());
      if (margin_expected && !busy_expected) margin_only_cycles++;
      if (margin_expected && (shadow_groups() > active_groups() || shadow_entries() > active_entries()))
        margin_larger_shadow_cycles++;
      if (margin_expected && (shadow_groups() < active_groups() || shadow_entries() < active_entries()))
        margin_smaller_shadow_cycles++;
      if (busy_expected && !commit_armed && !model.busy(
              busy_events_now, active_groups(), active_nresult
          ))
        jet_busy_cycles++;
      if (busy_expected && !commit_armed && !model.busy(
              busy_events_now, active_groups(), active_nresult + active_njet
          ))
        side_busy_cycles++;
      if (busy_expected && commit_armed && shadow_nstrip > active_nstrip && !model.busy(
              busy_events_now,
              shadow_ntower > active_ntower ? shadow_ntower : active_ntower,
              shadow_entries() > active_entries() ? shadow_entries() : active_entries()
          ))
        armed_strip_busy_cycles++;
    end else if (!rst_n) begin
      if (tvalid) fail("tvalid high in reset");
      if (!busy) fail("busy low in reset");
      busy_expected   = 0;
      margin_expected = 0;
    end

    // next cycle
    cycle++;
    if (rst_n && !resetting) begin
      longint next_phase;
      next_phase = cycle - epoch_cycle;
      if (next_phase >= 0 && next_phase % 10 == 0 && crossing - epoch_start < crossings_to_run) begin
        start_crossing();
      end else if (next_phase >= 0 && next_phase % 10 == 6 && crossing - epoch_start < crossings_to_run) begin
        xing_valid  <= 1;
        xing_commit <= (crossing == commit_target);
        crossing_recorded();
      end else begin
        xing_valid  <= 0;
        xing_commit <= 0;
      end
      // an ARM handshake in this cycle is checked against the margin of this cycle
      if (arm_request && !writing_shadow && !commit_busy()) begin
        if (margin_expected) begin
          arms_refused++;
        end else begin
          arms_taken++;
          arm_request   = 0;
          commit_target = crossing + 2;
          armed_since   = cycle + 1;
        end
      end
      commit_armed <= (commit_target >= 0) && (cycle >= armed_since) &&
                      (cycle <= epoch_cycle + 10 * (commit_target - epoch_start) + 6);
      drive_releases(cycle);
      if (bench_jet_copies) drive_jet_copy();
      if (bench_strip_copies) drive_strip_copy();
    end else begin
      bench_jcopy_valid <= 0;
      bench_scopy_valid <= 0;
      jet_valid         <= 0;
      jet_sof           <= 0;
      xing_valid        <= 0;
      aligned_valid     <= 0;
      row_valid         <= 0;
      strip_row_valid   <= 0;
      result_valid      <= 0;
      result_sof        <= 0;
      side_valid        <= 0;
      side_sof          <= 0;
      commit_armed      <= 0;
    end

    // readout consumer
    if (stall_left > 0) begin
      stall_left--;
      tready <= 0;
    end else if (stall_percent > 0 && $urandom_range(0, 999) < stall_percent) begin
      stall_left = $urandom_range(50, 400);
      tready <= 0;
    end else begin
      tready <= ($urandom_range(0, 99) >= ready_drop_percent);
    end
  end

  function void crossing_recorded();
    crossing++;
  endfunction

  // The bench copies jet slices in place of the pipeline: a slice once its
  // crossing's result row is written, in any order, often in the cycle of a
  // tower or result copy, and one in four up to 300 cycles later.
  function automatic void drive_jet_copy();
    int ready[$];
    bench_jcopy_valid <= 0;
    foreach (jet_copies_due[i])
    if (jet_copies_due[i].crossing <= jet_written_upto && jet_copies_due[i].not_before <= cycle)
      ready.push_back(i);
    if (ready.size() > 0 && $urandom_range(0, 2) != 0) begin
      int pick = ready[$urandom_range(0, ready.size()-1)];
      jet_copy_t copy = jet_copies_due[pick];
      bit empty = (copy.crossing < copy.epoch_start) || !model.jet_rows.exists(copy.crossing);
      bench_jcopy_valid <= 1;
      bench_jcopy_slot  <= copy.slot[5:0];
      bench_jcopy_index <= copy.index[2:0];
      bench_jcopy_empty <= empty;
      for (int w = 0; w < 6; w++)
      bench_jcopy_data[64*w+:64] <= empty ? {$urandom(), $urandom()} : model.jet_rows[copy.crossing][w];
      jet_copies_due.delete(pick);
    end
  endfunction

  // The bench copies strip slices in place of the pipeline, in the same
  // manner as jet slices, once the crossing's strip row is written.
  function automatic void drive_strip_copy();
    int ready[$];
    if (bench_scopy_valid && !scopy_valid) return;
    bench_scopy_valid <= 0;
    foreach (strip_copies_due[i])
    if (strip_copies_due[i].crossing <= strip_written_upto && strip_copies_due[i].not_before <= cycle)
      ready.push_back(i);
    if (ready.size() > 0 && $urandom_range(0, 2) != 0) begin
      int pick = ready[$urandom_range(0, ready.size()-1)];
      jet_copy_t copy = strip_copies_due[pick];
      bit empty = (copy.crossing < copy.epoch_start) || !model.strip_rows.exists(copy.crossing);
      logic [`BCP_STRIP_SLICE_BITS-1:0] data;
      for (int w = 0; w < 100; w++) data[64*w+:64] = {$urandom(), $urandom()};
      if (!empty) begin
        ro_strip_row row = model.strip_rows[copy.crossing];
        for (int link = 0; link < 10; link++) begin
          data[640*link+:64] = {32'd0, row.enable[link], row.header[link]};
          for (int w = 0; w < 8; w++) data[640*link+64*(w+1)+:64] = row.strips[link][w];
          data[640*link+576+:64] = {4'd0, row.version, row.bunch, row.status[link], row.crc[link]};
        end
      end
      bench_scopy_valid <= 1;
      bench_scopy_slot  <= copy.slot[5:0];
      bench_scopy_index <= copy.index[2:0];
      bench_scopy_empty <= empty;
      bench_scopy_data  <= data;
      strip_copies_due.delete(pick);
    end
  endfunction

  function int active_groups();
    return active_ntower + active_nstrip;
  endfunction

  function int shadow_groups();
    return shadow_ntower + shadow_nstrip;
  endfunction

  function int active_entries();
    return active_nresult + active_njet + active_nside;
  endfunction

  function int shadow_entries();
    return shadow_nresult + shadow_njet + shadow_nside;
  endfunction

  initial begin
    bit     [31:0] rdata;
    bit            err;
    longint        watchdog;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    model = new();
    model.reset();
    crossings_to_run       = 2000;
    accept_permille        = 200;
    min_spacing            = 1;
    ready_drop_percent     = 20;
    stall_percent          = 0;
    obey_busy              = 1;
    latency                = $urandom_range(8, 255);
    latency_change_percent = 0;
    tower_offset           = $urandom_range(0, 255);
    result_offset          = $urandom_range(0, 255);
    tower_slices           = $urandom_range(1, 5);
    result_slices          = $urandom_range(1, 5);
    jet_slices             = $urandom_range(0, 5);
    strip_slices           = 0;
    strips                 = $test$plusargs("strips");
    if (strips) strip_slices = $urandom_range(1, 5);
    model.strip_links = 10'h3ff;
    if ($urandom_range(0, 1) == 1) model.strip_links = 10'($urandom());
    expect_jet_truncation = 0;
    expect_jet_busy       = 0;
    busy_events           = $urandom_range(1, 4);
    reset_at_event        = -1;
    commit_every          = 0;
    expect_no_loss        = 1;
    keep_busy_events      = 0;
    model.enable_mode     = $urandom_range(0, 3);
    side_state            = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    sides                 = $test$plusargs("sides");
    side_slices           = sides ? 1 + int'(side_random() % result_slices) : 0;
    void'($value$plusargs("side_delay=%d", side_delay));
    void'($value$plusargs("side_delay_percent=%d", side_delay_percent));
    side_extremes = $test$plusargs("side_extremes");
    case (test_name)
      "acceptance": begin
        crossings_to_run  = 40000;
        accept_permille   = 27;
        min_spacing       = 4;
        obey_busy         = 0;
        expect_no_loss    = 0;
        latency           = 40;
        tower_offset      = 1;
        result_offset     = 2;
        tower_slices      = 3;
        result_slices     = 5;
        jet_slices        = 0;
        busy_events       = 2;
        model.enable_mode = 0;
      end
      "wrap": begin
        crossings_to_run = 3000;
        accept_permille  = 300;
        tower_offset     = ($urandom_range(0, 1) == 1) ? 255 : 0;
        result_offset    = (tower_offset == 255) ? 0 : 255;
        tower_slices     = ($urandom_range(0, 1) == 1) ? 5 : 1;
        result_slices    = 6 - tower_slices;
        latency          = ($urandom_range(0, 1) == 1) ? 255 : 8;
      end
      "every": begin
        accept_permille  = 1000;
        obey_busy        = 0;
        expect_no_loss   = 0;
        crossings_to_run = 1500;
      end
      "burst": begin
        accept_permille    = 1000;
        min_spacing        = 4;
        tower_slices       = 5;
        result_slices      = 5;
        ready_drop_percent = 50;
      end
      "commit": begin
        commit_every       = 23;
        accept_permille    = 600;
        obey_busy          = 1;
        ready_drop_percent = 60;
      end
      "margin": begin
        commit_every       = 7;
        accept_permille    = 700;
        obey_busy          = 1;
        ready_drop_percent = 85;
        crossings_to_run   = 3000;
        keep_busy_events   = 1;
      end
      "armed": begin
        commit_every       = 5;
        accept_permille    = 700;
        obey_busy          = 1;
        ready_drop_percent = 85;
        crossings_to_run   = 3000;
        keep_busy_events   = 1;
        toggle_fine_slices = 1;
        tower_slices       = 3;
        strip_slices       = 0;
        result_slices      = 1;
        jet_slices         = 0;
        busy_events        = 2;
        ready_drop_percent = 50;
        model.enable_mode  = 2;
      end
      "gaps": begin
        latency_change_percent = 4;
        accept_permille = 300;
      end
      "stall": begin
        stall_percent   = 8;
        obey_busy       = 0;
        expect_no_loss  = 0;
        accept_permille = 300;
      end
      "reset": begin
        reset_at_event  = $urandom_range(5, 30);
        accept_permille = 300;
      end
      default: ;
    endcase
    void'($value$plusargs("tower_offset=%d", tower_offset));
    void'($value$plusargs("result_offset=%d", result_offset));
    void'($value$plusargs("tower_slices=%d", tower_slices));
    void'($value$plusargs("result_slices=%d", result_slices));
    void'($value$plusargs("jet_slices=%d", jet_slices));
    void'($value$plusargs("strip_slices=%d", strip_slices));
    void'($value$plusargs("side_slices=%d", side_slices));
    if (side_slices > result_slices) side_slices = result_slices;
    void'($value$plusargs("strip_links=%h", model.strip_links));
    if ($test$plusargs("bench_strip_copies")) bench_strip_copies = 1;
    if ($test$plusargs("expect_armed_strip_busy")) expect_armed_strip_busy = 1;
    if ($test$plusargs("expect_no_lost")) expect_no_lost = 1;
    if ($test$plusargs("expect_jet_truncation")) expect_jet_truncation = 1;
    if ($test$plusargs("expect_jet_busy")) expect_jet_busy = 1;
    if ($test$plusargs("bench_jet_copies")) bench_jet_copies = 1;
    void'($value$plusargs("latency=%d", latency));
    void'($value$plusargs("crossings=%d", crossings_to_run));
    void'($value$plusargs("busy_events=%d", busy_events));
    $display(
        "test %s seed %0d: offsets %0d/%0d slices %0d/%0d/%0d/%0d latency %0d busy events %0d enables %0d strip links %03h",
        test_name, seed, tower_offset, result_offset, tower_slices, result_slices, jet_slices,
        strip_slices, latency, busy_events, model.enable_mode, model.strip_links);


    resetting = 1;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    begin_epoch();

    // register checks
    reg_read_check(`BCP_ADDR_RO_PIPE_STATUS, 32'h00110000, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_STATUS, 32'h01004000, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_BUSY_EVENTS, 2, 32'hffffffff);
    reg_write_check(`BCP_ADDR_RO_TOWER_SLICES, 0, 1);
    reg_write_check(`BCP_ADDR_RO_TOWER_SLICES, 6, 1);
    reg_write_check(`BCP_ADDR_RO_RESULT_SLICES, 32'h101, 1);
    reg_write_check(`BCP_ADDR_RO_BUSY_EVENTS, 0, 1);
    reg_write_check(`BCP_ADDR_RO_BUSY_EVENTS, 16, 1);
    reg_write_check(`BCP_ADDR_RO_PIPE_STATUS, 0, 1);
    reg_write_check(`BCP_ADDR_RO_STATUS, 0, 1);
    reg_read_check(`BCP_ADDR_RO_JET_SLICES, 0, 32'hffffffff);
    reg_write_check(`BCP_ADDR_RO_JET_SLICES, 6, 1);
    reg_write_check(`BCP_ADDR_RO_JET_SLICES, 32'h100, 1);
    reg_write_check(`BCP_ADDR_RO_FINE_SLICES, 6, 1);
    reg_read_check(`BCP_ADDR_RO_SIDE_SLICES, 0, 32'hffffffff);
    reg_write_check(`BCP_ADDR_RO_SIDE_SLICES, 6, 1);
    reg_write_check(`BCP_ADDR_RO_SIDE_PIPE_STATUS, 0, 1);
    reg_write_check(18'h0A120, 0, 1);
    program_settings();
    reg_read_check(`BCP_ADDR_RO_TOWER_SLICES, tower_slices, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_JET_SLICES, jet_slices, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_FINE_SLICES, strip_slices, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_SIDE_SLICES, side_slices, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_RESULT_OFFSET, result_offset, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_BUSY_EVENTS, busy_events, 32'hffffffff);
    start_traffic();
    if (commit_every > 0)
      fork
        shadow_writer();
      join_none

    watchdog = 0;
    while (!(crossing - epoch_start >= crossings_to_run && model.queue.size() == 0 && pending_accepts.size() == 0
             && side_queue.size() == 0)) begin
      @(posedge clk);
      watchdog++;
      if (watchdog > 10 * crossings_to_run + 200_000 && model.queue.size() > 0)
        $display(
            "oldest waiting: event %0d of crossing %0d decided in cycle %0d; formatter state %0d",
            model.queue[0].event_number,
            model.queue[0].crossing,
            model.queue[0].decided,
            u_derand.state_reg
        );
      if (watchdog > 10 * crossings_to_run + 200_000)
        $fatal(
            1,
            "watchdog: %0d events still queued, crossing %0d of %0d, %0d accepts waiting",
            model.queue.size(),
            crossing - epoch_start,
            crossings_to_run,
            pending_accepts.size()
        );
      if (reset_at_event >= 0 && events_seen >= reset_at_event && words_seen.size() > 2 && !resetting) begin
        mid_event_reset();
        reset_at_event = -1;
      end
    end
    repeat (20) @(posedge clk);

    // counters against the model
    reg_read_check(`BCP_ADDR_RO_EVENTS, events_since_clear(), 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_TRUNCATED, model.truncated, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_LOST, model.lost, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_STATUS, 32'h01004000, 32'h7fffffff);
    reg_read_check(`BCP_ADDR_RO_PIPE_STATUS, {
                   1'b0,
                   3'(active_nstrip),
                   1'b0,
                   3'(active_njet),
                   1'b0,
                   3'(active_nresult),
                   1'b0,
                   3'(active_ntower),
                   8'(active_roffset),
                   8'(active_toffset)
                   }, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_SIDE_PIPE_STATUS, active_nside, 32'hffffffff);
    reg_write_check(`BCP_ADDR_RO_CLEAR, 0, 0);
    reg_read_check(`BCP_ADDR_RO_EVENTS, 0, 32'hffffffff);
    reg_read_check(`BCP_ADDR_RO_LOST, 0, 32'hffffffff);

    if (expect_no_loss && (model.truncated != 0 || model.lost != 0))
      fail($sformatf(
           "%0d truncated and %0d lost with a source that obeys busy", model.truncated, model.lost
           ));
    $display("accepts %0d, events %0d, truncated %0d, lost %0d", model.accepts, events_seen,
             model.truncated, model.lost);
    $display(
        "truncated for want of result entries for the jet slices %0d; busy for that reason %0d cycles",
        jet_truncations, jet_busy_cycles);
    if (expect_jet_truncation && jet_truncations == 0)
      fail("no accept was truncated for want of result entries for its jet slices");
    if (expect_jet_busy && jet_busy_cycles == 0)
      fail("busy never rose for want of result entries for the jet slices");
    $display(
        "busy while armed for the shadow FINE_SLICES alone %0d cycles; strip copies held back %0d",
        armed_strip_busy_cycles, strip_copies_held);
    if (expect_armed_strip_busy && armed_strip_busy_cycles == 0)
      fail("busy never rose while armed for want of the shadow strip slices");
    if (expect_no_lost && model.lost != 0) fail($sformatf("%0d accepts lost", model.lost));
    $display(
        "side: %0d frames dropped, %0d events with a side slice waiting at the accept, %0d with an empty side slice only, truncated for the side slices %0d, busy for them %0d cycles",
        side_drops, side_deferred_events, side_empty_events, side_truncations, side_busy_cycles);
    if ($test$plusargs("expect_side_truncation") && side_truncations == 0)
      fail("no accept was truncated for want of result entries for its side slices");
    if ($test$plusargs("expect_side_busy") && side_busy_cycles == 0)
      fail("busy never rose for want of result entries for the side slices");
    if ($test$plusargs("expect_side_deferred") && side_deferred_events == 0)
      fail("no accept waited for a side row");
    if ($test$plusargs("expect_side_empty") && side_empty_events == 0)
      fail("no event had header bit 44 set by an empty side slice alone");
    $display(
        "arms %0d taken, %0d refused; margin short cycles: %0d with busy low, %0d with a larger shadow, %0d with a smaller shadow",
        arms_taken, arms_refused, margin_only_cycles, margin_larger_shadow_cycles,
        margin_smaller_shadow_cycles);
    if (test_name == "margin" && (arms_taken == 0 || arms_refused == 0 || margin_only_cycles == 0
        || margin_larger_shadow_cycles == 0 || margin_smaller_shadow_cycles == 0))
      fail(
          "margin test did not reach ARM taken and refused and the margin with a larger and a smaller shadow");
    $display("port: %0d transfers in %0d cycles with events waiting (%0d with tready high)",
             transfers, waiting_cycles, ready_waiting_cycles);
    $display(
        "utilization %0.3f of waiting cycles, %0.3f of waiting cycles with tready; truncated fraction %0.4f",
        real'(transfers) / real'(waiting_cycles > 0 ? waiting_cycles : 1),
        real'(transfers) / real'(ready_waiting_cycles > 0 ? ready_waiting_cycles : 1),
        real'(model.truncated) / real'(model.accepts > 0 ? model.accepts : 1));
    if (events_seen == 0) fail("no events seen");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  int events_base = 0;
  function int events_since_clear();
    return events_seen - events_base;
  endfunction

  function void begin_epoch();
    epoch_cycle = cycle + 2000;
    epoch_start = crossing;
    last_accept = crossing - 100;
    last_release = -1000;
    event_counter = 0;
    commit_target = -1;
    arm_request = 0;
    active_ntower = 1;
    active_nresult = 1;
    active_njet = 0;
    active_toffset = 0;
    active_roffset = 0;
    shadow_ntower = 1;
    shadow_nresult = 1;
    shadow_njet = 0;
    active_nstrip = 0;
    shadow_nstrip = 0;
    active_nside = 0;
    shadow_nside = 0;
    shadow_nside_pending = -1;
    last_side_row = epoch_start - 1;
    shadow_toffset = 0;
    shadow_roffset = 0;
    busy_events_now = 2;
    busy_expected = 0;
    margin_expected = 0;
    commit_seen = 0;
    busy_events_pending = -1;
    shadow_ntower_pending = -1;
    shadow_nresult_pending = -1;
    shadow_njet_pending = -1;
    shadow_nstrip_pending = -1;
    responded = null;
    jet_copies_due.delete();
    jet_written_upto = epoch_start - 1;
    strip_copies_due.delete();
    strip_written_upto = epoch_start - 1;
    resetting = 0;
  endfunction

  // from ARM to the target record; shadow writes wait for it to end
  function bit commit_busy();
    return commit_target >= 0 && cycle <= epoch_cycle + 10 * (commit_target - epoch_start) + 6;
  endfunction

  // commit the programmed settings on the first crossing
  task automatic start_traffic();
    commit_target = epoch_start;
    armed_since   = epoch_cycle - 20;
  endtask

  // new shadow settings between commits, so each commit changes what busy must cover
  task automatic shadow_writer();
    forever begin
      @(posedge clk);
      if (!resetting && !commit_busy() && crossing > commit_target + 1 &&
          (crossing - epoch_start) % commit_every == 3) begin
        writing_shadow = 1;
        reg_write_check(`BCP_ADDR_RO_TOWER_SLICES, $urandom_range(1, 5), 0);
        if (sides) begin
          int count = 1 + int'(side_random() % 5);
          reg_write_check(`BCP_ADDR_RO_RESULT_SLICES, count, 0);
          reg_write_check(`BCP_ADDR_RO_SIDE_SLICES, int'(side_random() % (count + 1)), 0);
        end else begin
          reg_write_check(`BCP_ADDR_RO_RESULT_SLICES, $urandom_range(1, 5), 0);
        end
        reg_write_check(`BCP_ADDR_RO_JET_SLICES, $urandom_range(0, 5), 0);
        if (toggle_fine_slices) begin
          reg_write_check(`BCP_ADDR_RO_TOWER_SLICES, 3, 0);
          reg_write_check(`BCP_ADDR_RO_RESULT_SLICES, 1, 0);
          reg_write_check(`BCP_ADDR_RO_JET_SLICES, 0, 0);
          reg_write_check(`BCP_ADDR_RO_FINE_SLICES, (active_nstrip == 0) ? 5 : 0, 0);
        end else if (strips) begin
          reg_write_check(`BCP_ADDR_RO_FINE_SLICES, $urandom_range(0, 5), 0);
        end
        reg_write_check(`BCP_ADDR_RO_TOWER_OFFSET, $urandom_range(0, 255), 0);
        reg_write_check(`BCP_ADDR_RO_RESULT_OFFSET, $urandom_range(0, 255), 0);
        if (!keep_busy_events && $urandom_range(0, 3) == 0)
          reg_write_check(`BCP_ADDR_RO_BUSY_EVENTS, $urandom_range(1, 3), 0);
        writing_shadow = 0;
        repeat (20) @(posedge clk);
      end
    end
  endtask

  task automatic mid_event_reset();
    int length = $urandom_range(1, 6);
    $display("reset in mid-event after %0d words of event %0d", words_seen.size(), events_seen);
    resetting = 1;
    rst_n <= 0;
    repeat (length) @(posedge clk);
    rst_n <= 1;
    words_seen.delete();
    hold_valid = 0;
    model.reset();
    pending_accepts.delete();
    releases.delete();
    side_queue.delete();
    events_base = events_seen;
    model.truncated = 0;
    model.lost = 0;
    begin_epoch();
    epoch_cycle = cycle + 30;
    @(posedge clk);
    if (busy) fail("busy high in the first cycle after reset");
    program_settings();
    start_traffic();
  endtask

endmodule
