module bcp_readout_pipe_sva (
    input logic clk,
    input logic rst_n,
    input logic m_acc_valid,
    input logic s_acc_resp_valid,
    input logic s_row_valid,
    input logic result_last,
    input logic s_xing_valid,
    input logic s_xing_commit
);

  // the commit flag only ever rides a crossing record
  assert property (@(posedge clk) disable iff (!rst_n) s_xing_commit |-> s_xing_valid);

  // the derandomizer answers every accept in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n) m_acc_valid |=> s_acc_resp_valid);
  assert property (@(posedge clk) disable iff (!rst_n) s_acc_resp_valid |-> $past(m_acc_valid));

  // rows of one crossing are at least ten cycles apart
  assert property (@(posedge clk) disable iff (!rst_n) s_row_valid |=> !s_row_valid [* 9]);
  assert property (@(posedge clk) disable iff (!rst_n) result_last |=> !result_last [* 9]);

endmodule

module bcp_readout_pipe_copy_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       imm_push,
    input logic       imm_full,
    input logic       def_push,
    input logic       def_full,
    input logic       take_imm,
    input logic       take_def,
    input logic       wr_valid,
    input logic       any_written_reg,
    input logic [9:0] last_seq_reg,
    input logic [9:0] copy_seq
);

  logic [9:0] lag;
  assign lag = last_seq_reg - copy_seq;

  // slice queues never overrun
  assert property (@(posedge clk) disable iff (!rst_n) !(imm_push && imm_full));
  assert property (@(posedge clk) disable iff (!rst_n) !(def_push && def_full));

  // a slice is read once its crossing is settled and before its row is reused
  assert property (@(posedge clk) disable iff (!rst_n) take_imm || take_def |-> any_written_reg && lag < 256);
  assert property (@(posedge clk) disable iff (!rst_n) !(take_imm && take_def));
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !take_imm && !take_def);

endmodule

bind bcp_readout_pipe bcp_readout_pipe_sva u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_acc_valid     (m_acc_valid),
    .s_acc_resp_valid(s_acc_resp_valid),
    .s_row_valid     (s_row_valid),
    .result_last     (result_last),
    .s_xing_valid    (s_xing_valid),
    .s_xing_commit   (s_xing_commit)
);

bind bcp_readout_pipe_copy bcp_readout_pipe_copy_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .imm_push       (imm_push),
    .imm_full       (imm_full),
    .def_push       (def_push),
    .def_full       (def_full),
    .take_imm       (take_imm),
    .take_def       (take_def),
    .wr_valid       (wr_valid),
    .any_written_reg(any_written_reg),
    .last_seq_reg   (last_seq_reg),
    .copy_seq       (copy_seq)
);
