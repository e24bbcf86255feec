// ita_ped_edit_model: the bench's own implementation of the editor's byte-level definition
// (specification, chapter "Packet editor and dispatcher", section "Editor": which frames are
// edited, output frame layout, MAC addresses, VLAN tags, EtherType and MPLS, IP edits, length
// change; "Next-hop rewrite half" for the entry's fields). Written from the chapter, not from
// the design; the corpus run checks it against the scapy-built expected frames of the corpus.
// Also the slot count of a frame (chapter, Realigning shifter: delay d and bubbles B).
class ita_ped_nh;
  // Half 0: bits 47:0 dmac, 95:48 smac, 96 smac_router. Half 1: 19:0 label0, 39:20 label1,
  // 41:40 mpls_op, 42 push2, 45:43 tc, 46 tc_set, 54:47 ttl, 55 ttl_set, 67:56 evid,
  // 68 evid_en, 69 evid_untag. Bits not listed read as 0.
  logic [96:0] h0 = '0;
  logic [69:0] h1 = '0;

  function logic [47:0] dmac();
    return h0[47:0];
  endfunction
  function logic [47:0] smac();
    return h0[95:48];
  endfunction
  function bit smac_router();
    return h0[96];
  endfunction
  function logic [19:0] label0();
    return h1[19:0];
  endfunction
  function logic [19:0] label1();
    return h1[39:20];
  endfunction
  function logic [1:0] mpls_op();
    return h1[41:40];
  endfunction
  function bit push2();
    return h1[42];
  endfunction
  function logic [2:0] tc();
    return h1[45:43];
  endfunction
  function bit tc_set();
    return h1[46];
  endfunction
  function logic [7:0] ttl();
    return h1[54:47];
  endfunction
  function bit ttl_set();
    return h1[55];
  endfunction
  function logic [11:0] evid();
    return h1[67:56];
  endfunction
  function bit evid_en();
    return h1[68];
  endfunction
  function bit evid_untag();
    return h1[69];
  endfunction

  function ita_ped_nh copy();
    ita_ped_nh c;
    c = new();
    c.h0 = h0;
    c.h1 = h1;
    return c;
  endfunction
endclass : ita_ped_nh

