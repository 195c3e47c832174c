`include "bcp_defines.vh"

package bcp_chain_pkg;
  import bcp_tb_pkg::*;

  `include "bcp_chain_test.svh"

endpackage
