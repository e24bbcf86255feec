// ita_acl_model: the table of the chapter "Ternary ACL": slots, staging register, default
// action, commit count; key forming (section "Key", formed here from the chapter's tables),
// the lowest-index search with the pair rule (section "Slots and entries"), the commit and its
// refusals (section "Table access").
class ita_acl_model;
  slot_m_t     slots     [SPEC_NSLOTS];
  act_t        dflt;
  key_t        stg_av;
  key_t        stg_am;
  key_t        stg_bv;
  key_t        stg_bm;
  int unsigned n_commits;

  function new();
    clear();
  endfunction

  // State after reset and the init sweep: every slot invalid and zero, staging and default 0.
  function void clear();
    foreach (slots[s]) begin
      slots[s].value = '0;
      slots[s].mask = '0;
      slots[s].valid = 1'b0;
      slots[s].upper = 1'b0;
      slots[s].ipv6 = 1'b0;
      slots[s].act = '0;
      slots[s].ipv6_known = 1'b1;
      slots[s].act_known = 1'b1;
    end
    dflt = '0;
    stg_av = '0;
    stg_am = '0;
    stg_bv = '0;
    stg_bm = '0;
    n_commits = 0;
  endfunction

  function ita_acl_model clone();
    ita_acl_model m;
    m = new();
    m.slots = slots;
    m.dflt = dflt;
    m.stg_av = stg_av;
    m.stg_am = stg_am;
    m.stg_bv = stg_bv;
    m.stg_bm = stg_bm;
    m.n_commits = n_commits;
    return m;
  endfunction

  // Key K, table "Key K": absent headers' fields zero.
  static function key_t form_key(parse_result_t r, port_t p, vid_t v);
    key_t k;
    bit   ip;
    bit   l4;
    ip = r.present[HDR_IPV4] || r.present[HDR_IPV6];
    l4 = r.present[HDR_TCP] || r.present[HDR_UDP];
    k = '0;
    k[255:252] = 4'(p);
    k[251:240] = 12'(v);
    k[239:224] = r.ethertype;
    k[223:176] = r.mac_da;
    k[175:128] = r.mac_sa;
    if (ip) begin
      k[127:96] = r.ip_src[31:0];
      k[95:64]  = r.ip_dst[31:0];
      k[63:56]  = r.ip_proto;
      k[55:50]  = r.dscp;
      k[49:48]  = r.ecn;
    end
    if (l4) begin
      k[47:32] = r.l4_sport;
      k[31:16] = r.l4_dport;
    end
    if (r.present[HDR_TCP]) k[15:8] = r.tcp_flags;
    k[0] = r.present[HDR_VLAN0];
    k[1] = r.present[HDR_VLAN1];
    k[2] = r.present[HDR_MPLS0];
    k[3] = r.present[HDR_IPV4];
    k[4] = r.present[HDR_IPV6];
    k[5] = r.present[HDR_TCP];
    k[6] = r.present[HDR_UDP];
    k[7] = r.fragmented;
    return k;
  endfunction

  // Upper key KU, table "Upper key KU".
  static function key_t form_ukey(parse_result_t r);
    key_t k;
    k = '0;
    if (r.present[HDR_IPV6]) begin
      k[255:160] = r.ip_src[127:32];
      k[159:64]  = r.ip_dst[127:32];
    end
    return k;
  endfunction

  // Section "Action": a redirect names a kind that exists, a port and queue that exist.
  static function bit action_ok(act_t a);
    if (a[1:0] != 2'd3) return 1'b1;
    if (a[3:2] == 2'd3) return 1'b0;
    if (a[3:2] <= 2'd1 && int'(a[7:4]) > int'(SPEC_CPU_PORT)) return 1'b0;
    if (a[3:2] == 2'd1 && int'(a[10:8]) >= int'(SPEC_NQ)) return 1'b0;
    return 1'b1;
  endfunction

  function exp_t lookup(key_t k, key_t ku);
    exp_t e;
    e.hit = 1'b0;
    e.idx = 0;
    e.act = dflt;
    for (int unsigned s = 0; s < SPEC_NSLOTS; s++) begin
      if (!slots[s].valid || slots[s].upper) continue;
      if (s % 2 == 0 && slots[s+1].upper) begin
        if (!slots[s+1].valid) continue;
        if ((((k ^ slots[s].value) & slots[s].mask) != '0)) continue;
        // Bits 63:0 of an upper half are not compared, whatever its mask.
        if ((((ku ^ slots[s+1].value) & slots[s+1].mask) >> 64) != '0) continue;
      end else begin
        if ((((k ^ slots[s].value) & slots[s].mask) != '0)) continue;
      end
      e.hit = 1'b1;
      e.idx = s;
      e.act = slots[s].act;
      return e;
    end
    return e;
  endfunction

  // Staging write, words 0 to 7.
  function void stage(int unsigned w, logic [127:0] d);
    case (w)
      0: stg_av[127:0] = d;
      1: stg_av[255:128] = d;
      2: stg_am[127:0] = d;
      3: stg_am[255:128] = d;
      4: stg_bv[127:0] = d;
      5: stg_bv[255:128] = d;
      6: stg_bm[127:0] = d;
      7: stg_bm[255:128] = d;
      default: ;
    endcase
  endfunction

  function bit commit_err(int unsigned s, logic [127:0] cw);
    if (s >= SPEC_NSLOTS) return 1'b1;
    if (cw[1] && (s % 2 == 1)) return 1'b1;
    return !action_ok(cw[39:8]);
  endfunction

  function void invalidate(int unsigned p);
    slots[p].valid = 1'b0;
    slots[p].upper = 1'b0;
    slots[p].ipv6_known = 1'b0;
    slots[p].act_known = 1'b0;
  endfunction

  // A commit that the chapter accepts (commit_err = 0).
  function void commit(int unsigned s, logic [127:0] cw);
    bit v;
    v = cw[0];
    if (!cw[1]) begin
      if ((s % 2 == 0 && slots[s+1].upper) || (s % 2 == 1 && slots[s].upper)) invalidate(s ^ 1);
      slots[s].value = stg_av;
      slots[s].mask = stg_am;
      slots[s].valid = v;
      slots[s].upper = 1'b0;
      slots[s].ipv6 = 1'b0;
      slots[s].act = cw[39:8];
      slots[s].ipv6_known = 1'b1;
      slots[s].act_known = 1'b1;
    end else begin
      slots[s].value = stg_av;
      slots[s].mask = stg_am;
      slots[s].valid = v;
      slots[s].upper = 1'b0;
      slots[s].ipv6 = v;
      slots[s].act = cw[39:8];
      slots[s].ipv6_known = v;  // a deleted pair: the chapter does not say
      slots[s].act_known = 1'b1;
      slots[s+1].value = stg_bv;
      slots[s+1].mask = stg_bm;
      slots[s+1].valid = v;
      slots[s+1].upper = v;
      slots[s+1].ipv6 = 1'b0;
      slots[s+1].act = '0;  // an upper half reads its action as 0
      slots[s+1].ipv6_known = 1'b1;
      slots[s+1].act_known = v;
    end
    n_commits++;
  endfunction

  // Control word of a slot as read (word 8) and the mask of the bits the chapter defines.
  function logic [127:0] ctl_word(int unsigned s);
    logic [127:0] c;
    c = '0;
    c[0] = slots[s].valid;
    c[1] = slots[s].ipv6;
    c[2] = slots[s].upper;
    c[39:8] = slots[s].act;
    return c;
  endfunction

  function logic [127:0] ctl_known(int unsigned s);
    logic [127:0] m;
    m = '1;
    m[1] = slots[s].ipv6_known;
    if (!slots[s].act_known) m[39:8] = '0;
    return m;
  endfunction
endclass : ita_acl_model
