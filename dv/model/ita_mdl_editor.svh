// ita_mdl_editor: the reference edits of the packet editor, applied to one copy of a frame:
// the bytes that copy must leave with. Written from the packet editor chapter ("Editor":
// which frames are edited, output frame layout, MAC addresses, VLAN tags, EtherType and MPLS,
// IP edits), independently of the editor's own arithmetic: the model builds the output as a
// list of bytes, and the IPv4 header checksum is recomputed in full over the edited header
// (the editor updates it incrementally; for a header whose checksum was right both give the
// same value).
//
// egress_bytes() builds a copy's bytes from the frame as the aggregator passed it on: a copy
// to the CPU port is never edited and leaves behind the 16-byte trap header (bytes 8-11, the
// ingress timestamp, not compared); any other copy is edited by its own rewrite instruction
// and, when routed, by the rewrite half of its next hop.
class ita_mdl_editor;
  typedef byte unsigned bytes_t[$];
  ita_mdl_cfg               cfg;
  ita_mdl_tables            tbl;
  // The edits the last edit() applied (the packet editor chapter, "Trace records": an
  // operation that does not apply is VOP_NONE / MOP_NONE): outer and inner tag operation,
  // MPLS operation, the TTL written (first label where labels are pushed or swapped, else the
  // IP TTL or hop limit of the decrement, else 0) and the outer VID on egress (0 untagged;
  // a copy to the CPU port, not edited, has 0).
  ita_pkg::vlan_op_e        ap_vlan_op;
  ita_pkg::vlan_op_e        ap_vlan1_op;
  ita_pkg::mpls_op_e        ap_mpls_op;
  bit                [ 7:0] ap_ttl;
  bit                [11:0] ap_vid;

  function new(ita_mdl_cfg c, ita_mdl_tables t);
    cfg = c;
    tbl = t;
  endfunction

  // The 16-byte trap header (the shared package, "CPU trap header"): trap reason, ingress
  // port, original length, trace id, drop reason of the frame.
  function void trap_header(ita_mdl_expect x, ita_pkg::trap_reason_e r, ita_pkg::drop_reason_e dr,
                            ref byte unsigned h[16]);
    foreach (h[i]) h[i] = 8'd0;
    h[0] = 8'(r);
    h[1] = 8'(x.desc.src_port);
    h[2] = 8'(x.rx_len >> 8);
    h[3] = 8'(x.rx_len);
    h[4] = 8'(x.frm.trace_id >> 8);
    h[5] = 8'(x.frm.trace_id);
    h[6] = 8'(int'(dr) >> 8);
    h[7] = 8'(dr);
  endfunction

  function void egress_bytes(ita_mdl_expect x, ita_mdl_copy c);
    byte unsigned d[$];
    c.exp_data.delete();
    c.cmp_skip.delete();
    d = x.frm.data[0:x.rx_len-1];
    if (c.port == cfg.cpu_port) begin
      byte unsigned h[16];
      trap_header(x, c.trap_reason, c.drop_reason, h);
      foreach (h[i]) begin
        c.exp_data.push_back(h[i]);
        c.cmp_skip.push_back(i >= 8 && i < 12);
      end
      c.ed_vlan_op  = ita_pkg::VOP_NONE;
      c.ed_vlan1_op = ita_pkg::VOP_NONE;
      c.ed_mpls_op  = ita_pkg::MOP_NONE;
      c.ed_ttl      = '0;
      // The editor's record gives 0 on the CPU port (the chapter: the trapped frame's tag
      // is not reported)
      c.ed_vid      = '0;
    end else begin
      d             = edit(d, x.pr, c.rw);
      c.ed_vlan_op  = ap_vlan_op;
      c.ed_vlan1_op = ap_vlan1_op;
      c.ed_mpls_op  = ap_mpls_op;
      c.ed_ttl      = ap_ttl;
      c.ed_vid      = ap_vid;
    end
    foreach (d[i]) begin
      c.exp_data.push_back(d[i]);
      c.cmp_skip.push_back(1'b0);
    end
  endfunction

  static function bit [7:0] dec(bit [7:0] v);
    return (v == 0) ? 8'd0 : v - 8'd1;
  endfunction

  local static function void put16(ref byte unsigned q[$], input bit [15:0] v);
    q.push_back(v[15:8]);
    q.push_back(v[7:0]);
  endfunction

  local static function void put32(ref byte unsigned q[$], input bit [31:0] v);
    put16(q, v[31:16]);
    put16(q, v[15:0]);
  endfunction

  // The edited frame (the chapter's output frame layout).
  function bytes_t edit(bytes_t d, ita_pkg::parse_result_t pr, ita_pkg::rewrite_t rw);
    byte unsigned o[$];
    ita_mdl_tables::nhop_t n;
    bit has_t0;
    bit has_t1;
    int unsigned nt_in;
    int unsigned et_in;
    bit [15:0] et;
    bit [31:0] t0;
    bit [31:0] t1;
    ita_pkg::vlan_op_e op0;
    ita_pkg::vlan_op_e op1;
    int unsigned vid0;
    bit [31:0] tags[$];
    int unsigned nt_out;
    bit has_m;
    bit bottom;
    bit ip;
    bit [31:0] top;
    ita_pkg::mpls_op_e mop;
    bit [31:0] lbl_front[$];  // labels between ET' and the tail
    int unsigned p_in;
    bit ip_edit;
    bit [7:0] ip_ttl_new;
    ap_vlan_op  = ita_pkg::VOP_NONE;
    ap_vlan1_op = ita_pkg::VOP_NONE;
    ap_mpls_op  = ita_pkg::MOP_NONE;
    ap_ttl      = '0;
    ap_vid      = pr.present[ita_pkg::HDR_VLAN0] ? pr.vlan0_tci[11:0] : '0;
    if (rw.vlan_op == ita_pkg::VOP_NONE && rw.vlan1_op == ita_pkg::VOP_NONE && !rw.routed) return d;
    n = tbl.get_nhop(rw.routed ? int'(rw.nhop) : 0);
    has_t0 = pr.present[ita_pkg::HDR_VLAN0];
    has_t1 = pr.present[ita_pkg::HDR_VLAN1];
    nt_in = int'(has_t0) + int'(has_t1);
    et_in = 12 + 4 * nt_in;
    et = {d[et_in], d[et_in+1]};
    t0 = {d[12], d[13], d[14], d[15]};
    t1 = {d[16], d[17], d[18], d[19]};
    // MAC addresses
    if (rw.routed) begin
      bit [47:0] sa;
      sa = n.smac_router ? tbl.router_mac : n.smac;
      for (int i = 5; i >= 0; i--) o.push_back(n.dmac[8*i+:8]);
      for (int i = 5; i >= 0; i--) o.push_back(sa[8*i+:8]);
    end else begin
      for (int i = 0; i < 12; i++) o.push_back(d[i]);
    end
    // VLAN tags
    if (rw.routed && n.evid_en) begin
      if (has_t0) op0 = n.evid_untag ? ita_pkg::VOP_POP : ita_pkg::VOP_REWRITE;
      else op0 = n.evid_untag ? ita_pkg::VOP_NONE : ita_pkg::VOP_PUSH;
      vid0 = n.evid;
    end else begin
      op0  = rw.vlan_op;
      vid0 = rw.vlan_vid;
    end
    op1 = rw.vlan1_op;
    nt_out = int'(op0 == ita_pkg::VOP_PUSH) + int'(op1 == ita_pkg::VOP_PUSH) +
        int'(has_t0 && op0 != ita_pkg::VOP_POP) + int'(has_t1 && op1 != ita_pkg::VOP_POP);
    if (has_t0 && op0 == ita_pkg::VOP_REWRITE) t0[11:0] = 12'(vid0);
    if (has_t1 && op1 == ita_pkg::VOP_REWRITE) t1[11:0] = 12'(rw.vlan1_vid);
    begin
      bit [31:0] n0;
      bit [31:0] n1;
      n0 = {(nt_out >= 2) ? 16'h88a8 : 16'h8100, rw.vlan_pcp, 1'b0, 12'(vid0)};
      n1 = {16'h8100, rw.vlan_pcp, 1'b0, rw.vlan1_vid};
      if (op0 == ita_pkg::VOP_PUSH) begin
        tags.push_back(n0);
        if (op1 == ita_pkg::VOP_PUSH) tags.push_back(n1);
        if (has_t0) tags.push_back(t0);
        if (has_t1 && op1 != ita_pkg::VOP_POP) tags.push_back(t1);
      end else begin
        if (has_t0 && op0 != ita_pkg::VOP_POP) tags.push_back(t0);
        if (op1 == ita_pkg::VOP_PUSH) tags.push_back(n1);
        if (has_t1 && op1 != ita_pkg::VOP_POP) tags.push_back(t1);
      end
    end
    foreach (tags[i]) put32(o, tags[i]);
    ap_vid = (tags.size() > 0) ? tags[0][11:0] : '0;
    if (op0 == ita_pkg::VOP_PUSH || (has_t0 && op0 inside {ita_pkg::VOP_POP, ita_pkg::VOP_REWRITE}))
      ap_vlan_op = op0;
    if (op1 == ita_pkg::VOP_PUSH || (has_t1 && op1 inside {ita_pkg::VOP_POP, ita_pkg::VOP_REWRITE}))
      ap_vlan1_op = op1;
    // EtherType and MPLS
    has_m = pr.present[ita_pkg::HDR_MPLS0];
    bottom = !pr.present[ita_pkg::HDR_MPLS1];
    ip = pr.present[ita_pkg::HDR_IPV4] || pr.present[ita_pkg::HDR_IPV6];
    top = '0;
    if (has_m) begin
      int unsigned mo;
      mo = pr.off.mpls0;
      for (int unsigned b = 0; b < 4; b++) top[8*(3-b)+:8] = d[mo+b];
    end
    mop = rw.routed ? n.mpls_op : ita_pkg::MOP_NONE;
    if (mop == ita_pkg::MOP_SWAP && !has_m) mop = ita_pkg::MOP_NONE;
    if (mop == ita_pkg::MOP_POP && !(has_m && (!bottom || ip))) mop = ita_pkg::MOP_NONE;
    p_in = 14 + 4 * nt_in;
    ip_edit = rw.routed && ip && (!has_m || (mop == ita_pkg::MOP_POP && bottom));
    ip_ttl_new = dec(pr.ttl);
    case (mop)
      ita_pkg::MOP_PUSH: begin
        int unsigned np;
        np = n.push2 ? 2 : 1;
        for (int unsigned i = 0; i < np; i++) begin
          bit [19:0] l;
          bit [2:0] tc;
          bit [7:0] ttl;
          bit s;
          l   = (i == 0) ? n.label0 : n.label1;
          tc  = n.tc_set ? n.tc : has_m ? top[11:9] : 3'd0;
          ttl = n.ttl_set ? n.ttl : has_m ? dec(top[7:0]) : ip ? ip_ttl_new : 8'd255;
          s   = !has_m && (i == np - 1);
          lbl_front.push_back({l, tc, s, ttl});
        end
        if (!has_m) et = 16'h8847;
      end
      ita_pkg::MOP_SWAP: begin
        lbl_front.push_back({n.label0, n.tc_set ? n.tc : top[11:9], top[8], dec(top[7:0])});
        p_in += 4;
      end
      ita_pkg::MOP_POP: begin
        if (bottom) et = pr.present[ita_pkg::HDR_IPV4] ? 16'h0800 : 16'h86dd;
        p_in += 4;
      end
      default: ;
    endcase
    put16(o, et);
    foreach (lbl_front[i]) put32(o, lbl_front[i]);
    ap_mpls_op = mop;
    if (mop inside {ita_pkg::MOP_PUSH, ita_pkg::MOP_SWAP}) ap_ttl = lbl_front[0][7:0];
    else if (ip_edit) ap_ttl = ip_ttl_new;
    // Tail, with the IP edits
    begin
      int unsigned tail0;
      int unsigned l3;
      tail0 = o.size();
      for (int unsigned i = p_in; i < d.size(); i++) o.push_back(d[i]);
      if (ip_edit) begin
        // the IP header moves with the tail
        l3 = int'(pr.off.l3) - int'(p_in) + tail0;
        if (pr.present[ita_pkg::HDR_IPV4]) begin
          o[l3+8] = ip_ttl_new;
          ipv4_checksum(o, l3, 4 * int'(o[l3][3:0]));
        end else begin
          o[l3+7] = ip_ttl_new;
        end
      end
    end
    return o;
  endfunction

  // Writes the IPv4 header checksum of the header of n bytes at l3, computed in full.
  static function void ipv4_checksum(ref byte unsigned o[$], input int unsigned l3,
                                     input int unsigned n);
    int unsigned s;
    o[l3+10] = 8'd0;
    o[l3+11] = 8'd0;
    s = 0;
    for (int unsigned i = 0; i < n; i += 2) s += {o[l3+i], o[l3+i+1]};
    while (s > 32'hffff) s = (s & 32'hffff) + (s >> 16);
    s = ~s & 32'hffff;
    o[l3+10] = 8'(s >> 8);
    o[l3+11] = 8'(s);
  endfunction
endclass : ita_mdl_editor
