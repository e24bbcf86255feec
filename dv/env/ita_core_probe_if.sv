// ita_core_probe_if: the internal signals of the switch that the measurements observe,
// sampled in core_clk. The testbench's probe module (one file) drives it from hierarchical
// references into the design, so a renamed signal breaks the build, not the test.
//
//   prs_*    : the core bus at the parser input (a word moves when prs_vld and prs_rdy)
//   res_vld  : a parse result leaves the parser
//   lkp_vld  : a lookup pair (destination and source) enters the exact-match engine
//   desc_vld : a packet descriptor leaves the resolver
//   ef_wr    : a word is written into a port's egress FIFO (dispatcher), CPU port included
interface ita_core_probe_if (
    input logic clk
);
  localparam int unsigned DATA_W = 8 * ita_cfg_pkg::MAX_CORE_B;
  localparam int unsigned PORTS = ita_cfg_pkg::MAX_PORTS + 1;
  logic                            rst_n;
  logic                            prs_vld;
  logic                            prs_rdy;
  logic               [DATA_W-1:0] prs_data;
  ita_pkg::core_ctl_t              prs_ctl;
  logic                            res_vld;
  logic                            lkp_vld;
  logic                            desc_vld;
  logic               [ PORTS-1:0] ef_wr;
endinterface : ita_core_probe_if
