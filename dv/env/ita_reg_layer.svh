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
// hash 1, then the overflow CAM; the hashes are computed here from that definition.
class ita_reg_layer;
  // Generator polynomials of the two bucket hashes (exact-match chapter, "Hash functions")
  localparam bit [15:0] POLY0 = 16'h8BB7;
  localparam bit [15:0] POLY1 = 16'h755B;
  ita_axil_master           axil;
  ita_mdl_cfg               cfg;
  int unsigned              errors;
  longint unsigned          ta_accesses;
  // Ways used per bucket of each hash table, CAM slots used (what this layer installed)
  local int unsigned        used0[int unsigned];
  local int unsigned        used1[int unsigned];
  local int unsigned        cam_used;
  // Values of TA_WDATA0..3 as last written, where known
  local bit          [31:0] wdata_val           [4];
  local bit                 wdata_known         [4];

  function new(ita_axil_master m, ita_mdl_cfg c);
    axil        = m;
    cfg         = c;
    errors      = 0;
    ta_accesses = 0;
    cam_used    = 0;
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
  // Exact-match entries: CRC-16 of the 60-bit key {vid, mac} (key bit 59 first, initial
  // remainder 0, not reflected), polynomial 0x8BB7 for hash 0 and 0x755B for hash 1, folded
  // to the bucket index width (bucket bit i = XOR of remainder bits j, j mod width = i).
  // -----------------------------------------------------------------------------------------
  static function bit [15:0] crc16(bit [15:0] poly, bit [59:0] key);
    bit [15:0] c;
    c = '0;
    for (int i = 59; i >= 0; i--) begin
      bit fb;
      fb = c[15] ^ key[i];
      c  = {c[14:0], 1'b0};
      if (fb) c ^= poly;
    end
    return c;
  endfunction

  function int unsigned bucket(int unsigned h, bit [59:0] key);
    bit [15:0] c;
    bit [15:0] b;
    int unsigned bw;
    bw = ita_cfg_pkg::idx_w(cfg.mac_buckets);
    c  = crc16((h == 0) ? POLY0 : POLY1, key);
    b  = '0;
    for (int unsigned j = 0; j < 16; j++) b[j%bw] ^= c[j];
    return int'(b) & (cfg.mac_buckets - 1);
  endfunction

  // Table data of an entry: ita_pkg::em_entry_t in bits 73:0.
  static function bit [127:0] em_data(ita_pkg::em_entry_t e);
    return 128'(e);
  endfunction

  // Takes the place where the exact-match engine looks for a key: the next free way of its
  // bucket of hash 0, else of hash 1, else the next CAM slot; ok = 0 when every place is taken.
  function void alloc_mac(bit [59:0] key, output ita_pkg::table_id_e tbl, output int unsigned idx,
                          output bit ok);
    int unsigned b;
    ok  = 1'b1;
    tbl = ita_pkg::TBL_EM_CAM;
    idx = 0;
    b   = bucket(0, key);
    if (!used0.exists(b)) used0[b] = 0;
    if (used0[b] < cfg.mac_ways) begin
      tbl = ita_pkg::TBL_EM_BUCKET0;
      idx = b * cfg.mac_ways + used0[b];
      used0[b]++;
      return;
    end
    b = bucket(1, key);
    if (!used1.exists(b)) used1[b] = 0;
    if (used1[b] < cfg.mac_ways) begin
      tbl = ita_pkg::TBL_EM_BUCKET1;
      idx = b * cfg.mac_ways + used1[b];
      used1[b]++;
      return;
    end
    if (cam_used < cfg.mac_cam) begin
      idx = cam_used;
      cam_used++;
      return;
    end
    ok = 1'b0;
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
    used0.delete();
    used1.delete();
    cam_used = 0;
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
    ta_write(ita_pkg::TBL_RSV_PORT, p, 128'(e));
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
                output longint unsigned bytes);
    bit [127:0] d;
    bit err;
    ta_access(tbl, index, 1'b0, 1'b0, '0, d, err, 1'b0, 1'b0);
    cnt_decode(d, pkts, bytes);
  endtask

  function int unsigned port_cnt_index(ita_pkg::port_cnt_dir_e dir, int unsigned p);
    return int'(dir) * 16 + p;
  endfunction

  function int unsigned q_cnt_index(ita_pkg::queue_cnt_kind_e kind, int unsigned qid);
    return int'(kind) * 128 + qid;
  endfunction
endclass : ita_reg_layer
