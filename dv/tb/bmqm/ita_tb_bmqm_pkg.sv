// ita_tb_bmqm_pkg: environment and tests of the BM/QM testbench (one class per file).
//
// CFG is the configuration under test, `ITA_CFG; a build with +define+ITA_TB_NPDS=N gives
// it N packet descriptors instead (a descriptor pool smaller than the buffer, where the
// descriptors run out before the cells).
package ita_tb_bmqm_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;

  function automatic cfg_t tb_cfg();
    cfg_t c;
    c = `ITA_CFG;
`ifdef ITA_TB_NPDS
    c.NPDS = `ITA_TB_NPDS;
`endif
    return c;
  endfunction

  localparam cfg_t CFG = tb_cfg();

  // Fixed figures of the chapters, typed in here rather than taken from the units' packages:
  // cell read latency 3 ("Buffer manager", Interfaces; "Interfaces between units"), dequeue
  // latency 2 ("Queue manager", Pipeline and latency), a table access claims its bank after
  // 16 cycles ("Buffer manager", Hazards), descriptor to enqueue 4, last word to enqueue 5
  // (6 with a flush cycle), join to o_res_credit 1 and to o_enq 3, copy request to its
  // result 3 ("Buffer manager", Pipeline and latency; Enqueue stage and admission), at least
  // 32 cycles from one read hold to the next ("Buffer manager", Read hold, Spacing), the
  // wait bound of a held write, a walker step and a final, 96 cycles ("Buffer manager", Wait
  // bounds), reset release to the replicator's o_init_done REP_ENTRIES + 1 ("Multicast
  // replicator", Pipeline and latency), a walk queue of 16 dropped frames ("Buffer manager",
  // Function, Freeing).
  localparam int unsigned SPEC_RD_LAT = 3;
  localparam int unsigned SPEC_DEQ_LAT = 2;
  localparam int unsigned SPEC_TA_WAIT = 16;
  localparam int unsigned SPEC_D2E_LAT = 4;
  localparam int unsigned SPEC_L2E_LAT = 5;
  localparam int unsigned SPEC_L2E_FLUSH_LAT = 6;
  localparam int unsigned SPEC_J2E_LAT = 3;
  localparam int unsigned SPEC_MC_RES_LAT = 3;
  localparam int unsigned SPEC_HOLD_GAP = 32;
  localparam int unsigned SPEC_CLAIM_MAX = 96;
  localparam int unsigned SPEC_WALK_D = 16;

  typedef class ita_bmqm_sb;
  typedef class ita_bmqm_res;
  typedef class ita_bmqm_sched;
  typedef class ita_bmqm_disp;
  typedef class ita_bmqm_ta_item;

  `include "ita_bmqm_frame.svh"
  `include "ita_bmqm_word.svh"
  `include "ita_bmqm_core_drv.svh"
  `include "ita_bmqm_res.svh"
  `include "ita_bmqm_sched.svh"
  `include "ita_bmqm_disp.svh"
  `include "ita_bmqm_ta_item.svh"
  `include "ita_bmqm_ta.svh"
  `include "ita_bmqm_ped_evt.svh"
  `include "ita_bmqm_sb.svh"
  `include "ita_bmqm_env.svh"
  `include "ita_bmqm_test_base.svh"
  `include "ita_bmqm_test_smoke.svh"
  `include "ita_bmqm_test_random.svh"
  `include "ita_bmqm_test_sameq.svh"
  `include "ita_bmqm_test_exhaust.svh"
  `include "ita_bmqm_test_errors.svh"
  `include "ita_bmqm_test_reset.svh"
  `include "ita_bmqm_test_bank.svh"
  `include "ita_bmqm_test_claim.svh"
  `include "ita_bmqm_test_mcast.svh"
  `include "ita_bmqm_test_adm.svh"
  `include "ita_bmqm_test_bound.svh"
  `include "ita_bmqm_test_rate.svh"
  `include "ita_bmqm_test_reserve.svh"
endpackage : ita_tb_bmqm_pkg
