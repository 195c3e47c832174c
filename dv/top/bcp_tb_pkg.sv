`include "bcp_defines.vh"

package bcp_tb_pkg;

  `include "bcp_tb_types.svh"
  `include "bcp_axil_driver.svh"
  `include "bcp_link_driver.svh"
  `include "bcp_timing_driver.svh"
  `include "bcp_result_monitor.svh"
  `include "bcp_rt_model.svh"
  `include "bcp_strip_driver.svh"
  `include "bcp_model_check.svh"
  `include "bcp_jet_model.svh"
  `include "bcp_play_model.svh"
  `include "bcp_ro_model.svh"
  `include "bcp_rt_scoreboard.svh"
  `include "bcp_ro_monitor.svh"
  `include "bcp_ro_scoreboard.svh"
  `include "bcp_coverage.svh"
  `include "bcp_jet_monitor.svh"
  `include "bcp_jet_scoreboard.svh"
  `include "bcp_env.svh"
  `include "bcp_tests_rt.svh"
  `include "bcp_tests_strip.svh"
  `include "bcp_tests_ro.svh"
  `include "bcp_tests_pb.svh"
  `include "bcp_tests_jet.svh"

endpackage
