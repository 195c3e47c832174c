`include "bcp_defines.vh"

interface strip_map_if (
    input logic clk
);
  logic                                          rst_n = 1'b0;

  logic                                          s_valid = 1'b0;
  logic            [      `BCP_WORD_INDEX_W-1:0] s_index = '0;
  logic            [`BCP_STRIP_LINKS_DATA_W-1:0] s_data = '0;
  logic                                          s_token = 1'b0;
  logic            [   `BCP_NUM_STRIP_LINKS-1:0] s_enable = '0;
  logic            [      `BCP_STRIP_LSTS_W-1:0] s_status = '0;
  logic            [     `BCP_NUM_STRIP_POS-1:0] s_em_mask = '0;

  logic                                          m_row_valid;
  logic            [   `BCP_NUM_STRIP_LINKS-1:0] m_row_zeroed;
  logic            [  `BCP_NUM_STRIP_GROUPS-1:0] m_row_enable;
  logic            [     `BCP_MAP_VERSION_W-1:0] m_row_map_version;
  logic                                          m_image_valid;
  logic            [     `BCP_STRIP_IMAGE_W-1:0] m_image_strips;
  logic            [     `BCP_NUM_STRIP_POS-1:0] m_image_link_error;
  logic            [   `BCP_NUM_STRIP_LINKS-1:0] m_image_zeroed;

  logic            [        `BCP_REG_ADDR_W-1:0] s_reg_addr = '0;
  logic            [        `BCP_REG_DATA_W-1:0] s_reg_wdata = '0;
  logic                                          s_reg_write = 1'b0;
  logic                                          s_reg_read = 1'b0;
  logic                                          s_reg_sel = 1'b0;
  logic            [        `BCP_REG_DATA_W-1:0] m_reg_rdata;
  logic                                          m_reg_ack;
  logic                                          m_reg_err;

  // cycle count as seen right after a rising edge
  longint unsigned                               cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;
endinterface

import strip_map_model_pkg::*;

class strip_map_bench;
  virtual strip_map_if vif;

  typedef struct {
    string codes;
    string zeroed;
  } script_t;

  typedef struct {
    longint unsigned from;
    bit [31:0] value;
  } timed_value_t;

  typedef struct {
    longint unsigned  due;
    bit [NUM_POS-1:0] mask;
  } timed_mask_t;

  map_model model;
  crossing row_queue[$];
  crossing image_queue[$];
  timed_mask_t em_queue[$];
  timed_value_t probation_history[$];

  string test_name;
  int unsigned seed;
  int unsigned num_crossings;
  int unsigned max_gap;
  int unsigned reset_rate;
  int unsigned commit_rate;
  int unsigned mask_rate;
  int unsigned commit_rounds;
  bit pending_writes;

  int errors = 0;
  int rows_checked = 0;
  int images_checked = 0;
  int images_expected = 0;
  int registers_checked = 0;
  int refusals_seen = 0;
  int resets_done = 0;
  int commits_done = 0;
  int crossings_driven = 0;
  int first_cycle_accesses = 0;
  int writes_while_pending = 0;
  bit checking = 0;
  bit pending = 0;
  bit register_active = 0;
  longint unsigned ack_cycle = 0;
  longint unsigned previous_ack_cycle = 0;
  bit resetting = 0;
  bit hold_writes = 0;
  bit token_next = 0;
  bit traffic_done = 0;
  int unsigned token_countdown = 0;
  bit [NUM_LINKS-1:0] current_enable = '0;
  bit [NUM_LINKS-1:0] enable_pool = '1;
  bit group_seen[NUM_GROUPS];
  bit position_seen[NUM_POS];
  int directed_zeroed[NUM_LINKS][$];
  int directed_used[$];
  int directed_flagged[$];
  int directed_unflagged[$];

  // image held between pulses
  bit last_image_known = 0;
  logic [IMAGE_W-1:0] last_strips;
  logic [NUM_POS-1:0] last_link_error;
  logic [NUM_LINKS-1:0] last_zeroed;

  // coverage samples
  write_outcome_t cover_outcome;
  position_cause_t cover_cause;
  int cover_phi;
  int cover_eta;

  covergroup cg_write;
    cp_outcome: coverpoint cover_outcome {
      bins accepted_enabled = {ACCEPTED_ENABLED};
      bins accepted_same_position = {ACCEPTED_SAME_POSITION};
      bins accepted_disabled = {ACCEPTED_DISABLED};
      bins refused_high_bits = {REFUSED_HIGH_BITS};
      bins refused_phi = {REFUSED_PHI};
      bins refused_eta = {REFUSED_ETA};
      bins refused_fed = {REFUSED_FED};
    }
  endgroup

  covergroup cg_position;
    cp_cause: coverpoint cover_cause {
      bins kept = {KEPT};
      bins no_source = {NO_SOURCE};
      bins link_disabled = {LINK_DISABLED};
      bins link_zeroed = {LINK_ZEROED};
      bins em_masked = {EM_MASKED};
    }
    cp_phi: coverpoint cover_phi {bins low = {0}; bins inner = {[1 : 15]}; bins high = {16};}
    cp_eta: coverpoint cover_eta {bins low = {0}; bins inner = {[1 : 7]}; bins high = {8};}
    cx_edges: cross cp_cause, cp_phi, cp_eta;
  endgroup

  function bit [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  function bit [7:0] random_strip();
    int r = $urandom_range(0, 99);
    if (r < 8) return 8'd0;
    if (r < 14) return 8'd255;
    return $urandom_range(1, 254);
  endfunction

  function bit [7:0] random_status();
    int r = $urandom_range(0, 99);
    if (r < 70) return STATUS_CLEAN;
    if (r < 75) return STATUS_CLEAN | (8'd1 << RESTART);
    if (r < 80) return (8'd1 << PRESENT) | (8'd1 << BCN_OK);
    if (r < 84) return (8'd1 << PRESENT) | (8'd1 << CRC_OK);
    if (r < 87) return STATUS_CLEAN | (8'd1 << UNDERFLOW) | (8'd1 << RESTART);
    if (r < 91) return 8'd1 << MISSING;
    if (r < 94) return (8'd1 << DROPPED) | (8'd1 << RESTART);
    if (r < 97) return (8'd1 << MISSING) | (8'd1 << RESTART);
    return $urandom_range(1, 127);
  endfunction

  function bit [NUM_POS-1:0] random_mask();
    bit [NUM_POS-1:0] mask;
    int r = $urandom_range(0, 99);
    for (int b = 0; b < NUM_POS; b += 32) mask[b+:32] = $urandom;
    if (r < 100 - mask_rate) return '0;
    if (r < 100 - mask_rate / 2) begin
      for (int b = 0; b < NUM_POS; b += 32) mask[b+:32] = mask[b+:32] & $urandom & $urandom;
      return mask;
    end
    if (r < 100 - mask_rate / 6) return mask;
    return '1;
  endfunction

  // a crossing of the given status; disabled links release zeros with status 0
  function crossing new_crossing(bit [7:0] status[NUM_LINKS], bit [NUM_LINKS-1:0] enable);
    crossing x = new();
    x.enable  = enable;
    x.em_mask = random_mask();
    x.number  = crossings_driven++;
    for (int j = 0; j < NUM_LINKS; j++) begin
      x.status[j] = enable[j] ? status[j] : 8'd0;
      for (int w = 0; w < 10; w++) begin
        x.words[w][j] = random_word();
        if (w >= 1 && w <= 8) for (int k = 0; k < 8; k++) x.words[w][j][8*k+:8] = random_strip();
        if (!enable[j] || status[j][MISSING] || status[j][DROPPED]) x.words[w][j] = 64'd0;
      end
    end
    return x;
  endfunction

  // enables change only with a token
  function bit [NUM_LINKS-1:0] token_enable(bit token, bit random_pick);
    bit [NUM_LINKS-1:0] enable;
    int r;
    r = $urandom_range(0, 5);
    enable = current_enable;
    if (token && (!random_pick || r < 3)) enable = enable_pool;
    else if (token && r < 5) enable = 10'($urandom) & enable_pool;
    return enable;
  endfunction

  // a newly enabled link starts with an empty buffer
  function crossing random_crossing(bit token);
    bit [7:0] status[NUM_LINKS];
    bit [NUM_LINKS-1:0] enable = token_enable(token, 1);
    foreach (status[j]) begin
      status[j] = random_status();
      if (enable[j] && !current_enable[j]) status[j] = (8'd1 << MISSING) | (8'd1 << RESTART);
    end
    current_enable = enable;
    return new_crossing(status, enable);
  endfunction

  function crossing clean_crossing(bit token);
    bit [7:0] status[NUM_LINKS];
    foreach (status[j]) status[j] = STATUS_CLEAN;
    current_enable = token_enable(token, 0);
    return new_crossing(status, current_enable);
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
    vif.s_data   <= {10{random_word()}};
    vif.s_token  <= 1'($urandom_range(0, 1));
    vif.s_enable <= 10'($urandom);
    vif.s_status <= {$urandom, $urandom, $urandom};
  endtask

  task idle_cycles(int unsigned n);
    repeat (n) begin
      drive_idle();
      @(posedge vif.clk);
    end
  endtask

  // the em mask is valid in one cycle of each crossing only, junk otherwise
  task em_driver();
    forever begin
      @(posedge vif.clk);
      while (em_queue.size() > 0 && em_queue[0].due <= vif.cyc) void'(em_queue.pop_front());
      if (em_queue.size() > 0 && em_queue[0].due == vif.cyc + 1) begin
        vif.s_em_mask <= em_queue[0].mask;
      end else begin
        vif.s_em_mask <= {$urandom, $urandom, $urandom, $urandom, $urandom};
      end
    end
  endtask

  // reset with, when asked, a register read presented in the first cycle after it
  task apply_reset(int unsigned length, bit access_after);
    longint unsigned start = vif.cyc;
    vif.rst_n <= 1'b0;
    vif.s_valid <= 1'b0;
    vif.s_reg_write <= 1'b0;
    vif.s_reg_read <= 1'b0;
    vif.s_reg_sel <= 1'b0;
    // outputs of the cycle before the reset edge are still checked
    while (row_queue.size() > 0 && row_queue[$].row_due > start + 1) void'(row_queue.pop_back());
    while (image_queue.size() > 0 && image_queue[$].image_due > start + 1) begin
      void'(image_queue.pop_back());
      images_expected--;
    end
    while (em_queue.size() > 0 && em_queue[$].due > start + 1) void'(em_queue.pop_back());
    repeat (length) begin
      drive_idle();
      @(posedge vif.clk);
    end
    model.reset();
    pending = 0;
    token_countdown = 0;
    token_next = 0;
    hold_writes = 0;
    current_enable = '0;
    foreach (directed_zeroed[j]) directed_zeroed[j].delete();
    directed_used.delete();
    directed_flagged.delete();
    directed_unflagged.delete();
    record(probation_history, start + 1, model.read_probation());
    last_image_known = 0;
    vif.rst_n <= 1'b1;
    resets_done++;
    if (access_after) first_cycle_access();
  endtask

  task first_cycle_access();
    int g = $urandom_range(0, NUM_GROUPS - 1);
    int r = $urandom_range(0, 3);
    first_cycle_accesses++;
    if (r == 0) check_read(ADDR_PROBATION, 32'h3FF, 1);
    else if (r == 1) check_read(ADDR_GROUP + 4 * g, model.read_group(g), 1);
    else write_group(g, random_group_fields($urandom_range(0, 1)), -1, 1);
  endtask

  // drives one crossing from word 0; a reset at reset_word cuts it short
  task drive_crossing(crossing x, int reset_word, bit token_after = 0);
    longint unsigned start = vif.cyc;
    for (int w = 0; w < 10; w++) begin
      if (w == reset_word) begin
        apply_reset($urandom_range(1, 3), $urandom_range(0, 1));
        return;
      end
      vif.s_valid <= 1'b1;
      vif.s_index <= 4'(w);
      for (int j = 0; j < NUM_LINKS; j++) vif.s_data[j*64+:64] <= x.words[w][j];
      vif.s_token  <= x.token;
      vif.s_enable <= w == 0 ? x.enable : 10'($urandom);
      if (w == 9) begin
        for (int j = 0; j < NUM_LINKS; j++) vif.s_status[j*8+:8] <= x.status[j];
      end else begin
        vif.s_status <= {$urandom, $urandom, $urandom};
      end
      if (w == 0) begin
        timed_mask_t entry;
        entry.due  = start + 11;
        entry.mask = x.em_mask;
        em_queue.push_back(entry);
        if (x.token) begin
          model.commit();
          commits_done++;
        end
      end
      // writes may go on once the copy of the token crossing is behind them
      if (w == 3 && x.token) hold_writes = token_after;
      if (w == 9) begin
        model.predict(x);
        record(probation_history, start + 11, model.read_probation());
        x.row_due   = start + 11;
        x.image_due = start + 13;
        row_queue.push_back(x);
        image_queue.push_back(x);
        images_expected++;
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
    pending = 0;
    return 1;
  endfunction

  // the token of a crossing is chosen one crossing ahead, so that writes are held off the copy
  task traffic(int unsigned count, bit all_clean);
    crossing x;
    bit token;
    int reset_word;
    for (int n = 0; n < count; n++) begin
      idle_cycles(pick_gap());
      token = token_next;
      token_next = take_token();
      if (token_next) hold_writes = 1;
      x = all_clean ? clean_crossing(token) : random_crossing(token);
      x.token = token;
      reset_word = -1;
      if (!register_active && $urandom_range(0, 999) < reset_rate) begin
        resetting  = 1;
        reset_word = $urandom_range(0, 9);
      end
      drive_crossing(x, reset_word, token_next);
      resetting = 0;
      // software configures and commits again after a reset
      if (reset_word >= 0) begin
        pending = 1;
        token_countdown = $urandom_range(0, 2);
      end
    end
    if (token_next) begin
      x = clean_crossing(1);
      x.token = 1;
      token_next = 0;
      drive_crossing(x, -1, 0);
    end
    idle_cycles(16);
  endtask

  // ------------------------------------------------------------------ register bus

  task wait_for_bus(bit write);
    while (resetting || !vif.rst_n || (write && hold_writes)) @(posedge vif.clk);
  endtask

  // one request; answers three cycles after a read and five after a write
  task reg_access(bit write, int address, bit [31:0] wdata, output bit [31:0] rdata, output bit err,
                  output longint unsigned first, output longint unsigned last, input bit now = 0);
    int waited = 0;
    int due = write ? 6 : 4;
    if (!now) wait_for_bus(write);
    register_active = 1;
    first = vif.cyc;
    previous_ack_cycle = ack_cycle;
    ack_cycle = first + due;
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
    end while (vif.m_reg_ack !== 1'b1 && waited < 17);
    last  = vif.cyc;
    rdata = vif.m_reg_rdata;
    err   = vif.m_reg_err;
    if (vif.m_reg_ack !== 1'b1) begin
      $error("register %s at %h: no answer within 16 cycles", write ? "write" : "read", address);
      errors++;
    end else if (waited != due) begin
      $error("register %s at %h: answered %0d cycles after the request, expected %0d",
             write ? "write" : "read", address, waited - 1, due - 1);
      errors++;
    end
    vif.s_reg_sel   <= 1'b0;
    vif.s_reg_addr  <= 16'($urandom);
    vif.s_reg_wdata <= $urandom;
    register_active = 0;
  endtask

  task check_read(int address, bit [31:0] expected, bit now = 0);
    bit [31:0] rdata;
    bit err;
    longint unsigned first, last;
    reg_access(0, address, 0, rdata, err, first, last, now);
    registers_checked++;
    if (err !== 1'b0 || rdata !== expected) begin
      $error("read %h: expected %h okay, seen %h err %0b", address, expected, rdata, err);
      errors++;
    end
  endtask

  // the expected value is taken once no reset can come between it and the read
  task check_group_read(int g);
    wait_for_bus(0);
    check_read(ADDR_GROUP + 4 * g, model.read_group(g));
  endtask

  task check_probation();
    bit [31:0] rdata;
    bit err;
    longint unsigned first, last;
    reg_access(0, ADDR_PROBATION, 0, rdata, err, first, last);
    registers_checked++;
    if (err !== 1'b0 || !held_during(probation_history, first, last, rdata)) begin
      $error("read STRIP_PROBATION in cycles %0d to %0d: seen %h err %0b, not a value held then",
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
    if (err !== 1'b1) begin
      $error("%s %h: expected SLVERR, seen err %0b data %h", write ? "write" : "read", address,
             err, rdata);
      errors++;
    end
  endtask

  // STRIP_GROUP write checked against the model; expected < 0 leaves it to the model alone
  task write_group(int g, bit [31:0] data, int expected = -1, bit now = 0);
    bit err;
    bit [31:0] rdata;
    longint unsigned first, last;
    write_outcome_t outcome;
    // the model takes the write when it is presented, never across a commit copy
    if (!now) wait_for_bus(1);
    if (pending || token_next) writes_while_pending++;
    outcome = model.write_group(g, data);
    reg_access(1, ADDR_GROUP + 4 * g, data, rdata, err, first, last, now);
    registers_checked++;
    cover_outcome = outcome;
    cg_write.sample();
    if (expected >= 0 && outcome != write_outcome_t'(expected)) begin
      write_outcome_t wanted = write_outcome_t'(expected);
      $error("model: group %0d write %h gives %s, the directed case expects %s", g, data,
             outcome.name(), wanted.name());
      errors++;
    end
    if (err !== refused(outcome)) begin
      $error("group %0d write %h: expected %s (err %0b), seen err %0b", g, data, outcome.name(),
             refused(outcome), err);
      errors++;
    end
    if (refused(outcome)) refusals_seen++;
  endtask

  // a request for another unit gets no answer
  task foreign_request();
    int answers = 0;
    while (resetting || !vif.rst_n || hold_writes) @(posedge vif.clk);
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
      if (vif.m_reg_ack !== 1'b0) answers++;
    end
    registers_checked++;
    if (answers != 0) begin
      $error("request without select answered");
      errors++;
    end
    register_active = 0;
  endtask

  task request_commit(bit wait_done = 1);
    if (pending) return;
    pending = 1;
    token_countdown = $urandom_range(0, 3);
    if (wait_done) begin
      while (pending && !traffic_done) @(posedge vif.clk);
    end
  endtask

  function int free_position();
    int pos;
    for (int tries = 0; tries < 40; tries++) begin
      pos = $urandom_range(0, NUM_POS - 1);
      if (model.group_of_position(pos) < 0) break;
    end
    return pos;
  endfunction

  function bit [31:0] random_group_fields(bit enable);
    int r = $urandom_range(0, 99);
    if (r < 85) return group_word_for(enable, $urandom_range(0, NUM_POS - 1));
    if (r < 93) return group_word(enable, $urandom_range(0, 31), $urandom_range(0, 15));
    return group_word_for(
        enable, $urandom_range(0, NUM_POS - 1)
    ) | (32'd1 << $urandom_range(
        10, 31
    ));
  endfunction

  task refused_access();
    int unmapped[8] = '{'h06280, 'h06284, 'h063FC, 'h06404, 'h06408, 'h06800, 'h06C00, 'h06FFC};
    int r = $urandom_range(0, 9);
    if (r < 3) check_refused(1, ADDR_PROBATION);
    else check_refused($urandom_range(0, 1), unmapped[$urandom_range(0, 7)]);
  endtask

  task random_register_op();
    int r = $urandom_range(0, 99);
    int g;
    if (r < 28) begin
      write_group($urandom_range(0, NUM_GROUPS - 1), random_group_fields($urandom_range(0, 9) < 7));
    end else if (r < 36) begin
      write_group($urandom_range(0, NUM_GROUPS - 1), random_group_fields(1'b0));
    end else if (r < 48) begin
      g = $urandom_range(0, NUM_GROUPS - 1);
      write_group(g, group_word_for(1'b1, free_position()));
    end else if (r < 52) begin
      g = $urandom_range(0, NUM_GROUPS - 1);
      write_group(g, {22'd0, model.shadow_entry[g]});
    end else if (r < 66) begin
      check_group_read($urandom_range(0, NUM_GROUPS - 1));
    end else if (r < 74) begin
      check_probation();
    end else if (r < 77) begin
      foreign_request();
    end else if (r < 82) begin
      refused_access();
    end else if (r < 82 + commit_rate) begin
      request_commit(!pending_writes);
    end else begin
      repeat ($urandom_range(1, 12)) @(posedge vif.clk);
    end
  endtask

  task register_traffic();
    while (!traffic_done) random_register_op();
  endtask

  // ------------------------------------------------------------------ checking

  task compare_row(crossing x);
    rows_checked++;
    if (vif.m_row_zeroed !== x.zeroed || vif.m_row_enable !== x.row_enable ||
        vif.m_row_map_version !== x.version) begin
      $error(
          "row of crossing %0d: expected zeroed %h enable %h version %0d, seen zeroed %h enable %h version %0d",
          x.number, x.zeroed, x.row_enable, x.version, vif.m_row_zeroed, vif.m_row_enable,
          vif.m_row_map_version);
      errors++;
    end
  endtask

  task compare_image(crossing x);
    int shown = 0;
    images_checked++;
    if (vif.m_image_zeroed !== x.zeroed) begin
      $error("image of crossing %0d: expected zeroed %h, seen %h", x.number, x.zeroed,
             vif.m_image_zeroed);
      errors++;
    end
    for (int q = 0; q < NUM_POS; q++) begin
      cover_cause = x.cause[q];
      cover_phi   = q / ETA_COLUMNS;
      cover_eta   = q % ETA_COLUMNS;
      cg_position.sample();
      if (vif.m_image_strips[32*q+:32] !== x.strips[32*q+:32] ||
          vif.m_image_link_error[q] !== x.link_error[q]) begin
        if (shown < 8) begin
          $error(
              "image of crossing %0d position %0d (group %0d, %s): expected strips %h flag %0b, seen %h flag %0b",
              x.number, q, x.source[q], x.cause[q].name(), x.strips[32*q+:32], x.link_error[q],
              vif.m_image_strips[32*q+:32], vif.m_image_link_error[q]);
        end
        shown++;
      end else if (x.cause[q] == KEPT) begin
        group_seen[x.source[q]] = 1;
        position_seen[q] = 1;
      end
    end
    if (shown > 0) errors++;
    for (int j = 0; j < NUM_LINKS; j++) begin
      if (directed_zeroed[j].size() > 0) begin
        if (x.zeroed[j] != directed_zeroed[j][0]) begin
          $error("model: strip link %0d zeroed %0b in crossing %0d, the script expects %0b", j,
                 x.zeroed[j], x.number, directed_zeroed[j][0]);
          errors++;
        end
        void'(directed_zeroed[j].pop_front());
      end
    end
    // positions a directed case expects to carry their group
    foreach (directed_used[i]) begin
      if (x.cause[directed_used[i]] != KEPT) begin
        $error("model: position %0d is %s in crossing %0d, the directed case expects it kept",
               directed_used[i], x.cause[directed_used[i]].name(), x.number);
        errors++;
      end
    end
    directed_used.delete();
    foreach (directed_flagged[i]) begin
      if (!x.link_error[directed_flagged[i]]) begin
        $error(
            "model: position %0d has no link-error flag in crossing %0d, the directed case expects one",
            directed_flagged[i], x.number);
        errors++;
      end
    end
    foreach (directed_unflagged[i]) begin
      if (x.link_error[directed_unflagged[i]]) begin
        $error("model: position %0d is flagged in crossing %0d, the directed case expects no flag",
               directed_unflagged[i], x.number);
        errors++;
      end
    end
    directed_flagged.delete();
    directed_unflagged.delete();
    last_image_known = 1;
    last_strips = vif.m_image_strips;
    last_link_error = vif.m_image_link_error;
    last_zeroed = vif.m_image_zeroed;
  endtask

  task monitor();
    forever begin
      @(posedge vif.clk);
      if (checking) begin
        if (row_queue.size() > 0 && row_queue[0].row_due == vif.cyc) begin
          if (vif.m_row_valid !== 1'b1) begin
            $error("row of crossing %0d missing in cycle %0d", row_queue[0].number, vif.cyc);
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
          if (vif.m_image_valid !== 1'b1) begin
            $error("image of crossing %0d missing in cycle %0d", image_queue[0].number, vif.cyc);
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
          if (vif.m_image_strips !== last_strips || vif.m_image_link_error !== last_link_error ||
              vif.m_image_zeroed !== last_zeroed) begin
            $error("image changed without a valid pulse in cycle %0d", vif.cyc);
            errors++;
            last_image_known = 0;
          end
        end

        if (vif.m_reg_ack !== 1'b1 && vif.m_reg_ack !== 1'b0) begin
          $error("register ack unknown in cycle %0d", vif.cyc);
          errors++;
        end else if (vif.m_reg_ack === 1'b1 && vif.cyc != ack_cycle &&
                     vif.cyc != previous_ack_cycle) begin
          // the next access may already have begun in the cycle of this answer
          $error("register ack in cycle %0d, none due", vif.cyc);
          errors++;
        end else if (vif.m_reg_ack === 1'b0 && vif.m_reg_rdata !== '0) begin
          $error("register read data %h without ack in cycle %0d", vif.m_reg_rdata, vif.cyc);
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
        vif.s_data <= {10{random_word()}};
        vif.s_token <= 1'($urandom_range(0, 1));
        vif.s_enable <= 10'($urandom);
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
    record(probation_history, vif.cyc + 1, model.read_probation());
    checking = 1;
  endtask

  task run_traffic(int unsigned count, bit all_clean, bit with_registers);
    traffic_done = 0;
    fork
      begin
        traffic(count, all_clean);
        traffic_done = 1;
      end
      if (with_registers) register_traffic();
    join
    traffic_done = 0;
  endtask

  // software enables the strip links with a first commit
  task test_random();
    request_commit(0);
    run_traffic(num_crossings, 0, 1);
  endtask

  // a commit that enables every strip link, then clean crossings past probation
  task bring_up();
    int unsigned saved_mask_rate = mask_rate;
    mask_rate   = 0;
    enable_pool = '1;
    request_commit(0);
    token_countdown = 0;
    run_traffic(5, 1, 0);
    mask_rate = saved_mask_rate;
  endtask

  // every register at its reset value, then the reset table on clean crossings
  task test_reset_table();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      check_read(ADDR_GROUP + 4 * g, g < NUM_POS ? group_word_for(1, g) : 32'd0);
    end
    check_read(ADDR_PROBATION, 32'h3FF);
    check_refused(1, ADDR_PROBATION);
    check_refused(0, 'h06280);
    check_refused(1, 'h06280);
    check_refused(0, 'h063FC);
    check_refused(0, 'h06404);
    check_refused(1, 'h06404);
    check_refused(0, 'h06FFC);
    // reset enables with no commit: every position reads zero and nothing is zeroed
    run_traffic(3, 0, 0);
    bring_up();
    for (int n = 0; n < 3; n++) begin
      request_commit(0);
      token_countdown = 0;
      enable_pool = 10'($urandom);
      run_traffic(6, 1, 0);
    end
    enable_pool = '1;
    for (int q = 0; q < NUM_POS; q++) begin
      if (!position_seen[q]) begin
        $error("position %0d never carried its reset group in a checked image", q);
        errors++;
      end
    end
    run_traffic(num_crossings, 0, 1);
  endtask

  // refusal rules, one access at a time
  task test_conflict();
    // a second group onto a fed position
    write_group(155, group_word_for(1, 0), REFUSED_FED);
    write_group(159, group_word_for(1, 152), REFUSED_FED);
    check_read(ADDR_GROUP + 4 * 155, 0);
    write_group(3, group_word_for(1, 4), REFUSED_FED);
    check_read(ADDR_GROUP + 4 * 3, group_word_for(1, 3));

    // out of the strip positions
    write_group(155, group_word(1, 17, 0), REFUSED_PHI);
    write_group(155, group_word(1, 0, 9), REFUSED_ETA);
    write_group(155, group_word(1, 31, 15), REFUSED_PHI);
    write_group(155, group_word(1, 16, 15), REFUSED_ETA);
    write_group(5, group_word(1, 17, 8), REFUSED_PHI);
    check_read(ADDR_GROUP + 4 * 5, group_word_for(1, 5));

    // a disabled entry is taken with any fields
    write_group(155, group_word(0, 31, 15), ACCEPTED_DISABLED);
    check_read(ADDR_GROUP + 4 * 155, group_word(0, 31, 15));
    write_group(156, group_word_for(0, 0), ACCEPTED_DISABLED);

    // a move frees the old position in the same access
    write_group(0, group_word_for(1, 152), REFUSED_FED);
    write_group(152, group_word_for(0, 152), ACCEPTED_DISABLED);
    write_group(0, group_word_for(1, 152), ACCEPTED_ENABLED);
    write_group(155, group_word_for(1, 0), ACCEPTED_ENABLED);
    write_group(1, group_word_for(1, 0), REFUSED_FED);
    write_group(155, group_word_for(1, 100), REFUSED_FED);
    write_group(155, group_word_for(0, 0), ACCEPTED_DISABLED);
    write_group(1, group_word_for(1, 0), ACCEPTED_ENABLED);
    write_group(159, group_word_for(1, 1), ACCEPTED_ENABLED);
    write_group(2, group_word_for(1, 1), REFUSED_FED);
    write_group(159, group_word(1, 16, 9), REFUSED_ETA);

    // swap two positions through a free one
    write_group(10, group_word_for(0, 10), ACCEPTED_DISABLED);
    write_group(11, group_word_for(1, 10), ACCEPTED_ENABLED);
    write_group(10, group_word_for(1, 11), ACCEPTED_ENABLED);

    for (int g = 0; g < NUM_GROUPS; g++) check_read(ADDR_GROUP + 4 * g, model.read_group(g));
    check_read(ADDR_PROBATION, 32'h3FF);
    bring_up();
    run_traffic(num_crossings, 0, 1);
  endtask

  // writes with any of bits 31:10 set are refused, enabled or not
  task test_high_bits();
    write_group(155, 32'h0000_0400, REFUSED_HIGH_BITS);
    write_group(155, group_word_for(1, 0) | 32'h8000_0000, REFUSED_HIGH_BITS);
    write_group(0, group_word_for(0, 0) | 32'h0000_0800, REFUSED_HIGH_BITS);
    write_group(7, group_word_for(1, 7) | 32'h0010_0000, REFUSED_HIGH_BITS);
    write_group(152, 32'hFFFF_FFFF, REFUSED_HIGH_BITS);
    write_group(159, group_word_for(1, 200 % NUM_POS) | 32'h0000_0400, REFUSED_HIGH_BITS);
    for (int b = 10; b < 32; b++) begin
      int g = $urandom_range(0, NUM_GROUPS - 1);
      write_group(g, group_word(1, $urandom_range(0, 16), $urandom_range(0, 8)) | (32'd1 << b),
                  REFUSED_HIGH_BITS);
      write_group(g, $urandom_range(0, 1023) | (32'd1 << b), REFUSED_HIGH_BITS);
    end
    for (int g = 0; g < NUM_GROUPS; g++) check_read(ADDR_GROUP + 4 * g, model.read_group(g));
    // the same fields without the high bits are taken
    write_group(155, 32'h0000_0000, ACCEPTED_DISABLED);
    write_group(152, group_word_for(0, 152), ACCEPTED_DISABLED);
    write_group(159, group_word_for(1, 152), ACCEPTED_ENABLED);
    bring_up();
    run_traffic(num_crossings, 0, 1);
  endtask

  // rewriting an enabled group with its own position keeps the position fed
  task test_same_position();
    int edge_positions[4] = '{142, 143, 151, 152};
    int unsigned saved_mask_rate = mask_rate;
    write_group(0, group_word_for(1, 0), ACCEPTED_SAME_POSITION);
    write_group(5, group_word_for(1, 0), REFUSED_FED);
    write_group(155, group_word_for(1, 0), REFUSED_FED);
    check_read(ADDR_GROUP, group_word_for(1, 0));
    check_read(ADDR_GROUP + 4 * 5, group_word_for(1, 5));
    for (int n = 0; n < 20; n++) begin
      int g = $urandom_range(0, NUM_POS - 1);
      int other = $urandom_range(0, NUM_GROUPS - 1);
      write_group(g, group_word_for(1, g), ACCEPTED_SAME_POSITION);
      if (other != g) write_group(other, group_word_for(1, g), REFUSED_FED);
    end
    // the edge positions of window (15, 7)
    foreach (edge_positions[i]) begin
      write_group(edge_positions[i], group_word_for(1, edge_positions[i]), ACCEPTED_SAME_POSITION);
      write_group(156 + i, group_word_for(1, edge_positions[i]), REFUSED_FED);
    end
    // a moved group rewritten at its new position, then its old one taken by another
    write_group(20, group_word_for(0, 20), ACCEPTED_DISABLED);
    write_group(21, group_word_for(1, 20), ACCEPTED_ENABLED);
    write_group(21, group_word_for(1, 20), ACCEPTED_SAME_POSITION);
    write_group(22, group_word_for(1, 21), ACCEPTED_ENABLED);
    write_group(23, group_word_for(1, 20), REFUSED_FED);
    for (int g = 0; g < NUM_GROUPS; g++) check_read(ADDR_GROUP + 4 * g, model.read_group(g));
    // every position but the one left without a group still has its source in the data
    bring_up();
    mask_rate = 0;
    for (int n = 0; n < 3; n++) begin
      for (int q = 0; q < NUM_POS; q++) if (q != 22) directed_used.push_back(q);
      run_traffic(1, 1, 0);
    end
    mask_rate = saved_mask_rate;
    run_traffic(num_crossings, 0, 1);
  endtask

  // status scripts per strip link with the zeroing written out by hand;
  // a dash is a disabled link, and the enables change with a token
  task run_scripts(script_t scripts[NUM_LINKS]);
    bit [7:0] status[NUM_LINKS];
    bit [NUM_LINKS-1:0] enable;
    int length = 0;
    crossing x;
    foreach (scripts[j]) begin
      if (scripts[j].codes.len() > length) length = scripts[j].codes.len();
      if (scripts[j].codes.len() != scripts[j].zeroed.len()) begin
        $error("script of strip link %0d: %0d codes, %0d zeroing flags", j, scripts[j].codes.len(),
               scripts[j].zeroed.len());
        errors++;
      end
      for (int n = 0; n < scripts[j].zeroed.len(); n++)
      directed_zeroed[j].push_back(scripts[j].zeroed[n] == "1");
    end
    pending = 0;
    for (int n = 0; n < length; n++) begin
      foreach (status[j]) begin
        byte code = n < scripts[j].codes.len() ? scripts[j].codes[n] : "C";
        enable[j] = code != "-";
        case (code)
          "C": status[j] = STATUS_CLEAN;
          "R": status[j] = STATUS_CLEAN | (8'd1 << RESTART);
          "r": status[j] = (8'd1 << PRESENT) | (8'd1 << RESTART);
          "m": status[j] = (8'd1 << MISSING) | (8'd1 << RESTART);
          "E": status[j] = (8'd1 << PRESENT) | (8'd1 << BCN_OK);
          "B": status[j] = (8'd1 << PRESENT) | (8'd1 << CRC_OK);
          "U": status[j] = STATUS_CLEAN | (8'd1 << UNDERFLOW) | (8'd1 << RESTART);
          "M": status[j] = 8'd1 << MISSING;
          "D": status[j] = (8'd1 << DROPPED) | (8'd1 << RESTART);
          default: status[j] = 8'd0;
        endcase
      end
      idle_cycles(pick_gap());
      x = new_crossing(status, enable);
      x.token = enable != current_enable;
      current_enable = enable;
      drive_crossing(x, -1);
      check_probation();
    end
    idle_cycles(16);
    foreach (directed_zeroed[j]) begin
      if (directed_zeroed[j].size() != 0) begin
        $error("script of strip link %0d not fully checked", j);
        errors++;
      end
    end
  endtask

  // C clean, R clean with restart, r restart alone, m missing with restart, E crc error,
  // B bunch error, U underflow with restart, M missing, D dropped with restart
  task test_probation();
    script_t scripts[NUM_LINKS] = '{
        '{"CCCCEC", "110010"},
        '{"CCCRCCC", "1101100"},
        '{"CCCrCCC", "1101110"},
        '{"CCCECEBC", "11010110"},
        '{"CCCMCC", "110100"},
        '{"CCCDCCC", "1101110"},
        '{"CCCUCCC", "1101110"},
        '{"CECECEC", "1111010"},
        '{"CCCCCrrC", "11000111"},
        '{"EEEECCC", "1111110"}
    };
    run_scripts(scripts);
    test_random();
  endtask

  // crc and bunch-number errors of enabled links zero their own crossing only
  task test_crc_bcn();
    script_t scripts[NUM_LINKS] = '{
        '{"CCCCECCCC", "110010000"},
        '{"CCCCBCCCC", "110010000"},
        '{"CCCCCCCCC", "110000000"},
        '{"CCCEBEBCC", "110111100"},
        '{"CCCCCCCEE", "110000011"},
        '{"CCCBCCCBC", "110100010"},
        '{"CCCCCCCCC", "110000000"},
        '{"CEBCCCCCC", "111100000"},
        '{"CCCCCCEBC", "110000110"},
        '{"CCCCCCCCC", "110000000"}
    };
    run_scripts(scripts);
    test_random();
  endtask

  // commits that disable and enable strip links, with the newly enabled link on probation
  task test_disabled();
    script_t scripts[NUM_LINKS] = '{
        '{"CCC---mCCCC", "11000011100"},
        '{"-----------", "00000000000"},
        '{"CCCCCCCCCCC", "11000000000"},
        '{"---mCCCCCCC", "00011100000"},
        '{"CC-mCC-mCCC", "11011101110"},
        '{"CCCCC------", "11000000000"},
        '{"CCCCE-mCCEC", "11001011110"},
        '{"-mRCCCCCCCC", "01110000000"},
        '{"CCCCCCCCCC-", "11000000000"},
        '{"m-m-mCCCCCC", "10101110000"}
    };
    run_scripts(scripts);
    test_random();
  endtask

  // a zeroed link flags only its unmasked positions; masks alternate between crossings
  task test_em_mask();
    bit [7:0] status[NUM_LINKS];
    crossing x;
    bring_up();
    for (int n = 0; n < 6; n++) begin
      int link = $urandom_range(0, NUM_LINKS - 1);
      foreach (status[j]) status[j] = STATUS_CLEAN;
      status[link] = n % 2 ? (8'd1 << PRESENT) | (8'd1 << CRC_OK) : (8'd1 << PRESENT) | (8'd1 << BCN_OK);
      idle_cycles(pick_gap());
      x = new_crossing(status, current_enable);
      // the reset table feeds positions 16 j to 16 j + 15 from strip link j
      for (int k = 0; k < GROUPS_PER_LINK && GROUPS_PER_LINK * link + k < NUM_POS; k++) begin
        int q = GROUPS_PER_LINK * link + k;
        x.em_mask[q] = (k + n) % 2;
        if (x.em_mask[q]) directed_unflagged.push_back(q);
        else directed_flagged.push_back(q);
      end
      drive_crossing(x, -1);
      // the directed lists belong to this crossing's image, three cycles on
      idle_cycles(4);
    end
    idle_cycles(16);
    run_traffic(num_crossings, 0, 1);
  endtask

  // four full maps that together make every group feed a position
  task test_sweep();
    int order[NUM_POS];
    int unsigned saved_mask_rate = mask_rate;
    for (int round = 0; round < 4; round++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (model.shadow_entry[g][0])
          write_group(g, random_group_fields(1'b0) & 32'h3FE, ACCEPTED_DISABLED);
      end
      foreach (order[q]) order[q] = q;
      order.shuffle();
      for (int q = 0; q < NUM_POS; q++) begin
        write_group((order[q] + 40 * round) % NUM_GROUPS, group_word_for(1, q), ACCEPTED_ENABLED);
      end
      if (round == 0) begin
        bring_up();
      end else begin
        mask_rate = 0;
        request_commit(0);
        token_countdown = 0;
        run_traffic(4, 1, 0);
        mask_rate = saved_mask_rate;
      end
    end
    foreach (group_seen[g]) begin
      if (!group_seen[g]) begin
        $error("group %0d never fed a checked position", g);
        errors++;
      end
    end
    foreach (position_seen[q]) begin
      if (!position_seen[q]) begin
        $error("position %0d never fed by a checked group", q);
        errors++;
      end
    end
    run_traffic(num_crossings, 0, 1);
  endtask

  // commits on consecutive crossings, each with its own table change written between them
  task test_commit();
    crossing x;
    for (int round = 0; round < commit_rounds; round++) begin
      int length = $urandom_range(2, 5);
      for (int n = 0; n < length; n++) begin
        x = random_crossing(1);
        x.token = 1;
        fork
          drive_crossing(x, -1);
          begin
            // after the copy of this crossing and done before word 0 of the next
            repeat (4) @(posedge vif.clk);
            if ($urandom_range(0, 2) == 0) begin
              int g = $urandom_range(0, NUM_GROUPS - 1);
              write_group(g, {22'd0, model.shadow_entry[g][9:1], ~model.shadow_entry[g][0]});
            end else begin
              write_group($urandom_range(0, NUM_GROUPS - 1), group_word_for(1, free_position()));
            end
          end
        join
      end
      run_traffic($urandom_range(1, 4), 0, 0);
    end
    run_traffic(num_crossings, 0, 1);
    if (commits_done < commit_rounds * 2) begin
      $error("only %0d commits in %0d rounds", commits_done, commit_rounds);
      errors++;
    end
  endtask

  task run();
    int groups_fed = 0;
    int positions_fed = 0;
    model = new();
    fork
      monitor();
      em_driver();
    join_none
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("crossings=%d", num_crossings)) num_crossings = 200;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 12;
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 0;
    if (!$value$plusargs("commit_rate=%d", commit_rate)) commit_rate = 3;
    if (!$value$plusargs("mask_rate=%d", mask_rate)) mask_rate = 30;
    if (!$value$plusargs("commit_rounds=%d", commit_rounds)) commit_rounds = 8;
    pending_writes = $test$plusargs("pending_writes");
    $display("strip map test %s seed %0d", test_name, seed);

    start_up($test$plusargs("random_start"));
    case (test_name)
      "random": test_random();
      "reset_table": test_reset_table();
      "conflict": test_conflict();
      "high_bits": test_high_bits();
      "same_position": test_same_position();
      "probation": test_probation();
      "crc_bcn": test_crc_bcn();
      "disabled": test_disabled();
      "commit": test_commit();
      "sweep": test_sweep();
      "em_mask": test_em_mask();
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
    if (images_checked != images_expected || images_checked < 10 || registers_checked < 10) begin
      $error("checked %0d images of %0d expected and %0d register accesses", images_checked,
             images_expected, registers_checked);
      errors++;
    end
    foreach (group_seen[g]) groups_fed += group_seen[g];
    foreach (position_seen[q]) positions_fed += position_seen[q];
    $display(
        "checked %0d rows, %0d images, %0d register accesses (%0d refused), %0d commits, %0d resets",
        rows_checked, images_checked, registers_checked, refusals_seen, commits_done, resets_done);
    $display(
        "register accesses in the first cycle after reset: %0d, group writes while a commit was pending: %0d",
        first_cycle_accesses, writes_while_pending);
    $display("groups seen feeding a position: %0d of %0d, positions seen fed: %0d of %0d",
             groups_fed, NUM_GROUPS, positions_fed, NUM_POS);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
  endtask

  function new(virtual strip_map_if vif);
    this.vif = vif;
    cg_write = new();
    cg_position = new();
  endfunction
endclass

module tb;

  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;

  strip_map_if vif (.clk(clk));
  strip_map_bench bench;

  bcp_strip_map dut (
      .clk               (clk),
      .rst_n             (vif.rst_n),
      .s_valid           (vif.s_valid),
      .s_index           (vif.s_index),
      .s_data            (vif.s_data),
      .s_token           (vif.s_token),
      .s_enable          (vif.s_enable),
      .s_status          (vif.s_status),
      .s_em_mask         (vif.s_em_mask),
      .m_row_valid       (vif.m_row_valid),
      .m_row_zeroed      (vif.m_row_zeroed),
      .m_row_enable      (vif.m_row_enable),
      .m_row_map_version (vif.m_row_map_version),
      .m_image_valid     (vif.m_image_valid),
      .m_image_strips    (vif.m_image_strips),
      .m_image_link_error(vif.m_image_link_error),
      .m_image_zeroed    (vif.m_image_zeroed),
      .s_reg_addr        (vif.s_reg_addr),
      .s_reg_wdata       (vif.s_reg_wdata),
      .s_reg_write       (vif.s_reg_write),
      .s_reg_read        (vif.s_reg_read),
      .s_reg_sel         (vif.s_reg_sel),
      .m_reg_rdata       (vif.m_reg_rdata),
      .m_reg_ack         (vif.m_reg_ack),
      .m_reg_err         (vif.m_reg_err)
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
