// ita_tb_obs_pkg: classes of the observability unit's tests (one class per file).
package ita_tb_obs_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;

  `include "ita_obs_model.svh"
  `include "ita_obs_slot_model.svh"
  `include "ita_obs_test_base.svh"
  `include "ita_obs_test_random.svh"
  `include "ita_obs_test_latency.svh"
  `include "ita_obs_test_err_latency.svh"
  `include "ita_obs_test_carry.svh"
  `include "ita_obs_test_starve.svh"
  `include "ita_obs_test_deferred.svh"
  `include "ita_obs_test_worst.svh"
  `include "ita_obs_bank_model.svh"
  `include "ita_obs_test_bank_base.svh"
  `include "ita_obs_test_snapshot.svh"
  `include "ita_obs_test_wm.svh"
  `include "ita_obs_test_hist.svh"
  `include "ita_obs_test_trace.svh"
  `include "ita_obs_test_cap.svh"
  `include "ita_obs_test_sweep_events.svh"
endpackage : ita_tb_obs_pkg
