// ita_tb_em_pkg: model, environment and tests of the exact-match engine testbench (one class
// per file).
package ita_tb_em_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_em_pkg::*;

  // Who executed a change of the table (coverage of the ordering rule): table access, or the
  // engine's own learn engine and aging sweeper (maintenance slots), or a lookup's hit-bit set.
  localparam int unsigned SRC_TA = 0;
  localparam int unsigned SRC_MNT = 1;
  localparam int unsigned SRC_HIT = 2;

  // How a lookup key was drawn.
  localparam int unsigned KEY_POOL = 0;  // a key written to the table
  localparam int unsigned KEY_NEAR_VID = 1;  // such a key with another VID
  localparam int unsigned KEY_NEAR_BIT = 2;  // such a key with one bit flipped
  localparam int unsigned KEY_RANDOM = 3;
  localparam int unsigned KEY_FOCUS = 4;  // a key of the bucket a test aims at

  `include "ita_em_hash.svh"
  `include "ita_em_model.svh"
  `include "ita_em_lkp.svh"
  `include "ita_em_ta_op.svh"
  `include "ita_em_env.svh"
  `include "ita_em_test_base.svh"
  `include "ita_em_test_smoke.svh"
  `include "ita_em_test_capacity.svh"
  `include "ita_em_test_raw.svh"
  `include "ita_em_test_hash.svh"
  `include "ita_em_test_reset.svh"
  `include "ita_em_test_order.svh"
  `include "ita_em_test_learn.svh"
  `include "ita_em_test_notify.svh"
  `include "ita_em_test_age.svh"
endpackage : ita_tb_em_pkg
