// port monitor and scoreboard: every output cycle and every register answer against the model

typedef struct {
  bit [15:0] addr;
  bit [1:0]  resp;
  bit [31:0] data;
} answer_t;

answer_t write_answers[$];
answer_t read_answers[$];
bit checking;
bit last_rst_n;
bit frame_clean;
bit frame_open;
int frame_words;
int last_rresp;
bit [31:0] last_rdata;

// errors are printed rather than raised, so every simulator goes on and shows the later ones
function automatic void report(string text);
  if (mismatches < 60) $display("ERROR: cycle %0d: %s", cycle, text);
  mismatches++;
endfunction

// sampled in the middle of each cycle, where the inputs and the registered outputs are settled
always @(negedge clk) begin
  longint t;
  bit write;
  bit read;
  bit [1:0] wresp;
  bit [1:0] rresp;
  bit [31:0] rdata;
  answer_t answer;
  bit [63:0] expect_data;
  bit expect_valid;
  bit expect_sof;

  t = cycle;

  // outputs of the cycle that ends at this edge
  if (checking) begin
    if (!last_rst_n && (s_axil_awready !== 0 || s_axil_wready !== 0 || s_axil_arready !== 0
                        || s_axil_bvalid !== 0 || s_axil_rvalid !== 0))
      report("bus outputs not idle in the cycle after a reset edge");
    model.predict(t, expect_data, expect_valid, expect_sof);
    if (m_link_valid !== expect_valid || m_link_sof !== expect_sof || m_link_data !== expect_data)
    begin
      report($sformatf(
             "link valid %b sof %b data %016h, expected %b %b %016h",
             m_link_valid,
             m_link_sof,
             m_link_data,
             expect_valid,
             expect_sof,
             expect_data
             ));
      frame_clean = 0;
    end
    if (expect_sof) begin
      frame_open  = 1;
      frame_words = 0;
      frame_clean = m_link_valid === 1 && m_link_sof === 1 && m_link_data === expect_data;
    end
    if (frame_open && expect_valid && ++frame_words == 10) begin
      if (frame_clean) frames_checked++;
      frame_open = 0;
    end
  end

  // register handshakes
  write = rst_n && s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready;
  read  = rst_n && s_axil_arvalid && s_axil_arready;
  if (checking && rst_n && ((s_axil_awvalid && s_axil_awready) != (s_axil_wvalid && s_axil_wready)))
    report("address and data of a write not taken together");
  model.step(t, rst_n, s_timing_valid, s_timing_bcr, s_sample_data, s_sample_valid, s_sample_sof,
             write, s_axil_awaddr, s_axil_wdata, read, s_axil_araddr, wresp, rresp, rdata);
  if (!rst_n) begin
    write_answers.delete();
    read_answers.delete();
    frame_open = 0;
  end
  if (write) write_answers.push_back('{addr: s_axil_awaddr, resp: wresp, data: s_axil_wdata});
  if (read) read_answers.push_back('{addr: s_axil_araddr, resp: rresp, data: rdata});

  if (checking && rst_n && s_axil_bvalid && s_axil_bready) begin
    if (write_answers.size() == 0) report("write response without a write");
    else begin
      answer = write_answers.pop_front();
      if (s_axil_bresp !== answer.resp)
        report($sformatf(
               "write %04h data %08h answered %0d, expected %0d",
               answer.addr,
               answer.data,
               s_axil_bresp,
               answer.resp
               ));
    end
  end
  if (checking && rst_n && s_axil_rvalid && s_axil_rready) begin
    if (read_answers.size() == 0) report("read response without a read");
    else begin
      answer = read_answers.pop_front();
      if (s_axil_rresp !== answer.resp || (answer.resp == OKAY && s_axil_rdata !== answer.data))
        report($sformatf(
               "read %04h answered %0d data %08h, expected %0d %08h",
               answer.addr,
               s_axil_rresp,
               s_axil_rdata,
               answer.resp,
               answer.data
               ));
      last_rresp = answer.resp;
      last_rdata = answer.data;
    end
  end

  sample_coverage();
  last_rst_n = rst_n;
  if (!rst_n) checking = 1;
end

// the inputs of the next cycle
always @(posedge clk) begin
  cycle++;
  feed_step();
  drive(cycle);
end
