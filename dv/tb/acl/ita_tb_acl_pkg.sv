// ita_tb_acl_pkg: model, environment and tests of the ACL testbench (one class per file).
// CFG is the configuration under test, `ITA_CFG. The model takes nothing from the unit's
// package but type declarations: key layout, action checks, latencies and table layout are
// typed in here from the specification chapter "Ternary ACL".
package ita_tb_acl_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_acl_pkg::*;

  localparam cfg_t CFG = `ITA_CFG;
  localparam bit IS_EDGE = (CFG == CFG_EDGE);
  // Figures of the chapter: slots (section "Slots and entries"), ACL_LATENCY (sections
  // "Interfaces" and "Pipeline and latency"), response latencies (section "Table access").
  localparam int unsigned SPEC_NSLOTS = IS_EDGE ? 512 : 16;
  localparam int unsigned SPEC_LAT = 8;
  localparam int unsigned SPEC_RSP_LAT = 3;
  localparam int unsigned SPEC_COMMIT_LAT = 8;
  localparam logic [7:0] SPEC_TBL_ENTRY = 8'hA0;
  localparam logic [7:0] SPEC_TBL_CFG = 8'hA1;
  localparam int unsigned SPEC_CPU_PORT = cpu_port(CFG);
  localparam int unsigned SPEC_NQ = CFG.NQUEUES;

  typedef logic [255:0] key_t;
  typedef logic [31:0] act_t;

  // A slot as the model holds it; the *_known bits say whether the chapter defines the bit's
  // read-back value in the slot's current state.
  typedef struct {
    key_t value;
    key_t mask;
    bit   valid;
    bit   upper;
    bit   ipv6;
    act_t act;
    bit   ipv6_known;
    bit   act_known;
  } slot_m_t;

  // An expected result.
  typedef struct packed {
    logic        hit;
    int unsigned idx;
    act_t        act;
  } exp_t;

  // An expected result with the lookup's bytes; two = 1 when a commit is in flight (the old
  // table o or the new one n, never a mix).
  typedef struct {
    bit     two;
    exp_t   o;
    exp_t   n;
    int     id;
    len_t   len;
    longint cyc;
  } lexp_t;

  typedef class ita_acl_env;
  typedef class ita_acl_test_base;

  `include "ita_acl_model.svh"
  `include "ita_acl_env.svh"
  `include "ita_acl_test_base.svh"
  `include "ita_acl_test_random.svh"
  `include "ita_acl_test_update.svh"
  `include "ita_acl_test_ipv6.svh"
  `include "ita_acl_test_reset.svh"
endpackage : ita_tb_acl_pkg
