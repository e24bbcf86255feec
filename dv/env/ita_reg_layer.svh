// ita_reg_layer: register-level access to the switch over the AXI4-Lite master: registers by
// name (the register map package), tables through the indirect table-access window, and the
// counters of the observability unit.
//
// A table access writes TA_INDEX (and TA_WDATA0..3 for a write), then TA_CTRL, whose AXI
// write completes when the access does (SLVERR on a timeout); TA_STATUS then tells done,
// error and timeout, and TA_RDATA0..3 hold read data. Every unexpected response is an error.
// TA_WDATA0..3 keep their values until written again (the register map chapter), so a write
// skips the data registers that already hold the value; forget_wdata() drops that knowledge
// (after a reset of the core domain, which returns them to 0, the test calls it).
// MAC entries are placed as the exact-match chapter defines: bucket of hash 0, then of
// hash 1, then the overflow CAM; the model's tables compute the hashes from that definition
// and keep the places taken.
class ita_reg_layer;
  ita_axil_master         axil;
  ita_mdl_cfg             cfg;
  int unsigned            errors;
  longint unsigned        ta_accesses;
  // The model's tables: where MAC entries sit (places of the exact-match chapter)
  ita_mdl_tables          mtbl;
  // Values of TA_WDATA0..3 as last written, where known
  local bit        [31:0] wdata_val   [4];
  local bit               wdata_known [4];

  function new(ita_axil_master m, ita_mdl_cfg c);
    axil        = m;
    cfg         = c;
    errors      = 0;
    ta_accesses = 0;
    mtbl        = null;
    forget_wdata();
  endfunction

  task write_reg(bit [15:0] addr, bit [31:0] data, bit expect_err = 1'b0);
    bit [1:0] resp;
    axil.write(addr, data, resp);
    if ((resp == ita_regs_pkg::AXI_RESP_SLVERR) != expect_err) begin
      errors++;
      $error("reg_layer: write %04x = %08x: response %0d, expected %s", addr, data, resp,
             expect_err ? "SLVERR" : "OKAY");
    end
  endtask

  task read_reg(bit [15:0] addr, output bit [31:0] data, input bit expect_err = 1'b0);
    bit [1:0] resp;
    axil.read(addr, data, resp);
    if ((resp == ita_regs_pkg::AXI_RESP_SLVERR) != expect_err) begin
      errors++;
      $error("reg_layer: read %04x: response %0d, expected %s", addr, resp,
             expect_err ? "SLVERR" : "OKAY");
    end
  endtask

  // Polls STATUS until the init sweep of every unit is done, at most max_polls reads. The
  // control slave answers SLVERR while the core domain is still in reset: such reads poll on.
  task wait_init_done(int unsigned max_polls, output bit done);
    bit [31:0] v;
    bit [ 1:0] resp;
    done = 1'b0;
    for (int unsigned i = 0; i < max_polls; i++) begin
      axil.read(ita_regs_pkg::REG_STATUS, v, resp);
      if (resp == ita_regs_pkg::AXI_RESP_OKAY && v[ita_regs_pkg::STATUS_INIT_DONE_BIT]) begin
        done = 1'b1;
        return;
      end
    end
  endtask

  // One table access; returns the read data and whether the unit flagged an error.
  // check_status = 0 (counter reads): TA_STATUS is not read; the TA_CTRL write's response
  // alone must say OKAY (it says SLVERR exactly on a unit error or a timeout).
  task ta_access(ita_pkg::table_id_e tbl, int unsigned index, bit wr, bit clr, bit [127:0] wdata,
                 output bit [127:0] rdata, output bit err, input bit expect_err = 1'b0,
                 input bit check_status = 1'b1);
    bit [31:0] ctrl;
    bit [31:0] st;
    bit [31:0] w;
    bit [ 1:0] resp;
    rdata = '0;
    write_reg(ita_regs_pkg::REG_TA_INDEX, 32'(index));
    if (wr) begin
      for (int unsigned i = 0; i < 4; i++) begin
        if (wdata_known[i] && wdata_val[i] == wdata[32*i+:32]) continue;
        write_reg(ita_regs_pkg::REG_TA_WDATA0 + 16'(4 * i), wdata[32*i+:32]);
        wdata_val[i]   = wdata[32*i+:32];
        wdata_known[i] = 1'b1;
      end
    end
    ctrl = '0;
    ctrl[ita_regs_pkg::TA_CTRL_TABLE_LSB+:ita_regs_pkg::TA_CTRL_TABLE_W] = tbl;
    ctrl[ita_regs_pkg::TA_CTRL_WR_BIT] = wr;
    ctrl[ita_regs_pkg::TA_CTRL_CLR_BIT] = clr;
    axil.write(ita_regs_pkg::REG_TA_CTRL, ctrl, resp);
    ta_accesses++;
    if (check_status) begin
      read_reg(ita_regs_pkg::REG_TA_STATUS, st);
    end else begin
      st = '0;
      st[ita_regs_pkg::TA_STATUS_DONE_BIT] = (resp == ita_regs_pkg::AXI_RESP_OKAY);
      st[ita_regs_pkg::TA_STATUS_ERR_BIT] = (resp == ita_regs_pkg::AXI_RESP_SLVERR);
    end
    err = st[ita_regs_pkg::TA_STATUS_ERR_BIT];
    // The write of TA_CTRL answers SLVERR exactly when the unit flagged an error or the
    // access timed out.
    if ((resp == ita_regs_pkg::AXI_RESP_SLVERR) != expect_err ||
        st[ita_regs_pkg::TA_STATUS_TIMEOUT_BIT] || !st[ita_regs_pkg::TA_STATUS_DONE_BIT] ||
        (err != expect_err)) begin
      errors++;
      $error("reg_layer: table %s index %0d %s: response %0d status %08x", tbl.name(), index,
             wr ? "write" : "read", resp, st);
    end
    if (!wr) begin
      read_reg(ita_regs_pkg::REG_TA_RDATA0, w);
      rdata[31:0] = w;
      read_reg(ita_regs_pkg::REG_TA_RDATA1, w);
      rdata[63:32] = w;
      read_reg(ita_regs_pkg::REG_TA_RDATA2, w);
      rdata[95:64] = w;
      read_reg(ita_regs_pkg::REG_TA_RDATA3, w);
      rdata[127:96] = w;
    end
  endtask

  function void forget_wdata();
    foreach (wdata_known[i]) wdata_known[i] = 1'b0;
  endfunction

  task ta_write(ita_pkg::table_id_e tbl, int unsigned index, bit [127:0] wdata);
    bit [127:0] rd;
    bit err;
    ta_access(tbl, index, 1'b1, 1'b0, wdata, rd, err);
  endtask

  task ta_read(ita_pkg::table_id_e tbl, int unsigned index, output bit [127:0] rdata,
               input bit clr = 1'b0);
    bit err;
    ta_access(tbl, index, 1'b0, clr, '0, rdata, err);
  endtask

  // -----------------------------------------------------------------------------------------
  // Ports
  // -----------------------------------------------------------------------------------------
  task set_port(int unsigned p, bit rx_en, bit tx_en, int unsigned max_len);
    bit [31:0] v;
    v = '0;
    v[ita_regs_pkg::PORT_CTRL_RX_EN_BIT] = rx_en;
    v[ita_regs_pkg::PORT_CTRL_TX_EN_BIT] = tx_en;
    write_reg(ita_regs_pkg::reg_port_ctrl(p), v);
    write_reg(ita_regs_pkg::reg_port_max_len(p), 32'(max_len));
  endtask

  task set_router_mac(bit [47:0] m);
    write_reg(ita_regs_pkg::REG_ROUTER_MAC_LO, m[31:0]);
    write_reg(ita_regs_pkg::REG_ROUTER_MAC_HI, {16'd0, m[47:32]});
  endtask

  // -----------------------------------------------------------------------------------------
  // Exact-match entries: placed as the exact-match chapter defines (the model's tables compute
  // the two CRC-16 bucket hashes from that definition and keep the places taken, also by the
  // learn engine)
  // -----------------------------------------------------------------------------------------
  // Table data of an entry: ita_pkg::em_entry_t in bits 73:0.
  static function bit [127:0] em_data(ita_pkg::em_entry_t e);
    return 128'(e);
  endfunction

  // Takes the place where the exact-match engine looks for a key: the next free way of its
  // bucket of hash 0, else of hash 1, else the next CAM slot; ok = 0 when every place is taken.
  function void alloc_mac(bit [59:0] key, output ita_pkg::table_id_e tbl, output int unsigned idx,
                          output bit ok);
    int unsigned t;
    mtbl.place(key, t, idx, ok);
    tbl = (t == 0) ? ita_pkg::TBL_EM_BUCKET0 : (t == 1) ? ita_pkg::TBL_EM_BUCKET1 :
        ita_pkg::TBL_EM_CAM;
  endfunction

  // Installs an entry where the exact-match engine looks for it; returns 0 when every place
  // is taken.
  task install_mac(ita_pkg::em_entry_t e, output bit ok);
    ita_pkg::table_id_e tbl;
    int unsigned idx;
    alloc_mac({e.key.vid, e.key.mac}, tbl, idx, ok);
    if (ok) ta_write(tbl, idx, em_data(e));
  endtask

  function void forget_macs();
    mtbl.slot_tbl.delete();
    mtbl.slot_idx.delete();
    mtbl.slot_key.delete();
  endfunction

  // -----------------------------------------------------------------------------------------
  // Resolver tables, in the layouts of the resolver's package (LSB first)
  // -----------------------------------------------------------------------------------------
  task set_rsv_port(int unsigned p, ita_mdl_tables::port_t pc);
    ita_rsv_pkg::rsv_port_t e;
    e = '0;
    e.dflt_vid = 12'(pc.default_vid);
    e.dflt_pri = pc.default_pri;
    case (pc.tc_src)
      ita_mdl_tables::TC_PCP:  e.trust = ita_rsv_pkg::TRUST_PCP;
      ita_mdl_tables::TC_DSCP: e.trust = ita_rsv_pkg::TRUST_DSCP;
      default:                 e.trust = ita_rsv_pkg::TRUST_PORT;
    endcase
    e.mirror = pc.mirror;
    // Egress mirror (bit 18) and learning enable (bit 19), the resolver chapter's layout
    ta_write(ita_pkg::TBL_RSV_PORT, p,
             128'(e) | (128'(pc.egr_mirror) << 18) | (128'(pc.learn_en) << 19));
  endtask

  // Next hop, forwarding half (TBL_RSV_NHOP): port 3:0, queue 6:4, queue select 7, action 9:8,
  // mirror 10, copy-to-CPU 11, egress VID 23:12, egress untagged 24 (resolver chapter).
  task set_rsv_nhop(int unsigned i, ita_mdl_tables::nhop_t n);
    bit [127:0] d;
    d = '0;
    d[3:0] = 4'(n.port);
    d[6:4] = 3'(n.queue);
    d[7] = n.qsel;
    d[9:8] = 2'(n.action);
    d[10] = n.mirror;
    d[11] = n.copy_cpu;
    d[23:12] = 12'(n.vid);
    d[24] = n.untagged;
    ta_write(ita_pkg::TBL_RSV_NHOP, i, d);
  endtask

  // Next hop, rewrite half (TBL_PED_NHOP, index next hop x 2 + half; packet editor chapter):
  // half 0 dmac 47:0, smac 95:48, smac_router 96; half 1 label0 19:0, label1 39:20, mpls_op
  // 41:40, push2 42, tc 45:43, tc_set 46, ttl 54:47, ttl_set 55, evid 67:56, evid_en 68,
  // evid_untag 69.
  task set_ped_nhop(int unsigned i, ita_mdl_tables::nhop_t n);
    bit [127:0] d;
    d = '0;
    d[47:0] = n.dmac;
    d[95:48] = n.smac;
    d[96] = n.smac_router;
    ta_write(ita_pkg::TBL_PED_NHOP, 2 * i, d);
    d = '0;
    d[19:0] = n.label0;
    d[39:20] = n.label1;
    d[41:40] = 2'(n.mpls_op);
    d[42] = n.push2;
    d[45:43] = n.tc;
    d[46] = n.tc_set;
    d[54:47] = n.ttl;
    d[55] = n.ttl_set;
    d[67:56] = 12'(n.evid);
    d[68] = n.evid_en;
    d[69] = n.evid_untag;
    ta_write(ita_pkg::TBL_PED_NHOP, 2 * i + 1, d);
  endtask

  // Group (TBL_RSV_GROUP): rep_base 11:0, rep_len 24:12, excl_src 25 (resolver chapter).
  task set_group(int unsigned g, ita_mdl_tables::group_t e);
    bit [127:0] d;
    d = '0;
    d[11:0] = 12'(e.base);
    d[24:12] = 13'(e.len);
    d[25] = e.excl_src;
    ta_write(ita_pkg::TBL_RSV_GROUP, g, d);
  endtask

  // Replication-list entry (TBL_MCR_LIST): port 3:0, untagged 4, VID 16:5, routed 17, next
  // hop 29:18 (multicast replicator chapter).
  task set_rep(int unsigned i, ita_mdl_tables::rep_t e);
    bit [127:0] d;
    d = '0;
    d[3:0] = 4'(e.port);
    d[4] = e.untagged;
    d[16:5] = 12'(e.vid);
    d[17] = e.routed;
    d[29:18] = 12'(e.nhop);
    ta_write(ita_pkg::TBL_MCR_LIST, i, d);
  endtask

  // Resolver configuration (TBL_RSV_CONFIG, index 0): mirror port 3:0, mirror queue 6:4,
  // no-route trap 8, TTL trap 9, IP-exception trap 10.
  task set_rsv_config(ita_mdl_tables t);
    bit [127:0] d;
    d = '0;
    d[3:0] = 4'(t.mir_port);
    d[6:4] = 3'(t.mir_queue);
    d[8] = t.trap_no_route;
    d[9] = t.trap_ttl;
    d[10] = t.trap_ipx;
    ta_write(ita_pkg::TBL_RSV_CONFIG, 0, d);
  endtask

  // Exact-match configuration (TBL_EM_CFG, index 0): LEARN_MODE 1:0, AGE_EN 2, AGE_NTF_EN 3,
  // LEARN_GAP 31:16, AGE_PERIOD 63:32, NTF_LEVEL 71:64 (exact-match chapter).
  task set_em_cfg(int unsigned mode, bit age_en, bit age_ntf, int unsigned gap, int unsigned period,
                  int unsigned ntf_level);
    bit [127:0] d;
    d = '0;
    d[1:0] = 2'(mode);
    d[2] = age_en;
    d[3] = age_ntf;
    d[31:16] = 16'(gap);
    d[63:32] = 32'(period);
    d[71:64] = 8'(ntf_level);
    ta_write(ita_pkg::TBL_EM_CFG, 0, d);
  endtask

  // Scheduler queue entry (TBL_SCH_QUEUE, index global queue id): dwrr 0, shaper_en 1, weight
  // 15:8, rate 51:32, burst 83:64 (scheduler chapter).
  task set_sch_queue(int unsigned qid, bit dwrr, bit shaper_en, int unsigned weight,
                     int unsigned rate, int unsigned burst);
    bit [127:0] d;
    d = '0;
    d[0] = dwrr;
    d[1] = shaper_en;
    d[15:8] = 8'(weight);
    d[51:32] = 20'(rate);
    d[83:64] = 20'(burst);
    ta_write(ita_pkg::TBL_SCH_QUEUE, qid, d);
  endtask

  // Scheduler port entry (TBL_SCH_PORT, index port): shaper_en 0, quantum_shift 10:8,
  // overhead 21:16, rate 51:32, burst 83:64.
  task set_sch_port(int unsigned port, bit shaper_en, int unsigned qshift, int unsigned overhead,
                    int unsigned rate, int unsigned burst);
    bit [127:0] d;
    d = '0;
    d[0] = shaper_en;
    d[10:8] = 3'(qshift);
    d[21:16] = 6'(overhead);
    d[51:32] = 20'(rate);
    d[83:64] = 20'(burst);
    ta_write(ita_pkg::TBL_SCH_PORT, port, d);
  endtask

  // Buffer admission per queue (TBL_BM_QADM, index global queue id): ALPHA 3:0, RESERVE 18:4;
  // per port (TBL_BM_PADM, index port): PLIM 14:0, PLIM_EN 15 (buffer manager chapter). The
  // model's tables take the same values.
  task set_bm_qadm(int unsigned qid, int unsigned alpha, int unsigned reserve);
    bit [127:0] d;
    d = '0;
    d[3:0] = 4'(alpha);
    d[18:4] = 15'(reserve);
    ta_write(ita_pkg::TBL_BM_QADM, qid, d);
    if (mtbl != null) begin
      mtbl.adm_alpha[qid]   = alpha;
      mtbl.adm_reserve[qid] = reserve;
    end
  endtask

  task set_bm_padm(int unsigned port, bit en, int unsigned plim);
    bit [127:0] d;
    d = '0;
    d[14:0] = 15'(plim);
    d[15] = en;
    ta_write(ita_pkg::TBL_BM_PADM, port, d);
    if (mtbl != null) begin
      mtbl.plim[port]    = plim;
      mtbl.plim_en[port] = en;
    end
  endtask

  // Admission thresholds off on every queue (ALPHA 0, RESERVE 0): every frame is admitted
  // while descriptors and cells last.
  task adm_off();
    for (int unsigned q = 0; q < cfg.total_queues(); q++) set_bm_qadm(q, 0, 0);
  endtask

  // Every queue's admission back to the reset state (the buffer manager chapter).
  task adm_reset();
    for (int unsigned q = 0; q < cfg.total_queues(); q++)
      set_bm_qadm(q, ita_mdl_tables::ADM_ALPHA_RESET, ita_mdl_tables::ADM_RESERVE_RESET);
  endtask

  // Reads the admission configuration back (TBL_BM_QADM of every queue, TBL_BM_PADM of every
  // port, the reserve sum in TBL_BM_ADM bits 31:16) and compares it with the model's tables;
  // returns the number of mismatches (each reported; the caller counts them).
  task check_adm(output int unsigned bad);
    bit [127:0] d;
    longint unsigned rsum;
    bad  = 0;
    rsum = 0;
    for (int unsigned q = 0; q < cfg.total_queues(); q++) begin
      ta_read(ita_pkg::TBL_BM_QADM, q, d);
      rsum += mtbl.adm_reserve[q];
      if (int'(d[3:0]) != mtbl.adm_alpha[q] || int'(d[18:4]) != mtbl.adm_reserve[q]) begin
        bad++;
        $error("reg_layer: TBL_BM_QADM %0d reads ALPHA %0d RESERVE %0d, model %0d %0d", q, d[3:0],
               d[18:4], mtbl.adm_alpha[q], mtbl.adm_reserve[q]);
      end
    end
    for (int unsigned p = 0; p <= cfg.nports; p++) begin
      ta_read(ita_pkg::TBL_BM_PADM, p, d);
      if (int'(d[14:0]) != mtbl.plim[p] || d[15] != mtbl.plim_en[p]) begin
        bad++;
        $error("reg_layer: TBL_BM_PADM %0d reads PLIM %0d PLIM_EN %0d, model %0d %0d", p, d[14:0],
               d[15], mtbl.plim[p], mtbl.plim_en[p]);
      end
    end
    ta_read(ita_pkg::TBL_BM_ADM, 0, d);
    if (longint'(d[31:16]) != ((rsum > 65535) ? 65535 : rsum)) begin
      bad++;
      $error("reg_layer: TBL_BM_ADM reserve sum %0d, model %0d", d[31:16], rsum);
    end
  endtask

  task set_rsv_vlan(int unsigned vid, ita_mdl_tables::vlan_t v);
    ita_rsv_pkg::rsv_vlan_t e;
    bit [8:0] ports;
    ports = 9'((1 << (cfg.nports + 1)) - 1);
    e = '0;
    e.valid = v.valid;
    e.route_en = v.route_en;
    e.learn_en = v.learn_en;
    e.flood_group = 10'(v.flood_group);
    e.untagged = v.untagged & ports;
    e.member = v.member & ports;
    ta_write(ita_pkg::TBL_RSV_VLAN, vid, 128'(e));
  endtask

  task set_pcp_map(int unsigned pcp, bit [2:0] tc);
    ta_write(ita_pkg::TBL_RSV_PCP_MAP, pcp, 128'(tc));
  endtask

  task set_dscp_map(int unsigned dscp, bit [2:0] tc);
    ta_write(ita_pkg::TBL_RSV_DSCP_MAP, dscp, 128'(tc));
  endtask

  // -----------------------------------------------------------------------------------------
  // Counters: 64-bit packets and bytes per entry of the counter tables
  // -----------------------------------------------------------------------------------------
  static function void cnt_decode(bit [127:0] d, output longint unsigned pkts,
                                  output longint unsigned bytes);
    pkts  = d[63:0];
    bytes = d[127:64];
  endfunction

  task read_cnt(ita_pkg::table_id_e tbl, int unsigned index, output longint unsigned pkts,
                output longint unsigned bytes, input bit snap = 1'b0);
    bit [127:0] d;
    bit err;
    ta_access(tbl, index | (int'(snap) << 16), 1'b0, 1'b0, '0, d, err, 1'b0, 1'b0);
    cnt_decode(d, pkts, bytes);
  endtask

  function int unsigned port_cnt_index(ita_pkg::port_cnt_dir_e dir, int unsigned p);
    return int'(dir) * 16 + p;
  endfunction

  function int unsigned q_cnt_index(ita_pkg::queue_cnt_kind_e kind, int unsigned qid);
    return int'(kind) * 128 + qid;
  endfunction

  // The replicator's counters (observability chapter): TBL_OBS_MC_CNT (0x93) index
  // {kind[8:7], qid[6:0]}, kind 0 copies enqueued, 1 copies dropped; TBL_OBS_MC_DROP_CNT
  // (0x94) index reason; TBL_OBS_EM_CNT (0x95) index em_evt_e. Snapshot reads: index bit 16.
  localparam int unsigned OBS_SNAP_BIT = 16;
  localparam bit [7:0] TBL_OBS_MC_CNT = 8'h93;
  localparam bit [7:0] TBL_OBS_MC_DROP_CNT = 8'h94;
  localparam bit [7:0] TBL_OBS_EM_CNT = 8'h95;
  localparam bit [7:0] TBL_OBS_CTRL = 8'h98;

  function int unsigned mc_cnt_index(int unsigned kind, int unsigned qid);
    return kind * 128 + qid;
  endfunction

  // Requests a snapshot of every counter (a write of TBL_OBS_CTRL entry 0).
  task snapshot();
    ta_write(ita_pkg::table_id_e'(TBL_OBS_CTRL), 0, '0);
  endtask
endclass : ita_reg_layer
