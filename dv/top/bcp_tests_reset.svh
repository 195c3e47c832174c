class bcp_tests_reset extends bcp_tests_side;
  localparam bit [17:0] AddrScratch = 18'h0003C;
  localparam bit [17:0] AddrTowerOffset = 18'h0A000;
  localparam bit [17:0] AddrResultOffset = 18'h0A004;
  localparam bit [17:0] AddrTowerSlices = 18'h0A008;
  localparam bit [17:0] AddrResultSlices = 18'h0A00C;
  localparam bit [17:0] AddrSideSlices = 18'h0A01C;
  localparam int Latency = 40;

  int unsigned delay;
  int unsigned resets_done;
  int unsigned resets_in_access;

  function new(bcp_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "reset_side_walk": side_walk();
      "reset_random": random_points();
      default: bcp_error($sformatf("unknown test %s", name));
    endcase
  endtask

  // towers, latency, both side inputs, readout slices with side slices, and accepts at random
  task configure();
    int unsigned target;
    int slack[2];
    foreach (slack[k]) slack[k] = $urandom_range(12);
    traffic_setup(Latency, slack[0], slack[1], delay);
    write(AddrTowerOffset, 1);
    write(AddrTowerSlices, 1);
    write(AddrResultOffset, 1);
    write(AddrResultSlices, 3);
    write(AddrSideSlices, 3);
    set_side(2'b11, delay, $urandom_range(255));
    side_commit(4, target);
    env.timing.accept_per_mille   = 150;
    env.timing.min_accept_spacing = 4;
    env.ro_monitor.set_backpressure(30);
  endtask

  // the next side release the model plans with both inputs enabled
  function longint unsigned next_side_release();
    foreach (env.side_model.waiting[i])
    if (env.side_model.waiting[i].side_release > env.cycle + 4 &&
        env.side_model.waiting[i].tables.enable == 2'b11)
      return env.side_model.waiting[i].side_release;
    return 0;
  endfunction

  // one cycle of reset in the next cycle, with a register write and read presented in the first
  // cycle after it
  task reset_one_cycle();
    bcp_axil_txn write_txn, read_txn;
    bit [31:0] value = $urandom();
    bit [31:0] data;
    if (env.in_reset) bcp_error("testbench: reset requested during a reset");
    env.hard_reset(1);
    wait (env.in_reset);
    write_txn = env.axil.write_nb(AddrScratch, value);
    read_txn  = env.axil.read_nb(AddrSideEnable);
    wait (write_txn.done && read_txn.done);
    if (env.reset_release_cycle != env.reset_start_cycle + 1)
      bcp_error($sformatf(
                "testbench: reset from cycle %0d released in %0d, one cycle planned",
                env.reset_start_cycle,
                env.reset_release_cycle
                ));
    if (write_txn.start_cycle != env.reset_release_cycle ||
        read_txn.start_cycle != env.reset_release_cycle)
      bcp_error($sformatf(
                "testbench: accesses presented in cycles %0d and %0d, first cycle after reset %0d",
                write_txn.start_cycle,
                read_txn.start_cycle,
                env.reset_release_cycle
                ));
    if (write_txn.resp != 2'b00 || read_txn.resp != 2'b00)
      bcp_error($sformatf(
                "accesses in the first cycle after reset answered %0d and %0d",
                write_txn.resp,
                read_txn.resp
                ));
    if (read_txn.data != 0)
      bcp_error($sformatf("SIDE_ENABLE reads %08h in the first cycle after reset", read_txn.data));
    read(AddrScratch, data);
    if (data != value)
      bcp_error($sformatf(
                "SCRATCH reads %08h after a write in the first cycle after reset, %08h written",
                data,
                value
                ));
    resets_done++;
    $display("reset %0d in cycle %0d, accesses answered in cycles %0d and %0d", resets_done,
             env.reset_start_cycle, write_txn.end_cycle, read_txn.end_cycle);
  endtask

  // traffic owed at the reset: a side release under way or planned
  function bit in_traffic();
    return env.side_model.waiting.size() > 0 || env.side_model.releasing.size() > 0;
  endfunction

  // one reset in each cycle from offset first to last of a side release S, where S + 2 + w
  // carries lane word w and the side frame leaves from S + 16
  task side_walk();
    int first = -2;
    int last = 27;
    void'($value$plusargs("side_delay=%d", delay));
    void'($value$plusargs("first_offset=%d", first));
    void'($value$plusargs("last_offset=%d", last));
    env.max_cycles = 4000000;
    start(100);
    configure();
    for (int offset = first; offset <= last; offset++) begin
      longint unsigned release_cycle;
      settle(20);
      release_cycle = next_side_release();
      if (release_cycle == 0) begin
        bcp_error($sformatf("offset %0d: no side release planned with both inputs", offset));
        continue;
      end
      env.wait_until(longint'(release_cycle) + longint'(offset) - 1);
      if (!in_traffic())
        bcp_error($sformatf("offset %0d: no side frame owed at the reset", offset));
      $display("reset in cycle %0d, side release in %0d", env.cycle + 1, release_cycle);
      reset_one_cycle();
      configure();
    end
    settle(12);
    $display(
        "summary: %0d one-cycle resets, offsets %0d to %0d from a side release, SIDE_DELAY %0d",
        resets_done, first, last, delay);
  endtask

  // resets at random cycles, some a few cycles after the configuration, most in steady traffic
  task random_points();
    int resets = 40;
    void'($value$plusargs("resets=%d", resets));
    env.max_cycles = 4000000;
    start(100);
    for (int n = 0; n < resets; n++) begin
      delay = $urandom_range(3) == 0 ? 0 : $urandom_range(120);
      // every fourth reset comes while the configuration writes are under way
      if (n % 4 == 3) begin
        fork
          begin
            fork
              configure();
            join_none
            env.wait_cycles($urandom_range(1500, 10));
            disable fork;
          end
        join
        if (env.axil.aw_txn != null || env.axil.bresp_q.size() > 0 || env.axil.write_q.size() > 0)
          resets_in_access++;
        reset_one_cycle();
        continue;
      end
      configure();
      if ($urandom_range(3) == 0) env.wait_cycles($urandom_range(30));
      else env.wait_cycles($urandom_range(400, 40));
      if (!in_traffic()) bcp_error($sformatf("reset %0d: no side frame owed at the reset", n));
      reset_one_cycle();
    end
    configure();
    settle(12);
    $display("summary: %0d one-cycle resets at random points, %0d with a register write under way",
             resets_done, resets_in_access);
    if (resets >= 4 && resets_in_access == 0)
      bcp_error("testbench: no reset came with a register write under way");
  endtask
endclass
