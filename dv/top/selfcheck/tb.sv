`timescale 1ns / 1ps
`include "bcp_defines.vh"

// the model self-check on its own, for a machine without the design
module tb;
  import bcp_tb_pkg::*;

  initial begin
    bcp_model_check check = new();
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    check.run();
    if (bcp_error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", bcp_error_count);
    $finish;
  end
endmodule
