// ita_tb_probe: every hierarchical reference of the top-level testbench into the switch, in
// one place. It drives ita_core_probe_if from the parser's input, output-ready, collision and
// result signals, the exact-match engine's lookup input, the resolver's descriptor output,
// the table-access request bus, the dispatcher's egress FIFO writes, the queue manager's
// per-queue packet counts (a port's queues hold a packet) and its dequeue response. Every
// reference is read only. A renamed instance or signal breaks the build here, not a
// measurement.
module ita_tb_probe #(
    parameter ita_cfg_pkg::cfg_t CFG = ita_cfg_pkg::CFG_EDGE
) (
    ita_core_probe_if pif
);
  localparam int unsigned NP = ita_cfg_pkg::all_ports(CFG);
  localparam int unsigned DATA_W = 8 * ita_cfg_pkg::MAX_CORE_B;
  localparam int unsigned PORTS = ita_cfg_pkg::MAX_PORTS + 1;
  localparam int unsigned STAGES = 9;

  // Parser input: the core bus from the ingress aggregator; the parser's output ready
  assign pif.prs_vld = ita_tb_top.u_dut.u_prs.i_vld;
  assign pif.prs_rdy = ita_tb_top.u_dut.u_prs.o_rdy;
  assign pif.prs_ctl = ita_tb_top.u_dut.u_prs.i_ctl;
  assign pif.prs_data = DATA_W'(ita_tb_top.u_dut.u_prs.i_data);
  assign pif.prs_out_rdy = ita_tb_top.u_dut.u_prs.i_rdy;
  // Same-type collision outputs of the parser stages (the stage interface's o_coll)
  assign pif.prs_coll = STAGES'(ita_tb_top.u_dut.u_prs.coll);
  // Parse result as the resolver takes it, and the packet descriptor
  assign pif.res_vld = ita_tb_top.u_dut.u_rsv.i_res_vld;
  assign pif.res = ita_tb_top.u_dut.u_rsv.i_res;
  assign pif.desc_vld = ita_tb_top.u_dut.u_rsv.o_desc_vld;
  // Lookups into the exact-match engine; the table-access request as the units receive it
  assign pif.lkp_vld = ita_tb_top.u_dut.u_em.i_lkp_vld;
  assign pif.ta_req = ita_tb_top.u_dut.u_em.i_ta_req;
  // Dispatcher writes into the core-side egress FIFOs, one strobe per port (CPU port last)
  assign pif.ef_wr = PORTS'(ita_tb_top.u_dut.u_ped.u_disp.o_wvalid);
  assign pif.ef_sop = ita_tb_top.u_dut.u_ped.u_disp.o_wctl.sop;
  assign pif.ef_eop = ita_tb_top.u_dut.u_ped.u_disp.o_wctl.eop;
  assign pif.ef_last_b = 8'(ita_tb_top.u_dut.u_ped.u_disp.o_wctl.last_b);
  assign pif.ef_data = DATA_W'(ita_tb_top.u_dut.u_ped.u_disp.o_wdata);
  // Egress back-pressure from the MACs (port clock levels seen at the core clock edge)
  assign pif.eg_bp = |(ita_tb_top.tx_tvalid & ~ita_tb_top.tx_tready);
  // The queue manager's dequeue response, enqueue and dequeue request
  assign pif.deq = ita_tb_top.u_dut.deq_rsp;
  assign pif.enq = ita_tb_top.u_dut.u_qm.i_enq;
  assign pif.deq_req = ita_tb_top.u_dut.u_qm.i_deq;
  // Each join of the buffer manager (its capture tap)
  assign pif.cap_joined = ita_tb_top.u_dut.cap_tap.joined;
  // Queues of each port holding a packet not yet dequeue-requested (CPU port last)
  localparam int unsigned NQ = CFG.NQUEUES;
  for (genvar q = 0; q < PORTS * 8; q++) begin : g_qne
    if (q < NP * NQ) begin : g_q
      assign pif.q_ne[q] = (ita_tb_top.u_dut.q_pkts[q] != '0);
    end else begin : g_none
      assign pif.q_ne[q] = 1'b0;
    end
  end
  for (genvar p = 0; p < PORTS; p++) begin : g_qbusy
    if (p < NP) begin : g_port
      assign pif.q_busy[p] = |ita_tb_top.u_dut.q_pkts[p*NQ+:NQ];
    end else begin : g_none
      assign pif.q_busy[p] = 1'b0;
    end
  end
endmodule : ita_tb_probe
