// ita_core_probe_if: the internal signals of the switch that the measurements and the
// table-write and reset tests observe, sampled in core_clk. The testbench's probe module (one
// file) drives it from hierarchical references into the design, read only, so a renamed
// signal breaks the build, not the test.
//
//   prs_*    : the core bus at the parser input (a word moves when prs_vld and prs_rdy)
//   prs_out_rdy : the buffer manager takes the parser's words (0 = back-pressure on the parser)
//   prs_coll : the parser stages' same-type collision outputs (o_coll), one bit per stage
//   res_vld, res : a parse result leaves the parser (the resolver's i_res_vld and i_res)
//   lkp_vld  : a lookup pair (destination and source) enters the exact-match engine
//   desc_vld : a packet descriptor leaves the resolver
//   ta_req   : the table-access request as the control unit broadcasts it to the units
//   ef_wr    : a word is written into a port's egress FIFO (dispatcher), CPU port included;
//              ef_sop, ef_eop, ef_last_b and ef_data are that word's control and data
//   eg_bp    : some MAC port offers a beat that its MAC does not take (tvalid and not tready,
//              the port clocks' levels as they stand at the core clock edge)
//   q_busy   : per port, some queue of the port holds a packet not yet dequeue-requested (the
//              queue manager's per-queue packet counts to the scheduler)
//   q_ne     : per global queue id, the queue holds a packet not yet dequeue-requested
//   deq      : the queue manager's dequeue response (port, queue and the packet descriptor)
//   enq, deq_req : the queue manager's enqueue (from the buffer manager) and dequeue request
//              (from the scheduler), as the queue manager takes them
//   cap_joined : the buffer manager joins a frame with its descriptor (its capture tap)
interface ita_core_probe_if (
    input logic clk
);
  localparam int unsigned DATA_W = 8 * ita_cfg_pkg::MAX_CORE_B;
  localparam int unsigned PORTS = ita_cfg_pkg::MAX_PORTS + 1;
  localparam int unsigned STAGES = 9;  // parser stages: Ethernet, 2 tags, 2 labels, L3, 2 ext, L4
  logic                                 rst_n;
  logic                                 prs_vld;
  logic                                 prs_rdy;
  logic                   [ DATA_W-1:0] prs_data;
  ita_pkg::core_ctl_t                   prs_ctl;
  logic                                 prs_out_rdy;
  logic                   [ STAGES-1:0] prs_coll;
  logic                                 res_vld;
  ita_pkg::parse_result_t               res;
  logic                                 lkp_vld;
  logic                                 desc_vld;
  ita_pkg::ta_req_t                     ta_req;
  logic                   [  PORTS-1:0] ef_wr;
  logic                                 ef_sop;
  logic                                 ef_eop;
  logic                   [        7:0] ef_last_b;
  logic                   [ DATA_W-1:0] ef_data;
  logic                                 eg_bp;
  logic                   [  PORTS-1:0] q_busy;
  logic                   [PORTS*8-1:0] q_ne;
  ita_pkg::deq_rsp_t                    deq;
  ita_pkg::enq_req_t                    enq;
  ita_pkg::deq_req_t                    deq_req;
  logic                                 cap_joined;
endinterface : ita_core_probe_if
