// ita_tb_ctl_pkg: classes of the control unit test (one class per file).
package ita_tb_ctl_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;

  `include "ita_ctl_axi_drv.svh"
  `include "ita_ctl_ta_resp.svh"
  `include "ita_ctl_reg_model.svh"
  `include "ita_ctl_test_base.svh"
  `include "ita_ctl_test_regs.svh"
  `include "ita_ctl_test_ta.svh"
  `include "ita_ctl_test_irq.svh"
  `include "ita_ctl_test_random.svh"
  `include "ita_ctl_test_reset.svh"
  `include "ita_ctl_test_axi.svh"
  `include "ita_ctl_test_ts.svh"
  `include "ita_ctl_test_reset_random.svh"
  `include "ita_ctl_test_ta_hold.svh"
endpackage : ita_tb_ctl_pkg
