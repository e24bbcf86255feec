// ita_tb_common_cells_pkg: classes of the common-cell tests (one class per file).
package ita_tb_common_cells_pkg;
  `include "ita_cc_test_base.svh"
  `include "ita_cc_test_skid.svh"
  `include "ita_cc_test_ram_fifo.svh"
  `include "ita_cc_test_cdc.svh"
  `include "ita_cc_test_rams.svh"
  `include "ita_cc_test_sync.svh"
endpackage : ita_tb_common_cells_pkg
