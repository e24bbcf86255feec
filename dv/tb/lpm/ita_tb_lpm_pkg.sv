// ita_tb_lpm_pkg: model, route programmer, environment and tests of the prefix-match engine
// testbench (one class per file).
package ita_tb_lpm_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // Entry layout of TBL_LPM_NODE and TBL_LPM_ROOT (chapter "Prefix-match engine (LPM)",
  // entry format), written here from the chapter, not taken from the engine's package.
  localparam int unsigned E_NHOP_LSB = 0;
  localparam int unsigned E_NHVLD_BIT = 12;
  localparam int unsigned E_CHILD_LSB = 16;
  localparam int unsigned E_CVLD_BIT = 28;
  localparam int unsigned N_LEVELS = 8;
  localparam int unsigned N_ENTRIES = 256;
  localparam int unsigned DRAIN_CYCLES = 11;  // the chapter's drain count (latency + 2)
  localparam int unsigned CLAIM_WAIT = 16;  // the chapter's claim wait
  localparam int unsigned LATENCY = 9;  // the chapter's fixed lookup latency

  `include "ita_lpm_model.svh"
  `include "ita_lpm_node.svh"
  `include "ita_lpm_prog.svh"
  `include "ita_lpm_env.svh"
  `include "ita_lpm_test_base.svh"
  `include "ita_lpm_test_capacity.svh"
  `include "ita_lpm_test_update.svh"
  `include "ita_lpm_test_drain.svh"
  `include "ita_lpm_test_stall.svh"
  `include "ita_lpm_test_errors.svh"
  `include "ita_lpm_test_reset.svh"
endpackage : ita_tb_lpm_pkg
