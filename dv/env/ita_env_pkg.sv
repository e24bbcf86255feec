// ita_env_pkg: the class-based verification environment of Itasca-ESW (agents, sequences,
// register layer, scoreboard, coverage, environment and the test base class).
package ita_env_pkg;
  import ita_model_pkg::*;
  `include "ita_tb_vifs.svh"
  `include "ita_hdr_stack.svh"
  `include "ita_mac_driver.svh"
  `include "ita_mac_monitor.svh"
  `include "ita_cpu_agent.svh"
  `include "ita_axil_master.svh"
  `include "ita_reg_layer.svh"
  `include "ita_lpm_programmer.svh"
  `include "ita_coverage.svh"
  `include "ita_core_monitor.svh"
  `include "ita_scoreboard.svh"
  `include "ita_env.svh"
  `include "ita_bridge_setup.svh"
  `include "ita_route_setup.svh"
  `include "ita_seq_fixed.svh"
  `include "ita_seq_unicast.svh"
  `include "ita_seq_routed.svh"
  `include "ita_test_base.svh"
endpackage : ita_env_pkg
