`include "bcp_defines.vh"

interface tower_map_if (
    input logic clk
);
  logic                                     rst_n = 1'b0;

  logic                                     s_valid = 1'b0;
  logic            [ `BCP_WORD_INDEX_W-1:0] s_index = '0;
  logic            [ `BCP_LINKS_DATA_W-1:0] s_data = '0;
  logic            [      `BCP_BUNCH_W-1:0] s_bunch = '0;
  logic            [        `BCP_SEQ_W-1:0] s_seq = '0;
  logic                                     s_token = 1'b0;
  logic            [       `BCP_LSTS_W-1:0] s_status = '0;

  logic                                     m_row_valid;
  logic            [    `BCP_NUM_LINKS-1:0] m_row_zeroed;
  logic            [    `BCP_NUM_SLOTS-1:0] m_row_enable;
  logic            [`BCP_MAP_VERSION_W-1:0] m_row_map_version;
  logic                                     m_image_valid;
  logic            [      `BCP_IMAGE_W-1:0] m_image_towers;
  logic            [      `BCP_NUM_POS-1:0] m_image_link_err;
  logic            [      `BCP_NUM_POS-1:0] m_image_live;
  logic            [      `BCP_BUNCH_W-1:0] m_image_bunch;
  logic            [        `BCP_SEQ_W-1:0] m_image_seq;
  logic                                     m_image_token;
  logic            [    `BCP_NUM_LINKS-1:0] m_image_zeroed;

  logic            [   `BCP_REG_ADDR_W-1:0] s_reg_addr = '0;
  logic            [   `BCP_REG_DATA_W-1:0] s_reg_wdata = '0;
  logic                                     s_reg_write = 1'b0;
  logic                                     s_reg_read = 1'b0;
  logic                                     s_reg_sel = 1'b0;
  logic            [   `BCP_REG_DATA_W-1:0] m_reg_rdata;
  logic                                     m_reg_ack;
  logic                                     m_reg_err;

  // cycle count as seen right after a rising edge
  longint unsigned                          cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;
endinterface

import tower_map_model_pkg::*;

