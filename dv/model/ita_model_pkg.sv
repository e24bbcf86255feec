// ita_model_pkg: the transaction-level reference model of the Itasca-ESW pipeline, written
// from the specification (requirements and architecture), one model for every test.
//
// Classes: ita_mdl_cfg (configuration values), ita_frame (a frame offered or received),
// ita_mdl_parser (reference parse), ita_mdl_tables (programmed tables, MAC places, the route
// list and its longest-prefix match), ita_mdl_learn (learning and aging), ita_mdl_resolver
// (action resolution and reason codes), ita_mdl_copy (one output of a frame), ita_mdl_expect
// (one prediction: a drop or the copies), ita_mdl_replicator (group copies), ita_mdl_editor
// (edited bytes of a copy), ita_mdl_counters (expected counters), ita_mdl_switch (the whole
// pipeline), ita_mdl_irq (interrupt registers), ita_mdl_trace (the packet tracer's records of
// a traced frame), ita_mdl_capture (the capture buffer's trigger and records) and ita_mdl_obs
// (queue watermarks and latency histograms from the enqueues and dequeues).
package ita_model_pkg;
  `include "ita_mdl_cfg.svh"
  `include "ita_frame.svh"
  `include "ita_mdl_parser.svh"
  `include "ita_mdl_tables.svh"
  `include "ita_mdl_learn.svh"
  `include "ita_mdl_resolver.svh"
  `include "ita_mdl_copy.svh"
  `include "ita_mdl_expect.svh"
  `include "ita_mdl_replicator.svh"
  `include "ita_mdl_editor.svh"
  `include "ita_mdl_counters.svh"
  `include "ita_mdl_trace.svh"
  `include "ita_mdl_capture.svh"
  `include "ita_mdl_switch.svh"
  `include "ita_mdl_irq.svh"
  `include "ita_mdl_obs.svh"
endpackage : ita_model_pkg
