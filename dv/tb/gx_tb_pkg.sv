// Testbench package

package gx_tb_pkg;
  `include "gx_types.svh"
  `include "gx_docgen.svh"
  `include "gx_querygen.svh"
  `include "gx_model.svh"
  `include "gx_compiler.svh"
  `include "gx_image_sim.svh"
  `include "gx_axis_driver.svh"
  `include "gx_result_monitor.svh"
  `include "gx_axil_agent.svh"
  `include "gx_scoreboard.svh"
  `include "gx_coverage.svh"
  `include "gx_env.svh"
  `include "gx_tests_corner.svh"
  `include "gx_tests_ctl.svh"
  `include "gx_tests_loop.svh"
  `include "gx_tests_stream.svh"
  `include "gx_tests_probe_end.svh"
  `include "gx_tests_probe_loop.svh"
  `include "gx_tests_spread.svh"
  `include "gx_tests.svh"
endpackage