class tower_map_bench;
  virtual tower_map_if vif;

  typedef struct {
    string codes;
    string zeroed;
  } script_t;

  typedef struct {
    longint unsigned from;
    bit [31:0] value;
  } timed_value_t;

  map_model model;
  crossing row_queue[$];
  crossing image_queue[$];
  timed_value_t version_history[$];
  timed_value_t probation_history[$];

  string test_name;
  int unsigned seed;
  int unsigned num_crossings;
  int unsigned max_gap;
  int unsigned reset_rate;
  int unsigned commit_rate;
  int unsigned skip_rate;

  int errors = 0;
  int rows_checked = 0;
  int images_checked = 0;
  int registers_checked = 0;
  int refusals_seen = 0;
  // checked positions by live flag and by the reason a position is not live
  int live_seen = 0;
  int unfed_seen = 0;
  int masked_seen = 0;
  int zeroed_seen = 0;
  int resets_done = 0;
  int commits_done = 0;
  bit checking = 0;
  bit pending = 0;
  bit register_active = 0;
  bit resetting = 0;
  bit traffic_done = 0;
  int unsigned token_countdown = 0;
  int unsigned next_seq = 0;
  int unsigned next_bunch = 0;
  bit slot_seen[NUM_SLOTS];
  bit position_seen[NUM_POS];
  int zero_checks[$];
  int directed_zeroed[NUM_LINKS][$];

  // image held between pulses
  bit last_image_known = 0;
  logic [`BCP_IMAGE_W-1:0] last_towers;
  logic [`BCP_NUM_POS-1:0] last_link_err;
  logic [`BCP_NUM_POS-1:0] last_live;
  logic [`BCP_BUNCH_W-1:0] last_bunch;
  logic [`BCP_SEQ_W-1:0] last_seq;
  logic last_token;
  logic [`BCP_NUM_LINKS-1:0] last_zeroed;

  function bit [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  function bit [9:0] random_tower();
    int r = $urandom_range(0, 99);
    if (r < 5) return 10'd0;
    if (r < 10) return 10'd1023;
    return $urandom_range(1, 1022);
  endfunction

  function bit [7:0] random_status();
    int r = $urandom_range(0, 99);
    bit [7:0] clean = (8'd1 << PRESENT) | (8'd1 << CRC_OK) | (8'd1 << BCN_OK);
    if (r < 70) return clean;
    if (r < 75) return clean | (8'd1 << RESTART);
    if (r < 80) return (8'd1 << PRESENT) | (8'd1 << BCN_OK);
    if (r < 84) return (8'd1 << PRESENT) | (8'd1 << CRC_OK);
    if (r < 87) return clean | (8'd1 << UNDERFLOW) | (8'd1 << RESTART);
    if (r < 91) return 8'd1 << MISSING;
    if (r < 94) return (8'd1 << DROPPED) | (8'd1 << RESTART);
    if (r < 97) return (8'd1 << MISSING) | (8'd1 << RESTART);
    return $urandom_range(0, 127);
  endfunction

  function crossing new_crossing(bit [7:0] status[NUM_LINKS]);
    crossing x = new();
    for (int i = 0; i < NUM_LINKS; i++) begin
      x.status[i] = status[i];
      for (int w = 0; w < 10; w++) begin
        x.words[w][i] = random_word();
        if (w >= 1 && w <= 8) begin
          for (int t = 0; t < TOWERS; t++) x.words[w][i][t*10+:10] = random_tower();
          if ($urandom_range(0, 3) != 0) x.words[w][i][63:60] = 4'd0;
        end
        if (status[i][MISSING] || status[i][DROPPED]) x.words[w][i] = 64'd0;
      end
    end
    if ($urandom_range(0, 99) < skip_rate) begin
      next_seq += $urandom_range(1, 6);
      next_bunch += $urandom_range(1, 6);
    end
    x.seq   = next_seq % (1 << `BCP_SEQ_W);
    x.bunch = next_bunch % 3564;
    next_seq++;
    next_bunch++;
    return x;
  endfunction

  function crossing random_crossing();
    bit [7:0] status[NUM_LINKS];
    foreach (status[i]) status[i] = random_status();
    return new_crossing(status);
  endfunction

  function crossing clean_crossing();
    bit [7:0] status[NUM_LINKS];
    foreach (status[i]) status[i] = (8'd1 << PRESENT) | (8'd1 << CRC_OK) | (8'd1 << BCN_OK);
    return new_crossing(status);
  endfunction

  function void record(ref timed_value_t history[$], input longint unsigned from,
                       input bit [31:0] value);
    timed_value_t entry;
    entry.from  = from;
    entry.value = value;
    history.push_back(entry);
    while (history.size() > 64) void'(history.pop_front());
  endfunction

  // a read is right when it returns a value the register held at some cycle of the access
  function bit held_during(ref timed_value_t history[$], input longint unsigned first,
                           input longint unsigned last, input bit [31:0] value);
    for (int i = 0; i < history.size(); i++) begin
      if (history[i].from > last) break;
      if (history[i].value != value) continue;
      if (i == history.size() - 1 || history[i+1].from > first) return 1;
    end
    return 0;
  endfunction

  // ------------------------------------------------------------------ inputs

  task drive_idle();
    vif.s_valid  <= 1'b0;
    vif.s_index  <= 4'($urandom_range(0, 15));
    vif.s_data   <= {12{random_word()}};
    vif.s_token  <= 1'($urandom_range(0, 1));
    vif.s_status <= {$urandom, $urandom, $urandom};
  endtask

  task idle_cycles(int unsigned n);
    repeat (n) begin
      drive_idle();
      @(posedge vif.clk);
    end
  endtask

  task apply_reset(int unsigned length);
    longint unsigned start = vif.cyc;
    vif.rst_n <= 1'b0;
    vif.s_valid <= 1'b0;
    vif.s_reg_write <= 1'b0;
    vif.s_reg_read <= 1'b0;
    vif.s_reg_sel <= 1'b0;
    // outputs of the cycle before the reset edge are still checked
    while (row_queue.size() > 0 && row_queue[$].row_due > start + 1) void'(row_queue.pop_back());
    while (image_queue.size() > 0 && image_queue[$].image_due > start + 1)
      void'(image_queue.pop_back());
    repeat (length) @(posedge vif.clk);
    model.reset();
    pending = 0;
    token_countdown = 0;
    record(version_history, start + 1, 0);
    record(probation_history, start + 1, model.read_probation());
    last_image_known = 0;
    vif.rst_n <= 1'b1;
    resets_done++;
  endtask

  // drives one crossing from word 0; returns 0 when a reset cut it short
  task drive_crossing(crossing x, int reset_word);
    longint unsigned start = vif.cyc;
    for (int w = 0; w < 10; w++) begin
      if (w == reset_word) begin
        apply_reset($urandom_range(1, 3));
        return;
      end
      vif.s_valid <= 1'b1;
      vif.s_index <= 4'(w);
      for (int i = 0; i < NUM_LINKS; i++) vif.s_data[i*64+:64] <= x.words[w][i];
      vif.s_bunch <= 12'(x.bunch);
      vif.s_seq   <= 10'(x.seq);
      vif.s_token <= x.token;
      if (w == 9) begin
        for (int i = 0; i < NUM_LINKS; i++) vif.s_status[i*8+:8] <= x.status[i];
      end else begin
        vif.s_status <= {$urandom, $urandom, $urandom};
      end
      if (w == 0 && x.token) begin
        model.commit();
        commits_done++;
        record(version_history, start + 2, model.version);
      end
      if (w == 9) begin
        model.predict(x);
        record(probation_history, start + 10, model.read_probation());
        x.row_due   = start + 11;
        x.image_due = start + 13;
        row_queue.push_back(x);
        image_queue.push_back(x);
        if (x.token) pending = 0;
      end
      @(posedge vif.clk);
    end
    drive_idle();
  endtask

  function int pick_gap();
    if (max_gap == 0 || $urandom_range(0, 99) < 50) return 0;
    return $urandom_range(1, max_gap);
  endfunction

  // token on a crossing once a commit is pending
  function bit take_token();
    if (!pending) return 0;
    if (token_countdown > 0) begin
      token_countdown--;
      return 0;
    end
    return 1;
  endfunction

  task traffic(int unsigned count, bit all_clean);
    crossing x;
    int reset_word;
    for (int n = 0; n < count; n++) begin
      idle_cycles(pick_gap());
      x = all_clean ? clean_crossing() : random_crossing();
      x.token = take_token();
      reset_word = -1;
      if (!register_active && $urandom_range(0, 999) < reset_rate) begin
        resetting  = 1;
        reset_word = $urandom_range(0, 9);
      end
      drive_crossing(x, reset_word);
      resetting = 0;
    end
    idle_cycles(16);
  endtask

  // ------------------------------------------------------------------ register bus

  task reg_access(bit write, int address, bit [31:0] wdata, output bit [31:0] rdata, output bit err,
                  output longint unsigned first, output longint unsigned last);
    int waited = 0;
    while (resetting || !vif.rst_n) @(posedge vif.clk);
    register_active = 1;
    first = vif.cyc;
    vif.s_reg_addr  <= 16'(address >> 2);
    vif.s_reg_wdata <= wdata;
    vif.s_reg_sel   <= 1'b1;
    vif.s_reg_write <= write;
    vif.s_reg_read  <= !write;
    do begin
      @(posedge vif.clk);
      waited++;
      vif.s_reg_write <= 1'b0;
      vif.s_reg_read  <= 1'b0;
    end while (!vif.m_reg_ack && waited < 17);
    last  = vif.cyc;
    rdata = vif.m_reg_rdata;
    err   = vif.m_reg_err;
    if (!vif.m_reg_ack) begin
      $error("register %s at %h: no answer within 16 cycles", write ? "write" : "read", address);
      errors++;
    end
    vif.s_reg_sel   <= 1'b0;
    vif.s_reg_addr  <= 16'($urandom);
    vif.s_reg_wdata <= $urandom;
    register_active = 0;
  endtask

  task reg_write(int address, bit [31:0] data, output bit err);
    bit [31:0] rdata;
    longint unsigned first, last;
    reg_access(1, address, data, rdata, err, first, last);
  endtask

  task check_read(int address, bit [31:0] expected);
    bit [31:0] rdata;
    bit err;
    longint unsigned first, last;
    reg_access(0, address, 0, rdata, err, first, last);
    registers_checked++;
    if (err || rdata != expected) begin
      $error("read %h: expected %h okay, seen %h err %0b", address, expected, rdata, err);
      errors++;
    end
  endtask

  task check_timed_read(int address, ref timed_value_t history[$]);
    bit [31:0] rdata;
    bit err;
    longint unsigned first, last;
    reg_access(0, address, 0, rdata, err, first, last);
    registers_checked++;
    if (err || !held_during(history, first, last, rdata)) begin
      $error("read %h in cycles %0d to %0d: seen %h err %0b, not a value held then", address,
             first, last, rdata, err);
      errors++;
    end
  endtask

  task check_refused(bit write, int address);
    bit [31:0] rdata;
    bit err;
    longint unsigned first, last;
    reg_access(write, address, $urandom, rdata, err, first, last);
    registers_checked++;
    if (!err || rdata != 0) begin
      $error("%s %h: expected SLVERR with zero data, seen err %0b data %h",
             write ? "write" : "read", address, err, rdata);
      errors++;
    end
  endtask

  // SLOT write checked against the model; expect_refused < 0 leaves it to the model alone
  task write_slot(int slot, bit [31:0] data, int expect_refused = -1);
    bit err;
    bit predicted = model.write_slot(slot, data);
    reg_write(ADDR_SLOT + 4 * slot, data, err);
    registers_checked++;
    if (expect_refused >= 0 && predicted != expect_refused) begin
      $error("model: slot %0d write %h refused %0b, the directed case expects %0d", slot, data,
             predicted, expect_refused);
      errors++;
    end
    if (err != predicted) begin
      $error("slot %0d write %h: expected refused %0b, seen %0b", slot, data, predicted, err);
      errors++;
    end
    if (err) refusals_seen++;
  endtask

  task write_mask(int k, bit [31:0] data);
    bit err;
    model.write_mask(k, data);
    reg_write(ADDR_MASK + 4 * k, data, err);
    registers_checked++;
    if (err) begin
      $error("mask %0d write %h refused", k, data);
      errors++;
    end
  endtask

  task foreign_request();
    int answers = 0;
    while (resetting || !vif.rst_n) @(posedge vif.clk);
    register_active = 1;
    vif.s_reg_addr  <= 16'($urandom);
    vif.s_reg_wdata <= $urandom;
    vif.s_reg_sel   <= 1'b0;
    if ($urandom_range(0, 1)) vif.s_reg_write <= 1'b1;
    else vif.s_reg_read <= 1'b1;
    repeat (10) begin
      @(posedge vif.clk);
      vif.s_reg_write <= 1'b0;
      vif.s_reg_read  <= 1'b0;
      if (vif.m_reg_ack) answers++;
    end
    if (answers != 0) begin
      $error("request without select answered");
      errors++;
    end
    register_active = 0;
  endtask

  task request_commit();
    pending = 1;
    token_countdown = $urandom_range(0, 3);
    while (pending && !traffic_done) @(posedge vif.clk);
    pending = 0;
  endtask

  // a position no slot feeds, kept clear of the positions a commit test expects to read zero
  function int free_position();
    int pos;
    bit taken;
    for (int tries = 0; tries < 40; tries++) begin
      pos   = $urandom_range(0, NUM_POS - 1);
      taken = model.slot_of_position(pos) >= 0 || pos inside {zero_checks};
      if (!taken) break;
    end
    return pos;
  endfunction

  function bit [31:0] random_slot_fields(bit enable);
    int r = $urandom_range(0, 99);
    if (r < 85) return slot_word_for(enable, $urandom_range(0, NUM_POS - 1));
    return slot_word(
        enable, $urandom_range(0, 31), $urandom_range(0, 15), $urandom_range(0, 1)
    ) | ($urandom & 32'hFFFF_F800);
  endfunction

  task random_register_op();
    int r = $urandom_range(0, 99);
    int slot;
    int k;
    if (r < 30) begin
      write_slot($urandom_range(0, NUM_SLOTS - 1), random_slot_fields($urandom_range(0, 9) < 7));
    end else if (r < 40) begin
      write_slot($urandom_range(0, NUM_SLOTS - 1), random_slot_fields(1'b0));
    end else if (r < 50) begin
      slot = $urandom_range(0, NUM_SLOTS - 1);
      write_slot(slot, slot_word_for(1'b1, free_position()));
    end else if (r < 56) begin
      k = $urandom_range(0, 13);
      write_mask(k, $urandom_range(0, 3) == 0 ? $urandom : ($urandom & $urandom & $urandom));
    end else if (r < 70) begin
      slot = $urandom_range(0, NUM_SLOTS - 1);
      check_read(ADDR_SLOT + 4 * slot, model.read_slot(slot));
    end else if (r < 75) begin
      k = $urandom_range(0, 13);
      check_read(ADDR_MASK + 4 * k, model.read_mask(k));
    end else if (r < 79) begin
      check_timed_read(ADDR_VERSION, version_history);
    end else if (r < 84) begin
      check_timed_read(ADDR_PROBATION, probation_history);
    end else if (r < 87) begin
      foreign_request();
    end else if (r < 92) begin
      refused_access();
    end else if (r < 92 + commit_rate) begin
      request_commit();
    end else begin
      repeat ($urandom_range(1, 12)) @(posedge vif.clk);
    end
  endtask

  task refused_access();
    int unmapped[8] = '{'h04900, 'h04904, 'h04FFC, 'h05038, 'h0503C, 'h050FC, 'h05108, 'h05FFC};
    int r = $urandom_range(0, 9);
    if (r < 2) check_refused(1, ADDR_VERSION);
    else if (r < 4) check_refused(1, ADDR_PROBATION);
    else check_refused($urandom_range(0, 1), unmapped[$urandom_range(0, 7)]);
  endtask

  task register_traffic();
    while (!traffic_done) random_register_op();
  endtask

  // ------------------------------------------------------------------ checking

  task compare_row(crossing x);
    rows_checked++;
    if (vif.m_row_zeroed !== x.zeroed || vif.m_row_enable !== x.enable ||
        vif.m_row_map_version !== x.version) begin
      $error("row seq %0d: expected zeroed %h version %0d, seen zeroed %h version %0d%s", x.seq,
             x.zeroed, x.version, vif.m_row_zeroed, vif.m_row_map_version,
             vif.m_row_enable !== x.enable ? ", slot enables differ" : "");
      errors++;
    end
  endtask

  task compare_image(crossing x);
    int shown = 0;
    images_checked++;
    if (vif.m_image_bunch !== 12'(x.bunch) || vif.m_image_seq !== 10'(x.seq) ||
        vif.m_image_token !== x.token || vif.m_image_zeroed !== x.zeroed) begin
      $error("image seq %0d: expected bunch %0d seq %0d token %0b zeroed %h, seen %0d %0d %0b %h",
             x.seq, x.bunch, x.seq, x.token, x.zeroed, vif.m_image_bunch, vif.m_image_seq,
             vif.m_image_token, vif.m_image_zeroed);
      errors++;
    end
    for (int p = 0; p < NUM_POS; p++) begin
      if (vif.m_image_towers[p*10+:10] !== x.towers[p*10+:10] ||
          vif.m_image_link_err[p] !== x.link_err[p] || vif.m_image_live[p] !== x.live[p]) begin
        if (shown < 8) begin
          $error(
              "image seq %0d position %0d (slot %0d, masked %0b): expected tower %0d flag %0b live %0b, seen %0d flag %0b live %0b",
              x.seq, p, x.source[p], x.masked[p], x.towers[p*10+:10], x.link_err[p], x.live[p],
              vif.m_image_towers[p*10+:10], vif.m_image_link_err[p], vif.m_image_live[p]);
        end
        shown++;
      end else if (x.source[p] >= 0 && !x.masked[p] && !x.link_err[p]) begin
        slot_seen[x.source[p]] = 1;
        position_seen[p] = 1;
      end
      if (x.live[p]) live_seen++;
      else if (x.source[p] < 0) unfed_seen++;
      else if (x.masked[p]) masked_seen++;
      else zeroed_seen++;
    end
    if (shown > 0) errors++;
    foreach (zero_checks[i]) begin
      if (x.token && vif.m_image_towers[zero_checks[i]*10+:10] !== 10'd0) begin
        $error("image seq %0d: position %0d lost its slot in this commit but reads %0d", x.seq,
               zero_checks[i], vif.m_image_towers[zero_checks[i]*10+:10]);
        errors++;
      end
    end
    if (x.token) zero_checks.delete();
    for (int i = 0; i < NUM_LINKS; i++) begin
      if (directed_zeroed[i].size() > 0) begin
        if (x.zeroed[i] != directed_zeroed[i][0]) begin
          $error("model: link %0d zeroed %0b at seq %0d, the probation script expects %0b", i,
                 x.zeroed[i], x.seq, directed_zeroed[i][0]);
          errors++;
        end
        void'(directed_zeroed[i].pop_front());
      end
    end
    last_image_known = 1;
    last_towers = vif.m_image_towers;
    last_link_err = vif.m_image_link_err;
    last_live = vif.m_image_live;
    last_bunch = vif.m_image_bunch;
    last_seq = vif.m_image_seq;
    last_token = vif.m_image_token;
    last_zeroed = vif.m_image_zeroed;
  endtask

  task monitor();
    forever begin
      @(posedge vif.clk);
      if (checking) begin
        if (row_queue.size() > 0 && row_queue[0].row_due == vif.cyc) begin
          if (!vif.m_row_valid) begin
            $error("row seq %0d missing in cycle %0d", row_queue[0].seq, vif.cyc);
            errors++;
          end else begin
            compare_row(row_queue[0]);
          end
          void'(row_queue.pop_front());
        end else if (vif.m_row_valid === 1'b1) begin
          $error("unexpected row valid in cycle %0d", vif.cyc);
          errors++;
        end else if (vif.m_row_valid !== 1'b0) begin
          $error("row valid unknown in cycle %0d", vif.cyc);
          errors++;
        end

        if (image_queue.size() > 0 && image_queue[0].image_due == vif.cyc) begin
          if (!vif.m_image_valid) begin
            $error("image seq %0d missing in cycle %0d", image_queue[0].seq, vif.cyc);
            errors++;
          end else begin
            compare_image(image_queue[0]);
          end
          void'(image_queue.pop_front());
        end else if (vif.m_image_valid === 1'b1) begin
          $error("unexpected image valid in cycle %0d", vif.cyc);
          errors++;
        end else if (vif.m_image_valid !== 1'b0) begin
          $error("image valid unknown in cycle %0d", vif.cyc);
          errors++;
        end else if (last_image_known && vif.rst_n) begin
          if (vif.m_image_towers !== last_towers || vif.m_image_link_err !== last_link_err ||
            vif.m_image_live !== last_live ||
            vif.m_image_bunch !== last_bunch || vif.m_image_seq !== last_seq ||
            vif.m_image_token !== last_token || vif.m_image_zeroed !== last_zeroed) begin
            $error("image changed without a valid pulse in cycle %0d", vif.cyc);
            errors++;
            last_image_known = 0;
          end
        end

        if (vif.m_reg_ack !== 1'b1 && vif.m_reg_ack !== 1'b0) begin
          $error("register ack unknown in cycle %0d", vif.cyc);
          errors++;
        end
      end
    end
  endtask

  // ------------------------------------------------------------------ tests

  task start_up(bit random_start);
    if (random_start) begin
      // the design starts from whatever state it powered up in and sees junk until reset
      vif.rst_n <= 1'b1;
      repeat (40) begin
        vif.s_valid <= 1'($urandom_range(0, 1));
        vif.s_index <= 4'($urandom_range(0, 15));
        vif.s_data <= {12{random_word()}};
        vif.s_token <= 1'($urandom_range(0, 1));
        vif.s_status <= {$urandom, $urandom, $urandom};
        vif.s_reg_addr <= 16'($urandom);
        vif.s_reg_wdata <= $urandom;
        vif.s_reg_write <= 1'($urandom_range(0, 1));
        vif.s_reg_read <= 1'($urandom_range(0, 1));
        vif.s_reg_sel <= 1'($urandom_range(0, 1));
        @(posedge vif.clk);
      end
      vif.s_reg_write <= 1'b0;
      vif.s_reg_read  <= 1'b0;
      vif.s_reg_sel   <= 1'b0;
    end
    vif.rst_n <= 1'b0;
    drive_idle();
    repeat (3) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    record(version_history, vif.cyc + 1, 0);
    record(probation_history, vif.cyc + 1, model.read_probation());
    checking = 1;
  endtask

  task test_random();
    fork
      begin
        traffic(num_crossings, 0);
        traffic_done = 1;
      end
      register_traffic();
    join
  endtask

  // refusal rules, driven one access at a time
  task test_conflict();
    bit [31:0] word;
    check_read(ADDR_SLOT + 4 * 0, slot_word_for(1, 0));
    check_read(ADDR_SLOT + 4 * 417, slot_word_for(1, 417));
    check_read(ADDR_SLOT + 4 * 418, 0);
    check_read(ADDR_SLOT + 4 * 575, 0);
    check_read(ADDR_MASK + 4 * 13, 0);
    check_read(ADDR_PROBATION, 32'hFFF);
    check_read(ADDR_VERSION, 0);

    // a second slot onto a fed position
    write_slot(420, slot_word_for(1, 0), 1);
    write_slot(420, slot_word_for(1, 417), 1);
    check_read(ADDR_SLOT + 4 * 420, 0);

    // out of the environment
    write_slot(420, slot_word(1, 19, 0, 0), 1);
    write_slot(420, slot_word(1, 0, 11, 0), 1);
    write_slot(420, slot_word(1, 31, 15, 1), 1);
    write_slot(420, slot_word(1, 19, 10, 1), 1);
    write_slot(5, slot_word(1, 18, 11, 1), 1);
    check_read(ADDR_SLOT + 4 * 5, slot_word_for(1, 5));

    // a disabled entry is always taken, whatever its fields
    write_slot(420, slot_word(0, 31, 15, 1), 0);
    check_read(ADDR_SLOT + 4 * 420, slot_word(0, 31, 15, 1));
    write_slot(421, slot_word_for(0, 0), 0);

    // the same position again is no conflict
    write_slot(7, slot_word_for(1, 7), 0);

    // moving a slot frees its old position in the same access
    write_slot(0, slot_word_for(1, 417), 1);
    write_slot(417, slot_word_for(0, 417), 0);
    write_slot(0, slot_word_for(1, 417), 0);
    write_slot(420, slot_word_for(1, 0), 0);
    write_slot(1, slot_word_for(1, 0), 1);
    write_slot(420, slot_word_for(1, 100), 1);
    write_slot(3, slot_word_for(1, 0), 1);
    write_slot(100, slot_word_for(1, 300), 1);
    write_slot(420, slot_word_for(0, 0), 0);
    write_slot(1, slot_word_for(1, 0), 0);
    write_slot(575, slot_word_for(1, 1), 0);
    write_slot(2, slot_word_for(1, 1), 1);
    write_slot(575, slot_word(1, 18, 10, 1), 1);

    // swap two positions through a free one
    write_slot(10, slot_word_for(0, 10), 0);
    write_slot(11, slot_word_for(1, 10), 0);
    write_slot(10, slot_word_for(1, 11), 0);

    // registers that refuse
    check_refused(1, ADDR_VERSION);
    check_refused(1, ADDR_PROBATION);
    check_refused(0, 'h04900);
    check_refused(1, 'h04900);
    check_refused(0, 'h04FFC);
    check_refused(0, 'h05038);
    check_refused(1, 'h05038);
    check_refused(0, 'h05108);
    check_refused(0, 'h05FFC);

    // mask bits above position 417 read as zero
    write_mask(13, 32'hFFFF_FFFF);
    check_read(ADDR_MASK + 4 * 13, 32'h0000_0003);
    write_mask(13, 32'h0);
    write_mask(0, 32'hA5A5_5A5A);
    check_read(ADDR_MASK, 32'hA5A5_5A5A);

    for (int s = 0; s < NUM_SLOTS; s++) check_read(ADDR_SLOT + 4 * s, model.read_slot(s));
    for (int k = 0; k < 14; k++) check_read(ADDR_MASK + 4 * k, model.read_mask(k));

    // the new map reaches the data only from the token crossing on
    fork
      begin
        traffic(4, 1);
        traffic_done = 1;
      end
      request_commit();
    join
    traffic_done = 0;
    fork
      begin
        traffic(num_crossings, 0);
        traffic_done = 1;
      end
      register_traffic();
    join
  endtask

  // per-link status scripts with the zeroing they must give
  task test_probation();
    // C clean, R clean with restart, r restart alone, E crc error, B bunch error,
    // U underflow with restart, M missing, D dropped with restart
    script_t scripts[NUM_LINKS] = '{
        '{"CCCCEC", "110010"},
        '{"CCCRCCC", "1101100"},
        '{"CCCrCCC", "1101110"},
        '{"CCCECEBC", "11010110"},
        '{"CCCMCC", "110100"},
        '{"CCCDCCC", "1101110"},
        '{"CCCUCCC", "1101110"},
        '{"CECECEC", "1111010"},
        '{"RCCRCCC", "1101100"},
        '{"CCRCCC", "111100"},
        '{"CCCCCrrC", "11000111"},
        '{"EEEECCC", "1111110"}
    };
    bit [7:0] clean = (8'd1 << PRESENT) | (8'd1 << CRC_OK) | (8'd1 << BCN_OK);
    bit [7:0] status[NUM_LINKS];
    int length = 0;
    crossing x;
    foreach (scripts[i]) begin
      if (scripts[i].codes.len() > length) length = scripts[i].codes.len();
      for (int n = 0; n < scripts[i].zeroed.len(); n++)
      directed_zeroed[i].push_back(scripts[i].zeroed[n] == "1");
    end
    for (int n = 0; n < length; n++) begin
      foreach (status[i]) begin
        byte code = n < scripts[i].codes.len() ? scripts[i].codes[n] : "C";
        case (code)
          "C": status[i] = clean;
          "R": status[i] = clean | (8'd1 << RESTART);
          "r": status[i] = (8'd1 << PRESENT) | (8'd1 << RESTART);
          "E": status[i] = (8'd1 << PRESENT) | (8'd1 << BCN_OK);
          "B": status[i] = (8'd1 << PRESENT) | (8'd1 << CRC_OK);
          "U": status[i] = clean | (8'd1 << UNDERFLOW) | (8'd1 << RESTART);
          "M": status[i] = 8'd1 << MISSING;
          default: status[i] = (8'd1 << DROPPED) | (8'd1 << RESTART);
        endcase
      end
      idle_cycles(pick_gap());
      x = new_crossing(status);
      drive_crossing(x, -1);
      check_timed_read(ADDR_PROBATION, probation_history);
    end
    idle_cycles(16);
    foreach (directed_zeroed[i]) begin
      if (directed_zeroed[i].size() != 0) begin
        $error("probation script of link %0d not fully checked", i);
        errors++;
      end
    end
    test_random();
  endtask

  // four maps whose slots together cover every slot, each feeding every position
  task test_sweep();
    int order[NUM_POS];
    for (int round = 0; round < 4; round++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (model.shadow_enable[s]) write_slot(s, random_slot_fields(1'b0), 0);
      end
      foreach (order[p]) order[p] = p;
      order.shuffle();
      for (int p = 0; p < NUM_POS; p++) begin
        write_slot((order[p] + 158 * round) % NUM_SLOTS, slot_word_for(1, p), 0);
      end
      fork
        begin
          traffic(4, 1);
          traffic_done = 1;
        end
        request_commit();
      join
      traffic_done = 0;
    end
    foreach (slot_seen[s]) begin
      if (!slot_seen[s]) begin
        $error("slot %0d never fed a checked position", s);
        errors++;
      end
    end
    foreach (position_seen[p]) begin
      if (!position_seen[p]) begin
        $error("position %0d never fed by a checked slot", p);
        errors++;
      end
    end
  endtask

  // commits that disable, move and mask, on back-to-back crossings
  task test_commit();
    int slot;
    int pos;
    for (int round = 0; round < 12; round++) begin
      for (int n = 0; n < 6; n++) begin
        pos  = $urandom_range(0, NUM_POS - 1);
        slot = model.slot_of_position(pos);
        if (slot >= 0) begin
          write_slot(slot, slot_word_for(0, pos), 0);
          zero_checks.push_back(pos);
        end
      end
      for (int n = 0; n < 4; n++) begin
        write_slot($urandom_range(0, NUM_SLOTS - 1), slot_word_for(1, free_position()));
      end
      if (round % 3 == 0) write_mask($urandom_range(0, 13), $urandom & $urandom);
      fork
        begin
          traffic(5, round % 2 == 0);
          traffic_done = 1;
        end
        request_commit();
      join
      traffic_done = 0;
      if (zero_checks.size() != 0) begin
        $error("commit round %0d: the token crossing was not checked", round);
        errors++;
        zero_checks.delete();
      end
    end
    // commits with no change still count
    for (int round = 0; round < 3; round++) begin
      fork
        begin
          traffic(3, 0);
          traffic_done = 1;
        end
        request_commit();
      join
      traffic_done = 0;
    end
    check_timed_read(ADDR_VERSION, version_history);
  endtask

  task run();
    int slots_fed = 0;
    int positions_fed = 0;
    model = new();
    fork
      monitor();
    join_none
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("crossings=%d", num_crossings)) num_crossings = 200;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 12;
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 0;
    if (!$value$plusargs("commit_rate=%d", commit_rate)) commit_rate = 3;
    if (!$value$plusargs("skip_rate=%d", skip_rate)) skip_rate = 10;
    $display("tower map test %s seed %0d", test_name, seed);

    start_up($test$plusargs("random_start"));
    case (test_name)
      "random": test_random();
      "conflict": test_conflict();
      "probation": test_probation();
      "sweep": test_sweep();
      "commit": test_commit();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
    idle_cycles(20);

    if (row_queue.size() != 0 || image_queue.size() != 0) begin
      $error("%0d rows and %0d images expected but never seen", row_queue.size(),
             image_queue.size());
      errors++;
    end
    if (live_seen == 0 || unfed_seen + masked_seen + zeroed_seen == 0) begin
      $error("live flags checked only one way: %0d live, %0d not live", live_seen,
             unfed_seen + masked_seen + zeroed_seen);
      errors++;
    end
    if (images_checked < 10 || registers_checked < 10) begin
      $error("too little checked: %0d images, %0d register accesses", images_checked,
             registers_checked);
      errors++;
    end
    foreach (slot_seen[s]) slots_fed += slot_seen[s];
    foreach (position_seen[p]) positions_fed += position_seen[p];
    $display(
        "checked %0d rows, %0d images, %0d register accesses (%0d refused), %0d commits, %0d resets",
        rows_checked, images_checked, registers_checked, refusals_seen, commits_done, resets_done);
    $display("slots seen feeding a position: %0d of %0d, positions seen fed: %0d of %0d",
             slots_fed, NUM_SLOTS, positions_fed, NUM_POS);
    $display("checked positions live %0d, not live: unfed %0d, masked %0d, link zeroed %0d",
             live_seen, unfed_seen, masked_seen, zeroed_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
  endtask

  function new(virtual tower_map_if vif);
    this.vif = vif;
  endfunction
endclass

module tb;

  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;

  tower_map_if vif (.clk(clk));
  tower_map_bench bench;

  bcp_tower_map dut (
      .clk              (clk),
      .rst_n            (vif.rst_n),
      .s_valid          (vif.s_valid),
      .s_index          (vif.s_index),
      .s_data           (vif.s_data),
      .s_bunch          (vif.s_bunch),
      .s_seq            (vif.s_seq),
      .s_token          (vif.s_token),
      .s_status         (vif.s_status),
      .m_row_valid      (vif.m_row_valid),
      .m_row_zeroed     (vif.m_row_zeroed),
      .m_row_enable     (vif.m_row_enable),
      .m_row_map_version(vif.m_row_map_version),
      .m_image_valid    (vif.m_image_valid),
      .m_image_towers   (vif.m_image_towers),
      .m_image_link_err (vif.m_image_link_err),
      .m_image_live     (vif.m_image_live),
      .m_image_bunch    (vif.m_image_bunch),
      .m_image_seq      (vif.m_image_seq),
      .m_image_token    (vif.m_image_token),
      .m_image_zeroed   (vif.m_image_zeroed),
      .s_reg_addr       (vif.s_reg_addr),
      .s_reg_wdata      (vif.s_reg_wdata),
      .s_reg_write      (vif.s_reg_write),
      .s_reg_read       (vif.s_reg_read),
      .s_reg_sel        (vif.s_reg_sel),
      .m_reg_rdata      (vif.m_reg_rdata),
      .m_reg_ack        (vif.m_reg_ack),
      .m_reg_err        (vif.m_reg_err)
  );

  always #5 clk = ~clk;

  initial begin
    #(longint'(WATCHDOG_CYCLES) * 10);
    $fatal(1, "watchdog: %0d cycles without finishing", WATCHDOG_CYCLES);
  end

  initial begin
    bench = new(vif);
    bench.run();
    $finish;
  end

endmodule
