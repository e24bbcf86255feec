// ita_tb_ped_pkg: environment and tests of the dispatcher testbench (one class per file).
//
// CFG is the configuration under test (`ITA_CFG); RD_LAT the buffer manager's cell read
// latency, which the unit is built with (interfaces chapter: BM_RD_LAT = 3); HOLD_GAP the
// buffer manager's read-hold spacing.
package ita_tb_ped_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;

  localparam cfg_t CFG = `ITA_CFG;
  localparam int unsigned RD_LAT = ita_bm_pkg::BM_RD_LAT;
  // Least number of cycles from one read hold of the buffer manager to the next (chapter
  // "Buffer manager", Read hold, Spacing), typed in from the chapter.
  localparam int unsigned HOLD_GAP = 32;
  localparam int unsigned NM = CFG.NPORTS;  // MAC ports
  localparam int unsigned NP = all_ports(CFG);  // with the CPU port (index NM)
  localparam int unsigned CB = core_bytes(CFG);  // bytes in a core word
  localparam int unsigned WPC = words_per_cell(CFG);
  // Words of a port's core-side egress FIFO, the read credits of its context (dispatcher
  // chapter, Credits and line rate: two cells, at least four words).
  localparam int unsigned EG_WORDS = (2 * WPC > 4) ? 2 * WPC : 4;

  // Rate rule of the specification (dispatcher chapter): the transmit FIFOs run cut-through
  // where the worst case between two cells of a frame covers the line rate.
  function automatic bit cut_through(cfg_t c, int unsigned rd_lat);
    int unsigned a;
    int unsigned b;
    a = words_per_cell(c) * all_ports(c);
    b = rd_lat + all_ports(c);
    return ((a > b) ? a : b) * 40 <= CELL_B * 8;
  endfunction

  typedef class ita_ped_sb;
  typedef class ita_ped_bm;
  typedef class ita_ped_sched;
  typedef class ita_ped_ta;

  `include "ita_ped_edit_model.svh"
  `include "ita_ped_buf.svh"
  `include "ita_ped_frame.svh"
  `include "ita_ped_bm.svh"
  `include "ita_ped_sched.svh"
  `include "ita_ped_mac.svh"
  `include "ita_ped_ta.svh"
  `include "ita_ped_sb.svh"
  `include "ita_ped_env.svh"
  `include "ita_ped_test_base.svh"
  `include "ita_ped_test_smoke.svh"
  `include "ita_ped_test_random.svh"
  `include "ita_ped_test_linerate.svh"
  `include "ita_ped_test_txdis.svh"
  `include "ita_ped_test_trap.svh"
  `include "ita_ped_test_reset.svh"
  `include "ita_ped_test_corpus.svh"
  `include "ita_ped_test_edit.svh"
endpackage : ita_tb_ped_pkg
