// register bus master of the unit benches, included in the bench module, which provides step(),
// errors, the s_reg_* requests and the m_reg_* answers, with one bit of s_reg_sel, m_reg_ack and
// m_reg_err and one word of m_reg_rdata a target; one access at a time, as control issues them

task automatic reg_access(int target, bit write, int unsigned byte_addr, int unsigned data,
                          output int unsigned rdata, output bit err);
  int wait_cycles = 1;

  s_reg_sel         = '0;
  s_reg_sel[target] = 1'b1;
  s_reg_addr        = 16'(byte_addr >> 2);
  s_reg_wdata       = data;
  s_reg_write       = write;
  s_reg_read        = !write;
  step();
  s_reg_write = 1'b0;
  s_reg_read  = 1'b0;

  // answer one to eight cycles after the request, for one cycle
  while (m_reg_ack[target] !== 1'b1) begin
    if (wait_cycles == 8) begin
      errors++;
      $error("no register answer for address %h within eight cycles", byte_addr);
      break;
    end
    wait_cycles++;
    step();
  end
  rdata = m_reg_rdata[target*`BCP_REG_DATA_W+:`BCP_REG_DATA_W];
  err   = m_reg_err[target];
  step();
  if (m_reg_ack[target] !== 1'b0) begin
    errors++;
    $error("register answer for address %h held past one cycle", byte_addr);
  end

  s_reg_sel   = '0;
  s_reg_addr  = 16'($urandom);
  s_reg_wdata = $urandom;
  if ($urandom % 2) step();
endtask

// one access against the answer the bench's model expects
task automatic reg_check_access(int target, bit write, int unsigned byte_addr, int unsigned data,
                                int unsigned expected, bit expected_err);
  int unsigned rdata;
  bit err;

  reg_access(target, write, byte_addr, data, rdata, err);
  if (err !== expected_err || (!write && !expected_err && rdata !== expected)) begin
    errors++;
    $error("register %s %h data %h: expected err %b data %h, seen err %b data %h",
           write ? "write" : "read", byte_addr, data, expected_err, expected, err, rdata);
  end
endtask
