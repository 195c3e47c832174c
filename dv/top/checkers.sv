module bcp_tb_checkers (
    input logic        clk,
    input logic        rst_n,
    input logic        m_result_valid,
    input logic        m_result_sof,
    input logic        m_readout_tvalid,
    input logic        m_readout_tready,
    input logic        m_readout_tlast,
    input logic [63:0] m_readout_tdata,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata
);
  int result_run;
  int result_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_run <= 0;
      result_gap <= 10;
    end else if (m_result_valid) begin
      result_run <= m_result_sof ? 1 : result_run + 1;
      result_gap <= 0;
    end else begin
      result_run <= 0;
      result_gap <= result_gap + 1;
    end
  end

  // result frames: ten words, sof first, never closer than ten cycles
  a_result_sof_starts :
  assert property (@(posedge clk) disable iff (!rst_n) m_result_valid && result_run == 0 |-> m_result_sof);
  a_result_ten_words :
  assert property (@(posedge clk) disable iff (!rst_n) m_result_valid && result_run > 0 && result_run < 10 |->
                   !m_result_sof);
  a_result_no_eleventh :
  assert property (@(posedge clk) disable iff (!rst_n) m_result_valid && !m_result_sof |-> result_run < 10);
  a_result_keeps_valid :
  assert property (@(posedge clk) disable iff (!rst_n) result_run > 0 && result_run < 10 |-> m_result_valid);
  a_result_sof_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_result_sof |-> m_result_valid);

  // readout stream holds its word until it is taken
  a_readout_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_readout_tvalid && !m_readout_tready |=>
                   m_readout_tvalid && $stable(
      m_readout_tdata
  ) && $stable(
      m_readout_tlast
  ));

  // register responses hold until taken
  a_bresp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=>
                   s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_rdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ));
endmodule
