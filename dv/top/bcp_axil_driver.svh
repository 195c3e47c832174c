typedef enum bit [1:0] {
  AXIL_OKAY   = 2'b00,
  AXIL_SLVERR = 2'b10
} bcp_axil_resp_e;

class bcp_axil_txn;
  bit write;
  bit [17:0] addr;
  bit [31:0] data;
  bit [1:0] resp;
  longint unsigned start_cycle;
  longint unsigned accept_cycle;
  longint unsigned end_cycle;
  bit done;
  bit decided;
  bit expect_known;
  bit [1:0] expect_resp;
  bit [31:0] expect_data;
endclass

// register addresses by name
function automatic bit [17:0] bcp_rx_addr(int link, int register);
  return 18'h01000 + 18'h40 * link + 4 * register;
endfunction

function automatic bit [17:0] bcp_align_link_addr(int link, int register);
  return 18'h02100 + 18'h20 * link + 4 * register;
endfunction

function automatic bit [17:0] bcp_slot_addr(int slot);
  return 18'h04000 + 4 * slot;
endfunction

function automatic bit [17:0] bcp_mask_addr(int word);
  return 18'h05000 + 4 * word;
endfunction

function automatic bit [17:0] bcp_thr_a_addr(int set, int bin);
  return 18'h08000 + 18'h100 * set + 8 * bin;
endfunction

function automatic bit [17:0] bcp_thr_b_addr(int set, int bin);
  return 18'h08004 + 18'h100 * set + 8 * bin;
endfunction

function automatic bit [17:0] bcp_col_bin_addr(int column);
  return 18'h09010 + 4 * column;
endfunction

function automatic bit [17:0] bcp_jet_thr_addr(int set, int bin);
  return 18'h0C000 + 18'h80 * set + 4 * bin;
endfunction

function automatic bit [17:0] bcp_noise_cut_addr(int bin);
  return 18'h0E000 + 4 * bin;
endfunction

function automatic bit [17:0] bcp_weight_cos_addr(int row);
  return 18'h0E100 + 4 * row;
endfunction

function automatic bit [17:0] bcp_weight_sin_addr(int row);
  return 18'h0E140 + 4 * row;
endfunction

