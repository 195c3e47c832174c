// a leaf chip feeds input A of its parent; input B of the parent has a driver of its own
class bcp_chain_test;
  bcp_env child, parent;
  bcp_tests_side child_tests, parent_tests;
  int link_delay;
  int latency = 40;
  int unsigned child_delay, parent_delay;
  int slack;
  localparam bit [7:0] ChildId = 1;
  localparam bit [7:0] ParentId = 2;
  localparam bit [7:0] SiblingId = 3;

  function new(virtual bcp_dut_if child_if, virtual bcp_dut_if parent_if, int link_delay);
    this.link_delay = link_delay;
    child = new(child_if);
    parent = new(parent_if);
    child.side_monitor.name = "child side";
    child.side_scoreboard.name = "child side";
    parent.side_monitor.name = "parent side";
    parent.side_scoreboard.name = "parent side";
    child_tests = new(child);
    parent_tests = new(parent);
  endfunction

  task run(string name);
    int crossings = 120;
    int unsigned target;
    void'($value$plusargs("crossings=%d", crossings));
    case (name)
      "chain_1": slack = 0;
      "chain_2": if (!$value$plusargs("slack=%d", slack)) slack = $urandom_range(63, 1);
      "chain_3": slack = 64;
      default: begin
        bcp_error($sformatf("unknown test %s", name));
        return;
      end
    endcase
    child_delay  = $urandom_range(120);
    parent_delay = child_delay + 19 + link_delay + slack;
    $display("chain: link delay %0d, SIDE_DELAY %0d at the child and %0d at the parent, slack %0d",
             link_delay, child_delay, parent_delay, slack);

    // both chips start on one timing and one latency
    fork
      child_tests.start(crossings / 2);
      parent_tests.start(crossings / 2);
    join
    setup(child_tests, 2'b00, child_delay, ChildId);
    setup(parent_tests, 2'b11, parent_delay, ParentId);
    parent.side_driver.set_active(2'b10);
    parent.side_driver.chip_ids[1] = '{SiblingId};
    // the sibling's lists carry no flags, so a tree error at the parent has a cause the test can see
    parent.side_driver.flag_per_mille = 0;
    parent.side_driver.set_slack(1, latency + 39 + parent_delay, $urandom_range(60), 30, 3);
    fork
      begin
        int unsigned t;
        child_tests.side_commit(4, t);
      end
      begin
        int unsigned t;
        parent_tests.side_commit(4, t);
      end
    join
    child_tests.settle(crossings);
    check_hop(40);
    if (parent.side_scoreboard.used_frames[0] < crossings - 10)
      bcp_error($sformatf(
                "input A of the parent used in %0d frames", parent.side_scoreboard.used_frames[0]));

    // one cycle short of the per-hop rule: the child's frames are never released intact
    if (name == "chain_1") begin
      int unsigned used = parent.side_scoreboard.used_frames[0];
      parent_tests.write(18'h03004, parent_delay - 1);
      parent_tests.side_commit(4, target);
      child_tests.settle(20);
      if (parent.side_scoreboard.seen_log.size() < 10)
        bcp_error("slack -1: fewer than ten parent frames");
      else
        for (int n = 1; n <= 10; n++) begin
          bcp_side_frame f = parent.side_scoreboard.seen_log[parent.side_scoreboard.seen_log.size()-n];
          if (!f.words[0][14])
            bcp_error(
                $sformatf(
                "slack -1, bunch %0d: input A not zeroed (%016h)", f.words[0][11:0], f.words[0]));
        end
    end
    // a word waits s + 2 cycles in the lane, so at slack 87 the lane would hold 89 words, more
    // than the 88 it keeps, and overflows
    if (name == "chain_3") begin
      bit [31:0] data;
      parent_tests.write(18'h03004, parent_delay + 23);
      parent_tests.side_commit(4, target);
      child_tests.settle(30);
      if (parent.side_model.lanes[0].overflows == 0)
        bcp_error("slack 87: the parent's model saw no overflow on input A");
      parent_tests.read(18'h03108, data);
      if (data != parent.side_model.lanes[0].overflows)
        bcp_error($sformatf(
                  "slack 87: OVERFLOWS of input A %0d, expected %0d",
                  data,
                  parent.side_model.lanes[0].overflows
                  ));
    end
    child_tests.settle(2);
    child.finish();
    parent.finish();
  endtask

  task setup(bcp_tests_side t, bit [1:0] enable, int unsigned delay, bit [7:0] chip_id);
    t.env.links.towers.mode = TOWERS_CLUSTERED;
    t.program_loose(40);
    for (int link = 0; link < 12; link++) t.env.links.set_skew(link, $urandom_range(latency - 3));
    t.set_latency(latency);
    t.set_side(enable, delay, chip_id);
  endtask

  // the child's objects reach the parent in the child's order, all of them while the parent's
  // frame has room
  function void check_hop(int frames);
    int checked = 0;
    for (int i = parent.side_scoreboard.seen_log.size() - 1; i >= 0 && checked < frames; i--) begin
      bcp_side_frame p = parent.side_scoreboard.seen_log[i];
      bcp_side_frame c = child_tests.seen_side(p.words[0][11:0]);
      bcp_word_t from_child[$];
      int child_objects = 0;
      int parent_objects = 0;
      if (c == null || p.words[0][14]) continue;
      checked++;
      for (int w = 1; w <= 8; w++) begin
        parent_objects += p.words[w][0];
        if (p.words[w][0] && p.words[w][55:48] == ChildId) from_child.push_back(p.words[w]);
      end
      for (int w = 1; w <= 8; w++) child_objects += c.words[w][0];
      if (parent_objects < 8 && from_child.size() != child_objects)
        bcp_error($sformatf(
                  "bunch %0d: %0d of the child's %0d objects reached the parent",
                  p.words[0][11:0],
                  from_child.size(),
                  child_objects
                  ));
      foreach (from_child[n])
      if (from_child[n] != c.words[1+n])
        bcp_error($sformatf(
                  "bunch %0d: child object %0d is %016h at the parent, %016h at the child",
                  p.words[0][11:0],
                  n,
                  from_child[n],
                  c.words[1+n]
                  ));
      if (p.words[0][13] && !c.words[0][13] && !p.words[0][15] && !parent_result_zeroed(
              p.words[0][11:0]
          ))
        bcp_error($sformatf("bunch %0d: tree error at the parent without a cause", p.words[0][11:0]
                  ));
    end
    if (checked < frames) bcp_error($sformatf("only %0d parent frames with input A used", checked));
  endfunction

  function bit parent_result_zeroed(int unsigned bunch);
    bcp_result_frame r = parent_tests.seen_result(bunch);
    return r == null || r.words[9][54:33] != 0;
  endfunction
endclass