class ita_ped_edit_model;
  // What the last call of edit() applied, for the editor's trace record (chapter, Trace
  // records: the VLAN and MPLS operations applied, VOP_NONE / MOP_NONE for one that does not
  // apply; ttl_out the first rebuilt label's TTL where labels are pushed or swapped, else the
  // IP TTL or hop limit written by the decrement, else 0; vid_out the outer tag's VID on
  // egress, 0 without an outer tag).
  static vlan_op_e    ap_op0;
  static vlan_op_e    ap_op1;
  static mpls_op_e    ap_mop;
  static byte unsigned ap_ttl;
  static logic [11:0] ap_vid;

  // The same for a frame that leaves as stored (not edited): no operation, no TTL written,
  // the input's outer tag (if any) is the output's.
  static function void as_stored(const ref byte unsigned fin[], input hdr_vec_t present);
    ap_op0 = VOP_NONE;
    ap_op1 = VOP_NONE;
    ap_mop = MOP_NONE;
    ap_ttl = 0;
    ap_vid = present[HDR_VLAN0] ? {fin[14][3:0], fin[15]} : 12'h000;
  endfunction

  // dec(x) = x - 1, and 0 for x = 0.
  static function byte unsigned dec(byte unsigned x);
    return (x == 0) ? 8'd0 : x - 8'd1;
  endfunction

  // The descriptor asks for an edit (chapter, Which frames are edited).
  static function bit asks(rewrite_t rw);
    return rw.routed || (rw.vlan_op != VOP_NONE) || (rw.vlan1_op != VOP_NONE);
  endfunction

  static function void push32(ref byte unsigned q[$], logic [31:0] v);
    for (int i = 3; i >= 0; i--) q.push_back(v[8*i+:8]);
  endfunction

  // The frame gets an edit: routed (MAC rewrite at least), or a tag operation that applies (a
  // push; a pop or rewrite of a tag the frame has). A pop or rewrite of a missing tag does
  // nothing (chapter, VLAN tags), so a bridged frame with only such operations leaves
  // unchanged and is taken as not edited for the shifter's delay d (the chapter says "every
  // edited frame" without defining the term further; this reading is the bench's).
  static function bit edits(hdr_vec_t present, rewrite_t rw);
    if (rw.routed) return 1;
    if (rw.vlan_op == VOP_PUSH || rw.vlan1_op == VOP_PUSH) return 1;
    if (present[HDR_VLAN0] && rw.vlan_op != VOP_NONE) return 1;
    if (present[HDR_VLAN1] && rw.vlan1_op != VOP_NONE) return 1;
    return 0;
  endfunction

  // The edited frame of input frame fin (a frame to a MAC port, not discarded). Returns the
  // length change delta.
  static function int edit(const ref byte unsigned fin[], input hdr_vec_t present,
                           input hdr_offsets_t off, input rewrite_t rw, input ita_ped_nh nh,
                           input logic [47:0] rmac, ref byte unsigned fout[$]);
    int unsigned nt_in, et_in, p_in, mo;
    bit has_t0, has_t1, has_m, bottom, ip, v4, v6, routed;
    vlan_op_e op0, op1;
    logic [11:0] vid0, vid1;
    logic [31:0] t0, t1, top, tags[$], lbls[$];
    logic [15:0] et_out;
    bit pushn0, pushn1, keep0, keep1, m_push, m_swap, m_pop, ip_edit;
    int unsigned nt_out, npush;
    byte unsigned tail[$];
    byte unsigned ip_ttl_new;
    int unsigned ti;
    int unsigned l3o;
    fout.delete();
    if (!asks(rw)) begin
      foreach (fin[i]) fout.push_back(fin[i]);
      as_stored(fin, present);
      return 0;
    end
    routed = rw.routed;
    has_t0 = present[HDR_VLAN0];
    has_t1 = present[HDR_VLAN1];
    nt_in = int'(has_t0) + int'(has_t1);
    et_in = 12 + 4 * nt_in;
    t0 = {fin[12], fin[13], fin[14], fin[15]};
    t1 = {fin[16], fin[17], fin[18], fin[19]};
    has_m = present[HDR_MPLS0];
    bottom = !present[HDR_MPLS1];
    v4 = present[HDR_IPV4];
    v6 = present[HDR_IPV6];
    ip = v4 || v6;
    // Offsets in plain integers (a struct field inside an index expression is avoided).
    mo = off.mpls0;
    l3o = off.l3;
    top = has_m ? {fin[mo], fin[mo+1], fin[mo+2], fin[mo+3]} : 32'h0;
    // VLAN operations
    if (routed && nh.evid_en()) begin
      if (has_t0) op0 = nh.evid_untag() ? VOP_POP : VOP_REWRITE;
      else op0 = nh.evid_untag() ? VOP_NONE : VOP_PUSH;
      vid0 = nh.evid();
    end else begin
      op0  = rw.vlan_op;
      vid0 = rw.vlan_vid;
    end
    op1 = rw.vlan1_op;
    vid1 = rw.vlan1_vid;
    pushn0 = (op0 == VOP_PUSH);
    pushn1 = (op1 == VOP_PUSH);
    keep0 = has_t0 && (op0 != VOP_POP);
    keep1 = has_t1 && (op1 != VOP_POP);
    if (has_t0 && op0 == VOP_REWRITE) t0[11:0] = vid0;
    if (has_t1 && op1 == VOP_REWRITE) t1[11:0] = vid1;
    nt_out = int'(pushn0) + int'(pushn1) + int'(keep0) + int'(keep1);
    if (pushn0) begin
      tags.push_back({(nt_out >= 2) ? 16'h88A8 : 16'h8100, rw.vlan_pcp, 1'b0, vid0});
      if (pushn1) tags.push_back({16'h8100, rw.vlan_pcp, 1'b0, vid1});
      if (keep0) tags.push_back(t0);
      if (keep1) tags.push_back(t1);
    end else begin
      if (keep0) tags.push_back(t0);
      if (pushn1) tags.push_back({16'h8100, rw.vlan_pcp, 1'b0, vid1});
      if (keep1) tags.push_back(t1);
    end
    // MPLS
    et_out = {fin[et_in], fin[et_in+1]};
    m_push = routed && (nh.mpls_op() == MOP_PUSH);
    m_swap = routed && (nh.mpls_op() == MOP_SWAP) && has_m;
    m_pop = routed && (nh.mpls_op() == MOP_POP) && has_m && (!bottom || ip);
    ip_edit = routed && ip && (!has_m || (m_pop && bottom));
    ip_ttl_new = 0;
    if (ip_edit || (m_push && !has_m && ip)) begin
      ti = l3o + (v4 ? 8 : 7);
      ip_ttl_new = dec(fin[ti]);
    end
    p_in = 14 + 4 * nt_in;
    if (m_push) begin
      logic [2:0] tcv;
      logic [7:0] ttlv;
      npush = nh.push2() ? 2 : 1;
      tcv   = nh.tc_set() ? nh.tc() : (has_m ? top[11:9] : 3'd0);
      if (nh.ttl_set()) ttlv = nh.ttl();
      else if (has_m) ttlv = dec(top[7:0]);
      else if (ip) ttlv = ip_ttl_new;
      else ttlv = 8'd255;
      lbls.push_back({nh.label0(), tcv, (npush == 1) && !has_m, ttlv});
      if (npush == 2) lbls.push_back({nh.label1(), tcv, !has_m, ttlv});
      if (!has_m) et_out = 16'h8847;
    end else if (m_swap) begin
      lbls.push_back({nh.label0(), nh.tc_set() ? nh.tc() : top[11:9], top[8], dec(top[7:0])});
      p_in += 4;
    end else if (m_pop) begin
      p_in += 4;
      if (bottom) et_out = v4 ? 16'h0800 : 16'h86DD;
    end
    // Operations applied (a pop or rewrite of a missing tag, a swap or pop that does not
    // apply: none)
    ap_op0 = (op0 == VOP_PUSH || (has_t0 && op0 != VOP_NONE)) ? op0 : VOP_NONE;
    ap_op1 = (op1 == VOP_PUSH || (has_t1 && op1 != VOP_NONE)) ? op1 : VOP_NONE;
    ap_mop = m_push ? MOP_PUSH : (m_swap ? MOP_SWAP : (m_pop ? MOP_POP : MOP_NONE));
    if (lbls.size() > 0) ap_ttl = lbls[0][7:0];
    else if (ip_edit) ap_ttl = ip_ttl_new;
    else ap_ttl = 0;
    ap_vid = (tags.size() > 0) ? tags[0][11:0] : 12'h000;
    // Tail with the IP edits (input offsets)
    for (int unsigned i = p_in; i < fin.size(); i++) tail.push_back(fin[i]);
    if (ip_edit) begin
      if (v4) begin
        int unsigned o;
        logic [16:0] s;
        logic [15:0] hc;
        o = l3o - p_in;
        if (tail[o+8] != 0) begin
          tail[o+8] = ip_ttl_new;
          hc = {tail[o+10], tail[o+11]};
          s = {1'b0, ~hc} + 17'h0FEFF;
          s = {1'b0, s[15:0]} + {16'h0, s[16]};
          hc = ~s[15:0];
          tail[o+10] = hc[15:8];
          tail[o+11] = hc[7:0];
        end
      end else begin
        ti = l3o - p_in + 7;
        tail[ti] = ip_ttl_new;
      end
    end
    // Output
    for (int i = 0; i < 6; i++) begin
      if (routed) fout.push_back(nh.dmac() [8*(5-i)+:8]);
      else fout.push_back(fin[i]);
    end
    for (int i = 0; i < 6; i++) begin
      if (routed) fout.push_back(nh.smac_router() ? rmac[8*(5-i)+:8] : nh.smac() [8*(5-i)+:8]);
      else fout.push_back(fin[6+i]);
    end
    foreach (tags[i]) push32(fout, tags[i]);
    fout.push_back(et_out[15:8]);
    fout.push_back(et_out[7:0]);
    foreach (lbls[i]) push32(fout, lbls[i]);
    foreach (tail[i]) fout.push_back(tail[i]);
    return int'(fout.size()) - int'(fin.size());
  endfunction

  // Bubbles of a frame of len bytes with length change delta (chapter, Realigning shifter:
  // S = M + d slots, B = M + d - N). edited: the descriptor asks for an edit.
  static function int unsigned bubbles(int unsigned len, int delta, bit edited);
    int unsigned n, m, d;
    n = (len + CB - 1) / CB;
    m = (len + delta + CB - 1) / CB;
    d = 0;
    if (edited) begin
      if (CB == 64) d = ((n >= 2) && (delta < 0)) ? 1 : 0;
      else d = 1;
    end
    return m + d - n;
  endfunction
endclass : ita_ped_edit_model
