// ita_tb_ing_pkg: environment and tests of the aggregator testbench (one class per file).
package ita_tb_ing_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_model_pkg::*;
  import ita_env_pkg::*;
  import ita_dv_pkg::*;

  typedef class ita_ing_env;
  typedef class ita_ing_test_base;
  `include "ita_mac_drv.svh"
  `include "ita_inj_drv.svh"
  `include "ita_ing_sb.svh"
  `include "ita_ing_ta.svh"
  `include "ita_ing_env.svh"
  `include "ita_ing_test_base.svh"
  `include "ita_ing_test_linerate.svh"
  `include "ita_ing_test_mixed.svh"
  `include "ita_ing_test_overflow.svh"
  `include "ita_ing_test_inject.svh"
  `include "ita_ing_test_packer.svh"
  `include "ita_ing_test_reset.svh"
  `include "ita_ing_test_tbl.svh"
  `include "ita_ing_test_reset_inj.svh"
  `include "ita_ing_test_reset_multi.svh"
endpackage : ita_tb_ing_pkg
