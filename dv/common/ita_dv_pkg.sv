// ita_dv_pkg: unit-level agents of the Itasca-ESW front-end testbenches.
//
// Function: the core-bus word, the core-bus driver and monitor, and the reader of the scapy
// parser corpus. The frame (ita_frame) and the reference parse with its care masks
// (ita_mdl_parser) come from the pipeline's reference model (ita_model_pkg), the random
// header stack (ita_hdr_stack) from the environment (ita_env_pkg): one model and one
// environment serve the unit and the top-level tests. One class per included file.
package ita_dv_pkg;
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_model_pkg::*;
  import ita_env_pkg::*;

  `include "ita_core_word.svh"
  `include "ita_core_bus_drv.svh"
  `include "ita_core_bus_mon.svh"
  `include "ita_prs_corpus.svh"
endpackage : ita_dv_pkg
