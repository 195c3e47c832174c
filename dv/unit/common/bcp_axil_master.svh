// AXI4-Lite master of the control benches, included in the bench module, which provides clk,
// cycle, bus_rng and the s_axil_* signals

task automatic axi_write(bit [17:0] addr, bit [31:0] data, output bit [1:0] resp);
  int order = bus_rng.range(0, 2);
  int delay = bus_rng.range(0, 3);
  int step = 0;
  bit done = 0;
  longint start = cycle;

  // step off the edge so these drives never share a time step with the previous transfer's
  #1;
  while (!done) begin
    s_axil_awaddr  <= addr | 18'(bus_rng.range(0, 3));
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'(bus_rng.next());
    s_axil_awvalid <= (order != 2) || (step >= delay);
    s_axil_wvalid  <= (order != 1) || (step >= delay);
    @(posedge clk);
    step++;
    if (s_axil_awvalid && s_axil_awready) done = 1;
    if (cycle - start > 200) $fatal(1, "write %05h not accepted", addr);
  end
  s_axil_awvalid <= 0;
  s_axil_wvalid  <= 0;
  delay = bus_rng.range(0, 3);
  s_axil_bready <= (delay == 0);
  do begin
    @(posedge clk);
    if (delay > 0) delay--;
    if (cycle - start > 200) $fatal(1, "write %05h not answered", addr);
    s_axil_bready <= (delay == 0);
  end while (!(s_axil_bvalid && s_axil_bready));
  resp = s_axil_bresp;
  s_axil_bready <= 0;
endtask

task automatic axi_read(bit [17:0] addr, output bit [31:0] data, output bit [1:0] resp);
  int delay;
  longint start = cycle;

  #1;
  s_axil_araddr  <= addr | 18'(bus_rng.range(0, 3));
  s_axil_arvalid <= 1;
  do begin
    @(posedge clk);
    if (cycle - start > 200) $fatal(1, "read %05h not accepted", addr);
  end while (!(s_axil_arvalid && s_axil_arready));
  s_axil_arvalid <= 0;
  delay = bus_rng.range(0, 3);
  s_axil_rready <= (delay == 0);
  do begin
    @(posedge clk);
    if (delay > 0) delay--;
    if (cycle - start > 200) $fatal(1, "read %05h not answered", addr);
    s_axil_rready <= (delay == 0);
  end while (!(s_axil_rvalid && s_axil_rready));
  data = s_axil_rdata;
  resp = s_axil_rresp;
  s_axil_rready <= 0;
endtask
