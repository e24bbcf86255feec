// ita_rsv: action resolver: one packet descriptor per parse result: bridging, routing and the
// replication decisions.
//
// Function: ingress port (pipeline inject: the port it acts as), ingress VLAN (outer tag VID,
// else the port default VLAN), VLAN table checks, router-MAC check, traffic class (port
// default, PCP or DSCP by the port's trust mode), the two exact-match lookups (destination and
// source key in one cycle), the prefix lookup of the destination (IPv4, IPv6 or MPLS label,
// started from the parse result), the next-hop and group tables, and the written precedence
// (ita_rsv_resolve) with its mirror and copy-to-CPU decisions.
// Latency: RSV_LAT = 11 cycles, fixed: i_res_vld in cycle 0, o_desc_vld in cycle 11.
// Stages: 0 port table and DSCP map read, prefix lookup presented; 1 VID, VLAN table and PCP
// map read; 2 EM lookups presented, VLAN checks; 3..5 wait for EM (EM_LATENCY); 6 EM results
// taken; 7, 8 wait; 9 LPM result (LPM_LATENCY), next-hop and group reads; 10 precedence;
// output register.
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
    output port_t         o_lkp_port,
    input  logic          i_em_vld,
    input  em_result_t    i_em_dst,
    input  em_result_t    i_em_src,
    // Prefix lookup, result LPM_LATENCY cycles later
    output lpm_key_t      o_lpm_key,
    input  lpm_result_t   i_lpm_res,
    // Table-access bus
    input  ta_req_t       i_ta_req,
    output ta_rsp_t       o_ta_rsp,
    output logic          o_ta_stall,
    // Packet descriptors to the buffer manager
    output logic          o_desc_vld,
    output pkt_desc_t     o_desc,
    // Packet-trace taps: the exact-match and prefix-match results of a traced frame
    output trc_tap_t      o_trc_em,
    output trc_tap_t      o_trc_lpm,
    // Interrupt event: a frame was trapped to the CPU port (pulse)
    output logic          o_irq_trap,
    // Init sweep finished
    output logic          o_init_done
);

  localparam int unsigned LPM_STAGE = 0;  // stage at which the prefix lookup is presented
  localparam int unsigned LKP_STAGE = 2;  // stage at which the EM lookups are presented
  localparam int unsigned EM_STAGE = LKP_STAGE + EM_LATENCY;  // EM results arrive
  localparam int unsigned LPM_RES_STAGE = LPM_STAGE + LPM_LATENCY;  // LPM result arrives
  localparam int unsigned TBL_STAGE = LPM_RES_STAGE;  // next-hop and group reads
  localparam int unsigned DEC_STAGE = TBL_STAGE + 1;  // precedence
  localparam int unsigned RSV_LAT = DEC_STAGE + 1;
  localparam int unsigned NCH = DEC_STAGE - LKP_STAGE;  // record registers, stages 3..10
  localparam int unsigned PAW = idx_w(all_ports(CFG));
  localparam int unsigned VAW = idx_w(CFG.VLANS);
  localparam int unsigned NAW = idx_w(CFG.NHOPS);
  localparam int unsigned GAW = idx_w(CFG.NGROUPS);
  localparam port_t CPU_PORT = port_t'(cpu_port(CFG));
  localparam int unsigned MAX_Q = CFG.NQUEUES - 1;
  localparam int unsigned IPV4_HDR_B = 20;  // IPv4 header without options

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_rsv: configuration CFG fails cfg_check");
  end
  if (EM_STAGE > TBL_STAGE || EM_STAGE <= LKP_STAGE || RSV_LAT > 12) begin : g_lat_error
    $error("ita_rsv: EM results after the table stage, or RSV_LAT exceeds the 12-cycle budget");
  end

  // -----------------------------------------------------------------------------------------
  // Stage 0: ingress port, early flags, routing flags; prefix lookup; port table and DSCP
  // map reads
  // -----------------------------------------------------------------------------------------
  rsv_pkt_t          s0;
  logic              s0_port_ok;
  vlan_tci_t         s0_tci;  // outer tag
  logic              s0_mpls;
  logic              s0_ipv4;
  logic              s0_ipv6;
  lpm_family_e       s0_fam;
  logic        [7:0] s0_ttl;
  logic        [7:0] s0_v4_end;  // first byte after the IPv4 header
  logic        [7:0] s0_v4_len;  // IPv4 header bytes
  logic              s0_v4_opt;  // IPv4 options (or an IPv4 header whose end is not known)

  assign s0_tci = i_res.vlan0_tci;

  always_comb begin
    s0_mpls = i_res.present[HDR_MPLS0];
    s0_ipv4 = i_res.present[HDR_IPV4];
    s0_ipv6 = i_res.present[HDR_IPV6];
    s0_fam = s0_mpls ? LPM_MPLS : (s0_ipv4 ? LPM_IPV4 : LPM_IPV6);
    s0_ttl = s0_mpls ? i_res.mpls0[7:0] : i_res.ttl;
    s0_v4_end = (i_res.present[HDR_TCP] || i_res.present[HDR_UDP]) ? i_res.off.l4 :
                i_res.off.payload;
    s0_v4_len = s0_v4_end - i_res.off.l3;
    s0_v4_opt = !(i_res.present[HDR_TCP] || i_res.present[HDR_UDP] ||
                  i_res.present[HDR_PAYLOAD]) || (s0_v4_len != 8'(IPV4_HDR_B));
  end

  always_comb begin
    s0 = '0;
    s0.present = i_res.present;
    s0.off = i_res.off;
    s0.mac_da = i_res.mac_da;
    s0.mac_sa = i_res.mac_sa;
    s0.has_tag = i_res.present[HDR_VLAN0];
    s0.tag_vid = s0_tci.vid;
    s0.tag_pcp = s0_tci.pcp;
    s0.is_ip = s0_ipv4 || s0_ipv6;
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
    s0.l3 = s0_mpls || s0_ipv4 || s0_ipv6;
    s0.lpm_lkp = s0.router_da && s0.l3 && !s0.malformed && !s0.inj_bad && !s0.directed;
    s0.fam_ip = !s0_mpls;
    s0.ttl_expired = (s0_ttl <= 8'd1);
    s0.ip_exc = i_res.fragmented || (s0_ipv4 && s0_v4_opt);
  end

  // Prefix lookup of the destination, straight from the parse result.
  always_comb begin
    o_lpm_key        = '0;
    o_lpm_key.vld    = i_res_vld && s0.lpm_lkp;
    o_lpm_key.family = s0_fam;
    case (s0_fam)
      LPM_MPLS: o_lpm_key.addr = {i_res.mpls0[31:12], 44'b0};
      LPM_IPV4: o_lpm_key.addr = {i_res.ip_dst[31:0], 32'b0};
      default:  o_lpm_key.addr = i_res.ip_dst[127:64];
    endcase
  end

  rsv_port_t                 port_cfg;
  rsv_tc_t                   dscp_tc;
  rsv_vlan_t                 vlan;
  rsv_tc_t                   pcp_tc;
  rsv_nhop_t                 nhop;
  rsv_group_t                group;
  rsv_config_t               config_e;
  logic        [MAX_PORTS:0] egr_mirror;
  logic                      vlan_re;
  logic        [    VAW-1:0] vlan_addr;
  logic        [        2:0] pcp_addr;
  logic                      nhop_re;
  logic        [    NAW-1:0] nhop_addr;
  logic                      group_re;
  logic        [    GAW-1:0] group_addr;
  logic                      init_done;

  // Stage registers: valid flags (control, reset) and packet records (datapath).
  logic                      s1_vld_r;
  logic                      s2_vld_r;
  rsv_pkt_t                  s1_r;
  rsv_pkt_t                  s2_r;
  rsv_tc_t                   s2_dscp_tc_r;

  ita_rsv_tables #(
      .CFG(CFG)
  ) u_tables (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_port_re   (i_res_vld),
      .i_port_addr (s0_port_ok ? PAW'(s0.ing_port) : '0),
      .o_port      (port_cfg),
      .i_dscp_re   (i_res_vld),
      .i_dscp_addr (i_res.dscp),
      .o_dscp_tc   (dscp_tc),
      .i_vlan_re   (vlan_re),
      .i_vlan_addr (vlan_addr),
      .o_vlan      (vlan),
      .i_pcp_re    (s1_vld_r),
      .i_pcp_addr  (pcp_addr),
      .o_pcp_tc    (pcp_tc),
      .i_nhop_re   (nhop_re),
      .i_nhop_addr (nhop_addr),
      .o_nhop      (nhop),
      .i_group_re  (group_re),
      .i_group_addr(group_addr),
      .o_group     (group),
      .o_config    (config_e),
      .o_egr_mirror(egr_mirror),
      .i_ta_req    (i_ta_req),
      .o_ta_rsp    (o_ta_rsp),
      .o_ta_stall  (o_ta_stall),
      .o_init_done (init_done)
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
    s1.learn_en = port_cfg.learn_en;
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
  assign o_lkp_learn = vlan.learn_en && s2_r.learn_en && !s2.unknown_vlan && !s2.filtered;
  assign o_lkp_port  = s2_r.ing_port;

  // -----------------------------------------------------------------------------------------
  // Stages 3 to DEC_STAGE: the packet record waits for the EM and LPM results; chain_r[i]
  // holds the record of stage LKP_STAGE + 1 + i
  // -----------------------------------------------------------------------------------------
  logic     chain_vld_r [NCH];
  rsv_pkt_t chain_r     [NCH];
  rsv_pkt_t chain_in    [NCH];  // input of chain_r[i]: the record leaving stage LKP_STAGE + i
  logic     chain_in_vld[NCH];

  assign chain_in[0]     = s2;
  assign chain_in_vld[0] = s2_vld_r;

  for (genvar i = 1; i < NCH; i++) begin : g_chain_in
    localparam int unsigned STAGE = LKP_STAGE + i;  // stage of chain_r[i-1]
    always_comb begin
      chain_in[i] = chain_r[i-1];
      if (STAGE == EM_STAGE) begin
        // Packets without lookups (directed inject, malformed, bad inject header) see a miss.
        chain_in[i].dst = chain_r[i-1].lkp ? i_em_dst : '0;
        chain_in[i].src = chain_r[i-1].lkp ? i_em_src : '0;
      end
      if (STAGE == LPM_RES_STAGE) begin
        chain_in[i].lpm_hit  = chain_r[i-1].lpm_lkp && i_lpm_res.hit;
        chain_in[i].lpm_nhop = chain_r[i-1].lpm_lkp ? i_lpm_res.nhop : '0;
      end
    end
    assign chain_in_vld[i] = chain_vld_r[i-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_vld_r <= 1'b0;
      s2_vld_r <= 1'b0;
      for (int i = 0; i < NCH; i++) begin
        chain_vld_r[i] <= 1'b0;
      end
    end else begin
      s1_vld_r <= i_res_vld;
      s2_vld_r <= s1_vld_r;
      for (int i = 0; i < NCH; i++) begin
        chain_vld_r[i] <= chain_in_vld[i];
      end
    end
  end

  for (genvar i = 0; i < NCH; i++) begin : g_chain
    always_ff @(posedge i_clk) begin
      if (chain_in_vld[i]) begin
        chain_r[i] <= chain_in[i];
      end
    end
  end

  // Records at the EM, LPM and table stages.
  localparam int unsigned EM_IDX = EM_STAGE - LKP_STAGE - 1;
  localparam int unsigned TBL_IDX = TBL_STAGE - LKP_STAGE - 1;

  logic       em_vld;
  rsv_pkt_t   em_pkt;
  logic       tbl_vld;
  rsv_pkt_t   tbl_pkt;
  em_result_t tbl_dst;

  assign em_vld = chain_vld_r[EM_IDX];
  assign em_pkt = chain_r[EM_IDX];
  assign tbl_vld = chain_vld_r[TBL_IDX];
  assign tbl_pkt = chain_r[TBL_IDX];
  assign tbl_dst = tbl_pkt.dst;

  // -----------------------------------------------------------------------------------------
  // Stage TBL_STAGE: next-hop read at the LPM result, group read at the frame's group
  // -----------------------------------------------------------------------------------------
  assign nhop_re = tbl_vld && tbl_pkt.lpm_lkp && i_lpm_res.hit;
  assign nhop_addr = i_lpm_res.nhop[NAW-1:0];
  assign group_re = tbl_vld && tbl_pkt.lkp;
  assign group_addr = (tbl_dst.hit && tbl_dst.dest.kind == EMD_GROUP) ?
                      tbl_dst.dest.index[GAW-1:0] : tbl_pkt.flood_group[GAW-1:0];

  // -----------------------------------------------------------------------------------------
  // Stage DEC_STAGE: precedence
  // -----------------------------------------------------------------------------------------
  rsv_pkt_t  dec_pkt;
  logic      dec_vld;
  pkt_desc_t dec_desc;

  assign dec_pkt = chain_r[NCH-1];
  assign dec_vld = chain_vld_r[NCH-1];

  ita_rsv_resolve #(
      .CFG(CFG)
  ) u_resolve (
      .i_pkt       (dec_pkt),
      .i_nhop      (nhop),
      .i_group     (group),
      .i_cfg       (config_e),
      .i_egr_mirror(egr_mirror),
      .o_desc      (dec_desc)
  );

  logic      desc_vld_r;
  logic      irq_trap_r;
  pkt_desc_t desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_vld_r <= 1'b0;
      irq_trap_r <= 1'b0;
    end else begin
      desc_vld_r <= dec_vld;
      irq_trap_r <= dec_vld && (dec_desc.action != ACT_DROP) &&
                    (dec_desc.trap_reason != TRAP_NONE) && !dec_desc.copy_cpu;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_vld) begin
      desc_r <= dec_desc;
    end
  end

  assign o_desc_vld = desc_vld_r;
  assign o_irq_trap = irq_trap_r;
  assign o_desc     = desc_r;

  // -----------------------------------------------------------------------------------------
  // Packet-trace taps, registered once (ita_tap_reg): the EM results with the record they
  // are aligned to (stage EM_STAGE, only where lookups were made), the LPM result likewise
  // (stage TBL_STAGE, only where a prefix lookup was made). The family is the one of stage 0.
  // -----------------------------------------------------------------------------------------
  localparam int unsigned TRW = $bits(trc_tap_t) - 1;  // a tap's record without its vld
  trc_tap_t           trc_em_nxt;
  trc_tap_t           trc_lpm_nxt;
  logic               trc_em_out_vld;
  logic               trc_lpm_out_vld;
  logic     [TRW-1:0] trc_em_out;
  logic     [TRW-1:0] trc_lpm_out;
  trc_em_t            trc_em;
  trc_lpm_t           trc_lpm;
  logic               trc_em_vld;
  logic               trc_lpm_vld;

  assign trc_em_vld  = em_vld && em_pkt.lkp && em_pkt.trace;
  assign trc_lpm_vld = tbl_vld && tbl_pkt.lpm_lkp && tbl_pkt.trace;

  always_comb begin : p_trc_rec
    trc_em.dst_hit = i_em_dst.hit;
    trc_em.dst_dest = i_em_dst.dest;
    trc_em.dst_where = i_em_dst.where;
    trc_em.dst_loc = i_em_dst.loc[13:0];
    trc_em.src_hit = i_em_src.hit;
    trc_em.src_dest = i_em_src.dest;
    trc_em.src_where = i_em_src.where;
    trc_em.src_loc = i_em_src.loc[13:0];
    trc_lpm.family   = tbl_pkt.present[HDR_MPLS0] ? LPM_MPLS :
        (tbl_pkt.present[HDR_IPV4] ? LPM_IPV4 : LPM_IPV6);
    trc_lpm.hit = i_lpm_res.hit;
    trc_lpm.nhop = i_lpm_res.nhop;
  end

  assign trc_em_nxt = '{
          vld: trc_em_vld,
          id: em_pkt.trace_id,
          last: 1'b0,
          data: TRC_DATA_W'(trc_em)
      };
  assign trc_lpm_nxt = '{
          vld: trc_lpm_vld,
          id: tbl_pkt.trace_id,
          last: 1'b0,
          data: TRC_DATA_W'(trc_lpm)
      };

  ita_tap_reg #(
      .W(TRW)
  ) u_trc_em (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (trc_em_vld),
      .i_rec  (trc_em_nxt[TRW-1:0]),
      .o_vld  (trc_em_out_vld),
      .o_rec  (trc_em_out)
  );

  ita_tap_reg #(
      .W(TRW)
  ) u_trc_lpm (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_vld  (trc_lpm_vld),
      .i_rec  (trc_lpm_nxt[TRW-1:0]),
      .o_vld  (trc_lpm_out_vld),
      .o_rec  (trc_lpm_out)
  );

  // The records' own vld bits go to the tap registers as i_vld.
  logic unused_trc_vld;
  assign unused_trc_vld = ^{trc_em_nxt.vld, trc_lpm_nxt.vld};

  assign o_trc_em = trc_tap_t'({trc_em_out_vld, trc_em_out});
  assign o_trc_lpm = trc_tap_t'({trc_lpm_out_vld, trc_lpm_out});

  // Parse-result fields for the editor and the observability unit, and the tag's drop
  // eligible bit, are not used by the resolver; group index bits above the configured groups
  // are zero (the VLAN table and the exact-match engine refuse larger ones); the port table's
  // egress mirror bit is read from the tables' register copy.
  logic unused_res_bits;
  assign unused_res_bits = ^{i_res, s0_tci.dei, em_pkt, tbl_pkt, tbl_dst, i_lpm_res.nhop,
                             port_cfg.egr_mirror};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_vld |-> ##(RSV_LAT) o_desc_vld)
  else $error("ita_rsv: descriptor not RSV_LAT cycles after its parse result");

  // No descriptor without a parse result, checked in two steps (stage 2, then the output).
  a_no_spurious_stage2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_vld_r |-> $past(i_res_vld, 2))
  else $error("ita_rsv: stage 2 valid without a parse result");

  a_no_spurious_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_vld |-> $past(
      s2_vld_r, RSV_LAT - LKP_STAGE
  ))
  else $error("ita_rsv: descriptor without a parse result");

  a_em_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_em_vld == (em_vld && em_pkt.lkp))
  else $error("ita_rsv: EM result not aligned with the packet that looked it up");

  a_lpm_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lpm_res.vld == (tbl_vld && tbl_pkt.lpm_lkp))
  else $error("ita_rsv: LPM result not aligned with the packet that looked it up");

  a_res_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_vld |-> init_done)
  else $error("ita_rsv: parse result before the init sweep finished");

  a_drop_has_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_vld |->
                   ((o_desc.action == ACT_DROP) == (o_desc.drop_reason != DROP_NONE)))
  else $error("ita_rsv: drop without a reason, or a reason without a drop");

  a_drop_no_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_vld && o_desc.action == ACT_DROP |->
                   !o_desc.mirror && !o_desc.copy_cpu && o_desc.trap_reason == TRAP_NONE)
  else $error("ita_rsv: dropped frame with a mirror, copy or trap");

  a_copy_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_vld && o_desc.action != ACT_DROP |->
                   (o_desc.copy_cpu == (o_desc.trap_reason == TRAP_COPY)))
  else $error("ita_rsv: copy-to-CPU without TRAP_COPY, or TRAP_COPY without a copy");

  a_group_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_vld && o_desc.action == ACT_GROUP |-> (o_desc.rep_len != '0))
  else $error("ita_rsv: group descriptor with an empty list");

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
                   o_desc_vld && o_desc.action == ACT_FORWARD &&
                   o_desc.trap_reason != TRAP_NONE && !o_desc.copy_cpu
                   |-> (o_desc.dst_port == CPU_PORT) && o_desc.rw.trap_hdr)
  else $error("ita_rsv: trapped frame not to the CPU port with the trap header");

  a_em_dest_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_em_vld && i_em_dst.hit && i_em_dst.dest.kind == EMD_PORT |->
                   (port_t'(i_em_dst.dest.index) <= CPU_PORT))
  else $error("ita_rsv: EM destination port out of range");

endmodule : ita_rsv
