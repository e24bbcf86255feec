// ita_tb_prs_pkg: environment and tests of the parser testbench (one class per file).
package ita_tb_prs_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_model_pkg::*;
  import ita_env_pkg::*;
  import ita_dv_pkg::*;

  `include "ita_prs_sb.svh"
  `include "ita_prs_cov.svh"
  `include "ita_prs_env.svh"
  `include "ita_prs_test_base.svh"
  `include "ita_prs_test_corpus.svh"
  `include "ita_prs_test_random.svh"
  `include "ita_prs_test_collide.svh"
  `include "ita_prs_test_backpressure.svh"
  `include "ita_prs_test_reset.svh"
  `include "ita_prs_test_latency.svh"
  `include "ita_prs_test_rate.svh"
  `include "ita_prs_test_coll_stage.svh"
endpackage : ita_tb_prs_pkg
