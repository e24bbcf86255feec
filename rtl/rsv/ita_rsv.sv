// ita_rsv: action resolver: one packet descriptor per parse result, bridging part.
//
// Function: ingress port (pipeline inject: the port it acts as), ingress VLAN (outer tag VID,
// else the port default VLAN), VLAN table checks, router-MAC check, traffic class (port
// default, PCP or DSCP by the port's trust mode), the two exact-match lookups (destination and
// source key in one cycle, through the EM ports of the top), the written precedence
// (ita_rsv_resolve) and, as the final stage, the replication placeholder drop.
// Latency: RSV_LAT = 8 cycles, fixed: i_res_vld in cycle 0, o_desc_vld in cycle 8.
// Stages: 0 port table and DSCP map read; 1 VID, VLAN table and PCP map read; 2 EM lookup
// presented, VLAN checks; 3..5 wait for EM (EM_LATENCY); 6 EM results and precedence;
// 7 replication placeholder drop; output register.
// Handshakes: none. One descriptor per parse result, in order, at most one per cycle; the
// resolver never stalls. o_ta_stall asks the top to leave one input slot idle so that a
// waiting table-access read gets a read port. Receive enable is applied by the ingress
// aggregator, not here.
module ita_rsv
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_rsv_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Parse results from the parser
    input  logic          i_res_vld,
    input  parse_result_t i_res,
    // Router MAC (control register)
    input  mac_t          i_router_mac,
    // Exact-match lookups, results EM_LATENCY cycles later
    output logic          o_lkp_vld,
    output em_key_t       o_lkp_dkey,
    output em_key_t       o_lkp_skey,
    output logic          o_lkp_learn,
    input  logic          i_em_vld,
    input  em_result_t    i_em_dst,
    input  em_result_t    i_em_src,
    // Table-access bus
    input  ta_req_t       i_ta_req,
    output ta_rsp_t       o_ta_rsp,
    output logic          o_ta_stall,
    // Packet descriptors to the buffer manager
    output logic          o_desc_vld,
    output pkt_desc_t     o_desc,
    // Interrupt event: a frame was trapped to the CPU port (pulse)
    output logic          o_irq_trap,
    // Init sweep finished
    output logic          o_init_done
);

  localparam int unsigned RSV_LAT = 8;
  localparam int unsigned LKP_STAGE = 2;  // stage at which the EM lookups are presented
  localparam int unsigned DEC_STAGE = LKP_STAGE + EM_LATENCY;  // EM results arrive
  localparam int unsigned PAW = idx_w(all_ports(CFG));
  localparam int unsigned VAW = idx_w(CFG.VLANS);
  localparam port_t CPU_PORT = port_t'(cpu_port(CFG));
  localparam int unsigned MAX_Q = CFG.NQUEUES - 1;

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_rsv: configuration CFG fails cfg_check");
  end
  if (DEC_STAGE + 2 != RSV_LAT || RSV_LAT > 12) begin : g_lat_error
    $error("ita_rsv: stages do not add up to RSV_LAT, or RSV_LAT exceeds the 12-cycle budget");
  end

  // -----------------------------------------------------------------------------------------
  // Stage 0: ingress port, early flags; port table and DSCP map reads
  // -----------------------------------------------------------------------------------------
  rsv_pkt_t  s0;
  logic      s0_port_ok;
  vlan_tci_t s0_tci;  // outer tag

  assign s0_tci = i_res.vlan0_tci;

  always_comb begin
    s0 = '0;
    s0.present = i_res.present;
    s0.off = i_res.off;
    s0.mac_da = i_res.mac_da;
    s0.mac_sa = i_res.mac_sa;
    s0.has_tag = i_res.present[HDR_VLAN0];
    s0.tag_vid = s0_tci.vid;
    s0.tag_pcp = s0_tci.pcp;
    s0.is_ip = i_res.present[HDR_IPV4] || i_res.present[HDR_IPV6];
    s0.malformed = i_res.malformed;
    s0.directed = (i_res.meta.inj_mode == INJ_DIRECTED);
    s0.inj_port = i_res.meta.inj_port;
    s0.inj_queue = i_res.meta.inj_queue;
    s0.ing_port = (i_res.meta.inj_mode == INJ_PIPELINE) ? i_res.meta.inj_port : i_res.meta.src_port;
    s0_port_ok = 32'(s0.ing_port) <= cpu_port(CFG);
    // The queue check is constant where a port has eight queues.
    /* verilator lint_off CMPCONST */
    s0.inj_bad = !s0_port_ok || (s0.directed && 32'(i_res.meta.inj_port) > cpu_port(CFG)) ||
        (s0.directed && 32'(i_res.meta.inj_queue) > MAX_Q) || (i_res.meta.inj_mode == INJ_RESERVED);
    /* verilator lint_on CMPCONST */
    s0.len = i_res.meta.len;
    s0.trace = i_res.meta.trace;
    s0.trace_id = i_res.meta.trace_id;
    s0.ts = i_res.meta.ts;
    s0.rsvd_mc = (i_res.mac_da[47:4] == RSVD_MC_PREFIX);
    s0.router_da = (i_res.mac_da == i_router_mac);
  end

  rsv_port_t           port_cfg;
  rsv_tc_t             dscp_tc;
  rsv_vlan_t           vlan;
  rsv_tc_t             pcp_tc;
  logic                vlan_re;
  logic      [VAW-1:0] vlan_addr;
  logic      [    2:0] pcp_addr;
  logic                init_done;

  // Stage registers: valid flags (control, reset) and packet records (datapath).
  logic                s1_vld_r;
  logic                s2_vld_r;
  rsv_pkt_t            s1_r;
  rsv_pkt_t            s2_r;
  rsv_tc_t             s2_dscp_tc_r;

  ita_rsv_tables #(
      .CFG(CFG)
  ) u_tables (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_port_re  (i_res_vld),
      .i_port_addr(s0_port_ok ? PAW'(s0.ing_port) : '0),
      .o_port     (port_cfg),
      .i_dscp_re  (i_res_vld),
      .i_dscp_addr(i_res.dscp),
      .o_dscp_tc  (dscp_tc),
      .i_vlan_re  (vlan_re),
      .i_vlan_addr(vlan_addr),
      .o_vlan     (vlan),
      .i_pcp_re   (s1_vld_r),
      .i_pcp_addr (pcp_addr),
      .o_pcp_tc   (pcp_tc),
      .i_ta_req   (i_ta_req),
      .o_ta_rsp   (o_ta_rsp),
      .o_ta_stall (o_ta_stall),
      .o_init_done(init_done)
  );

  assign o_init_done = init_done;

  always_ff @(posedge i_clk) begin
    if (i_res_vld) begin
      s1_r <= s0;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage 1: ingress VLAN, frame priority; VLAN table and PCP map reads
  // -----------------------------------------------------------------------------------------
  rsv_pkt_t s1;

  always_comb begin
    s1 = s1_r;
    s1.mirror = port_cfg.mirror;
    // A priority tag (VID 0) takes the port default VLAN like an untagged frame.
    s1.vid = (s1_r.has_tag && s1_r.tag_vid != '0) ? s1_r.tag_vid : port_cfg.dflt_vid;
    s1.pri = s1_r.has_tag ? s1_r.tag_pcp : port_cfg.dflt_pri;
    s1.vid_oob = 32'(s1.vid) >= CFG.VLANS;
    vlan_re = s1_vld_r;
    vlan_addr = s1.vid[VAW-1:0];
    pcp_addr    = (port_cfg.trust == TRUST_PCP || port_cfg.trust == TRUST_DSCP) ? s1.pri :
                  port_cfg.dflt_pri;
  end

  always_ff @(posedge i_clk) begin
    if (s1_vld_r) begin
      s2_r         <= s1;
      s2_dscp_tc_r <= dscp_tc;
    end
  end

  // Whether stage 2 takes the DSCP map's class, decided at stage 1 with the trust mode.
  logic s2_use_dscp_r;

  always_ff @(posedge i_clk) begin
    if (s1_vld_r) begin
      s2_use_dscp_r <= (port_cfg.trust == TRUST_DSCP) && s1_r.is_ip;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage 2: VLAN checks, traffic class, EM lookups presented
  // -----------------------------------------------------------------------------------------
  rsv_pkt_t s2;

  always_comb begin
    s2              = s2_r;
    s2.unknown_vlan = s2_r.vid_oob || !vlan.valid;
    s2.filtered     = !vlan.member[s2_r.ing_port];
    s2.routed       = s2_r.router_da && vlan.route_en;
    s2.flood_group  = vlan.flood_group;
    s2.untagged     = vlan.untagged;
    s2.tc           = s2_use_dscp_r ? s2_dscp_tc_r : pcp_tc;
    s2.dst_q        = (32'(s2.tc) > MAX_Q) ? queue_t'(MAX_Q) : queue_t'(s2.tc);
    s2.lkp          = !s2_r.malformed && !s2_r.inj_bad && !s2_r.directed;
  end

  assign o_lkp_vld   = s2_vld_r && s2.lkp;
  assign o_lkp_dkey  = '{vid: s2_r.vid, mac: s2_r.mac_da};
  assign o_lkp_skey  = '{vid: s2_r.vid, mac: s2_r.mac_sa};
  assign o_lkp_learn = vlan.learn_en && !s2.unknown_vlan && !s2.filtered;

  // -----------------------------------------------------------------------------------------
  // Stages 3 to DEC_STAGE: the packet record waits for the EM results
  // -----------------------------------------------------------------------------------------
  localparam int unsigned NWAIT = DEC_STAGE - LKP_STAGE;  // registers from stage 2 on

  logic     wait_vld_r[NWAIT];
  rsv_pkt_t wait_r    [NWAIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_vld_r <= 1'b0;
      s2_vld_r <= 1'b0;
      for (int i = 0; i < NWAIT; i++) begin
        wait_vld_r[i] <= 1'b0;
      end
    end else begin
      s1_vld_r      <= i_res_vld;
      s2_vld_r      <= s1_vld_r;
      wait_vld_r[0] <= s2_vld_r;
      for (int i = 1; i < NWAIT; i++) begin
        wait_vld_r[i] <= wait_vld_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_vld_r) begin
      wait_r[0] <= s2;
    end
  end

  for (genvar i = 1; i < NWAIT; i++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (wait_vld_r[i-1]) begin
        wait_r[i] <= wait_r[i-1];
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Stage DEC_STAGE: precedence
  // -----------------------------------------------------------------------------------------
  rsv_pkt_t   dec_pkt;
  logic       dec_vld;
  em_result_t dec_dst;
  em_result_t dec_src;
  pkt_desc_t  dec_desc;

  assign dec_pkt = wait_r[NWAIT-1];
  assign dec_vld = wait_vld_r[NWAIT-1];
  // Packets without lookups (directed inject, malformed, bad inject header) see a miss.
  assign dec_dst = dec_pkt.lkp ? i_em_dst : '0;
  assign dec_src = dec_pkt.lkp ? i_em_src : '0;

  ita_rsv_resolve #(
      .CFG(CFG)
  ) u_resolve (
      .i_pkt (dec_pkt),
      .i_dst (dec_dst),
      .i_src (dec_src),
      .o_desc(dec_desc)
  );

  logic      s7_vld_r;
  pkt_desc_t s7_desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s7_vld_r <= 1'b0;
    end else begin
      s7_vld_r <= dec_vld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_vld) begin
      s7_desc_r <= dec_desc;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Final stage: replication placeholder. The multicast replicator is not in this release,
  // so a descriptor that needs a copy (group, mirror, copy to CPU) is dropped here with
  // DROP_EMPTY_GROUP; the group, mirror and copy fields stay as resolved. With the
  // replicator this block becomes a plain register stage.
  // -----------------------------------------------------------------------------------------
  pkt_desc_t out_desc;
  logic      needs_copy;

  always_comb begin
    out_desc   = s7_desc_r;
    needs_copy = (s7_desc_r.action == ACT_GROUP) || s7_desc_r.mirror || s7_desc_r.copy_cpu;
    if (s7_desc_r.action != ACT_DROP && needs_copy) begin
      out_desc.action      = ACT_DROP;
      out_desc.drop_reason = DROP_EMPTY_GROUP;
    end
  end

  logic      desc_vld_r;
  logic      irq_trap_r;
  pkt_desc_t desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_vld_r <= 1'b0;
      irq_trap_r <= 1'b0;
    end else begin
      desc_vld_r <= s7_vld_r;
      irq_trap_r <= s7_vld_r && (out_desc.action != ACT_DROP) &&
                    (out_desc.trap_reason != TRAP_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s7_vld_r) begin
      desc_r <= out_desc;
    end
  end

  assign o_desc_vld = desc_vld_r;
  assign o_irq_trap = irq_trap_r;
  assign o_desc     = desc_r;

  // Parse-result fields for the prefix engine, the editor and the observability unit, and the
  // tag's drop eligible bit, are not used by the bridging part of the resolver.
  logic unused_res_bits;
  assign unused_res_bits = ^{i_res, s0_tci.dei};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_vld |-> ##(RSV_LAT) o_desc_vld)
  else $error("ita_rsv: descriptor not RSV_LAT cycles after its parse result");

  a_no_spurious_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_vld |-> $past(i_res_vld, RSV_LAT))
  else $error("ita_rsv: descriptor without a parse result");

  a_em_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_em_vld == (dec_vld && dec_pkt.lkp))
  else $error("ita_rsv: EM result not aligned with the packet that looked it up");

  a_res_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_vld |-> init_done)
  else $error("ita_rsv: parse result before the init sweep finished");

  a_drop_has_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_vld |->
                   ((o_desc.action == ACT_DROP) == (o_desc.drop_reason != DROP_NONE)))
  else $error("ita_rsv: drop without a reason, or a reason without a drop");

  // The queue bound is constant where a port has eight queues.
  /* verilator lint_off CMPCONST */
  a_forward_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_vld && o_desc.action == ACT_FORWARD |->
                   (o_desc.dst_port <= CPU_PORT) && (32'(o_desc.dst_queue) <= MAX_Q))
  else $error("ita_rsv: forward to a port or queue out of range");
  /* verilator lint_on CMPCONST */

  a_trap_to_cpu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_vld && o_desc.action == ACT_FORWARD && o_desc.trap_reason != TRAP_NONE
                   |-> (o_desc.dst_port == CPU_PORT) && o_desc.rw.trap_hdr)
  else $error("ita_rsv: trapped frame not to the CPU port with the trap header");

  a_em_dest_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_em_vld && i_em_dst.hit && i_em_dst.dest.kind == EMD_PORT |->
                   (port_t'(i_em_dst.dest.index) <= CPU_PORT))
  else $error("ita_rsv: EM destination port out of range");

endmodule : ita_rsv