function automatic bit [31:0] bcp_slot_value(bit enable, int phi, int eta, int layer);
  return {21'd0, layer[0], eta[3:0], phi[4:0], enable};
endfunction

class bcp_axil_driver;
  virtual bcp_dut_if vif;
  longint unsigned cycle;
  bcp_axil_txn write_q[$];
  bcp_axil_txn read_q[$];
  bcp_axil_txn bresp_q[$];
  bcp_axil_txn rresp_q[$];
  bcp_axil_txn done_q[$];
  bcp_axil_txn handshake_q[$];
  bcp_axil_txn aw_txn, ar_txn;
  bit aw_done, w_done, ar_seen;
  int unsigned timeout_cycles = 200;

  function new(virtual bcp_dut_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.s_axil_awaddr  <= '0;
    vif.s_axil_awvalid <= 1'b0;
    vif.s_axil_wdata   <= '0;
    vif.s_axil_wstrb   <= 4'hF;
    vif.s_axil_wvalid  <= 1'b0;
    vif.s_axil_bready  <= 1'b1;
    vif.s_axil_araddr  <= '0;
    vif.s_axil_arvalid <= 1'b0;
    vif.s_axil_rready  <= 1'b1;
  endfunction

  // transfers in flight when reset is asserted are finished with a dummy response
  function void flush();
    bcp_axil_txn all[$];
    all = {write_q, read_q, bresp_q, rresp_q};
    if (aw_txn != null) all.push_back(aw_txn);
    if (ar_txn != null) all.push_back(ar_txn);
    foreach (all[i]) begin
      all[i].resp = 2'b11;
      all[i].end_cycle = cycle;
      all[i].done = 1;
    end
    write_q.delete();
    read_q.delete();
    bresp_q.delete();
    rresp_q.delete();
    handshake_q.delete();
    aw_txn = null;
    ar_txn = null;
    idle();
  endfunction

  function bcp_axil_txn write_nb(bit [17:0] addr, bit [31:0] data);
    bcp_axil_txn txn = new();
    txn.write = 1;
    txn.addr  = addr;
    txn.data  = data;
    write_q.push_back(txn);
    return txn;
  endfunction

  function bcp_axil_txn read_nb(bit [17:0] addr);
    bcp_axil_txn txn = new();
    txn.addr = addr;
    read_q.push_back(txn);
    return txn;
  endfunction

  task write(bit [17:0] addr, bit [31:0] data, output bit [1:0] resp);
    bcp_axil_txn txn = write_nb(addr, data);
    wait (txn.done);
    resp = txn.resp;
  endtask

  task read(bit [17:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bcp_axil_txn txn = read_nb(addr);
    wait (txn.done);
    data = txn.data;
    resp = txn.resp;
  endtask

  // called at the rising edge after the design sampled the previous cycle
  function void drive(longint unsigned now);
    cycle = now;
    if (aw_txn != null && aw_done && w_done) begin
      bresp_q.push_back(aw_txn);
      aw_txn = null;
    end
    if (aw_done) vif.s_axil_awvalid <= 1'b0;
    if (w_done) vif.s_axil_wvalid <= 1'b0;
    if (ar_txn != null && ar_seen) begin
      rresp_q.push_back(ar_txn);
      ar_txn = null;
    end
    if (ar_seen) vif.s_axil_arvalid <= 1'b0;
    ar_seen = 0;
    if (aw_txn == null && write_q.size() > 0) begin
      aw_txn = write_q.pop_front();
      aw_txn.start_cycle = now;
      aw_done = 0;
      w_done = 0;
      vif.s_axil_awaddr  <= aw_txn.addr;
      vif.s_axil_awvalid <= 1'b1;
      vif.s_axil_wdata   <= aw_txn.data;
      vif.s_axil_wvalid  <= 1'b1;
    end
    if (ar_txn == null && read_q.size() > 0) begin
      ar_txn = read_q.pop_front();
      ar_txn.start_cycle = now;
      vif.s_axil_araddr  <= ar_txn.addr;
      vif.s_axil_arvalid <= 1'b1;
    end
  endfunction

  // called mid-cycle, after the outputs settled
  function void sample (longint unsigned now);
    if (vif.s_axil_bvalid) begin
      if (bresp_q.size() == 0) bcp_error("axi write response without a write");
      else begin
        bcp_axil_txn txn = bresp_q.pop_front();
        txn.resp = vif.s_axil_bresp;
        txn.end_cycle = now;
        txn.done = 1;
        done_q.push_back(txn);
      end
    end
    if (vif.s_axil_rvalid) begin
      if (rresp_q.size() == 0) bcp_error("axi read response without a read");
      else begin
        bcp_axil_txn txn = rresp_q.pop_front();
        txn.data = vif.s_axil_rdata;
        txn.resp = vif.s_axil_rresp;
        txn.end_cycle = now;
        txn.done = 1;
        done_q.push_back(txn);
      end
    end
    if (aw_txn != null) begin
      if (vif.s_axil_awvalid && vif.s_axil_awready) aw_done = 1;
      if (vif.s_axil_wvalid && vif.s_axil_wready) w_done = 1;
      if (aw_done && w_done) begin
        aw_txn.accept_cycle = now;
        handshake_q.push_back(aw_txn);
      end else if (now - aw_txn.start_cycle > timeout_cycles) begin
        bcp_error($sformatf("axi write 0x%05h: no handshake", aw_txn.addr));
        aw_txn.resp = 2'b11;
        aw_txn.done = 1;
        aw_txn = null;
        idle();
      end
    end
    if (ar_txn != null) begin
      if (vif.s_axil_arvalid && vif.s_axil_arready) begin
        ar_seen = 1;
        ar_txn.accept_cycle = now;
        handshake_q.push_back(ar_txn);
      end else if (now - ar_txn.start_cycle > timeout_cycles) begin
        bcp_error($sformatf("axi read 0x%05h: no handshake", ar_txn.addr));
        ar_txn.resp = 2'b11;
        ar_txn.done = 1;
        ar_txn = null;
        idle();
      end
    end
    foreach (bresp_q[i])
    if (now - bresp_q[i].accept_cycle > timeout_cycles) begin
      bcp_error($sformatf("axi write 0x%05h: no response", bresp_q[i].addr));
      bresp_q[i].resp = 2'b11;
      bresp_q[i].done = 1;
      bresp_q.delete(i);
      break;
    end
    foreach (rresp_q[i])
    if (now - rresp_q[i].accept_cycle > timeout_cycles) begin
      bcp_error($sformatf("axi read 0x%05h: no response", rresp_q[i].addr));
      rresp_q[i].resp = 2'b11;
      rresp_q[i].done = 1;
      rresp_q.delete(i);
      break;
    end
  endfunction
endclass
