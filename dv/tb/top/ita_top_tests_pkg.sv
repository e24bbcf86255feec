// ita_top_tests_pkg: the top-level tests of Itasca-ESW, one class per test, selected by the
// plusarg +test=NAME in ita_tb_top.
package ita_top_tests_pkg;
  import ita_model_pkg::*;
  import ita_env_pkg::*;
  `include "ita_test_random_unicast.svh"
  `include "ita_test_reset_traffic.svh"
  `include "ita_test_buffer_exhaust.svh"
  `include "ita_test_line_rate.svh"
  `include "ita_test_parser_burst.svh"
  `include "ita_test_idle_latency.svh"
  `include "ita_test_model_parse.svh"
  `include "ita_test_table_writes.svh"
  `include "ita_test_table_range.svh"
  `include "ita_test_interrupts.svh"
  `include "ita_test_reset_domains.svh"
  `include "ita_test_driver.svh"
  `include "ita_test_routed.svh"
  `include "ita_test_route_change.svh"
  `include "ita_test_mc_random.svh"
  `include "ita_test_edits.svh"
  `include "ita_test_learning.svh"
  `include "ita_test_counters.svh"
  `include "ita_test_trace.svh"
  `include "ita_test_capture.svh"
  `include "ita_test_obs_exact.svh"
  `include "ita_test_trace_copies.svh"
  `include "ita_test_cap_join.svh"
  `include "ita_test_mc_target.svh"
  `include "ita_test_incast.svh"
  `include "ita_test_dwrr.svh"
  `include "ita_test_shaper.svh"
  `include "ita_test_slow_port.svh"
endpackage : ita_top_tests_pkg
