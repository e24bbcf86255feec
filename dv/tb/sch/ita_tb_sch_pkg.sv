// ita_tb_sch_pkg: environment, chapter model and tests of the scheduler testbench (one class
// per file). CFG is the configuration under test, `ITA_CFG.
package ita_tb_sch_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_sch_pkg::*;

  localparam cfg_t CFG = `ITA_CFG;
  localparam bit IS_EDGE = (CFG == CFG_EDGE);
  localparam int unsigned NP = all_ports(CFG);
  localparam int unsigned NMAC = CFG.NPORTS;
  localparam int unsigned QPP = CFG.NQUEUES;
  localparam int unsigned TQ = total_queues(CFG);

  // Figures of the chapters, typed in here rather than taken from the unit's package:
  // "Egress scheduler": dequeue latency 2 (Terms), busy window QM_DEQ_LAT + 3 = 5 (Decision
  // rule 6), two descriptor slots per port (Pause, credits), rate unit 2^-12 byte per cycle
  // (Terms), quantum = weight << (6 + quantum_shift) (Decision rule 4), the field widths of
  // section Tables, the state index of port 0 (0x80).
  localparam int unsigned SPEC_DEQ_LAT = 2;
  localparam int unsigned SPEC_BUSY = 5;
  localparam int unsigned SPEC_SLOTS = 2;
  localparam int unsigned SPEC_FRAC = 12;
  localparam int unsigned SPEC_QBASE = 6;
  localparam int unsigned SPEC_RATE_W = IS_EDGE ? 19 : 17;
  localparam int unsigned SPEC_BURST_W = IS_EDGE ? 18 : 14;
  localparam int unsigned SPEC_TOK_W = IS_EDGE ? 32 : 28;
  localparam int unsigned SPEC_DEF_W = 22;
  localparam int unsigned SPEC_STATE_PORT = 'h80;
  localparam int unsigned SPEC_WEIGHT_RST = 1;
  localparam int unsigned SPEC_QSHIFT_RST = 4;
  // 25 Gb/s at 625 MHz: 5 bytes per core cycle (Terms), 20,480 rate units.
  localparam int unsigned SPEC_LINE_RATE = 20480;
  localparam int unsigned MAX_LEN = CFG.MAX_FRAME_B;

  typedef class ita_sch_env;
  typedef class ita_sch_test_base;

  `include "ita_sch_model.svh"
  `include "ita_sch_qm.svh"
  `include "ita_sch_disp.svh"
  `include "ita_sch_ta_op.svh"
  `include "ita_sch_env.svh"
  `include "ita_sch_test_base.svh"
  `include "ita_sch_test_smoke.svh"
  `include "ita_sch_test_dwrr.svh"
  `include "ita_sch_test_spdwrr.svh"
  `include "ita_sch_test_shaper.svh"
  `include "ita_sch_test_pause.svh"
  `include "ita_sch_test_credits.svh"
  `include "ita_sch_test_corner.svh"
  `include "ita_sch_test_tables.svh"
  `include "ita_sch_test_errors.svh"
  `include "ita_sch_test_reset.svh"
  `include "ita_sch_test_random.svh"
endpackage : ita_tb_sch_pkg
