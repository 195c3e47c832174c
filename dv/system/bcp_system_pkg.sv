`include "bcp_defines.vh"

package bcp_system_pkg;
  import bcp_tb_pkg::*;

  `include "bcp_pulse_lane.svh"
  `include "bcp_system_test.svh"

endpackage
