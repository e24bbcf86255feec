// ita_mdl_tables: the switch's configuration and tables as the test programmed them, in the
// reference model's own terms. The register layer writes the same contents into the switch
// through the table-access window; the model reads them from here.
//
// MAC entries written while traffic runs: log_mac() records each write with the core cycle in
// which the exact-match engine executes it (the exact-match chapter, "Ordering and
// read-after-write forwarding": a table-access write executes the cycle after its request).
// While view_en is set, lookup_mac() answers for the table as it stood after every logged
// write executed at or before view_cycle (the writes a lookup sees, by that chapter's rule),
// and for keys never logged as the table stands.
class ita_mdl_tables;
  // Which priority field of a frame sets its traffic class (per ingress port)
  typedef enum int unsigned {
    TC_PORT = 0,  // the port's default priority
    TC_PCP  = 1,  // PCP of the outer tag, the port default when untagged
    TC_DSCP = 2   // DSCP of the IP header, as TC_PCP without an IP header
  } tc_src_e;

  typedef struct {
    bit          valid;
    bit [8:0]    member;       // ingress ports (CPU port included) allowed in the VLAN
    bit [8:0]    untagged;     // egress ports that send the VLAN untagged
    int unsigned flood_group;
    bit          learn_en;
    bit          route_en;
  } vlan_t;

  typedef struct {
    int unsigned default_vid;
    bit [2:0]    default_pri;
    tc_src_e     tc_src;
    bit          mirror;
  } port_t;

  ita_mdl_cfg                cfg;
  // MAC table: key {vid, mac} -> entry (valid, static, destination)
  ita_pkg::em_entry_t        mac[bit                     [59:0]];
  vlan_t                     vlan[int unsigned];
  port_t                     port[int unsigned];
  bit                 [ 2:0] pcp_map               [ 8];
  bit                 [ 2:0] dscp_map              [64];
  bit                 [47:0] router_mac;
  bit                        rx_en[int unsigned];
  bit                        tx_en[int unsigned];
  int unsigned               max_len[int unsigned];
  // MAC writes under traffic, per key in execution order, and each key's entry before them
  typedef struct {
    longint unsigned    cycle;
    ita_pkg::em_entry_t e;
  } mac_write_t;
  mac_write_t         mac_log[bit  [59:0]] [$];
  ita_pkg::em_entry_t mac_base[bit [59:0]];
  bit                 view_en;
  longint unsigned    view_cycle;

  function new(ita_mdl_cfg c);
    cfg = c;
    reset();
  endfunction

  // Contents after the hardware init sweep (every table cleared) and the register reset
  // (ports enabled, largest frame of the configuration, router MAC 0).
  function void reset();
    mac.delete();
    mac_log.delete();
    mac_base.delete();
    view_en    = 1'b0;
    view_cycle = 0;
    vlan.delete();
    port.delete();
    foreach (pcp_map[i]) pcp_map[i] = 3'd0;
    foreach (dscp_map[i]) dscp_map[i] = 3'd0;
    router_mac = 48'h0;
    for (int unsigned p = 0; p <= cfg.nports; p++) begin
      rx_en[p]   = 1'b1;
      tx_en[p]   = 1'b1;
      max_len[p] = cfg.max_frame;
      port[p]    = '{default_vid: 0, default_pri: 0, tc_src: TC_PORT, mirror: 0};
    end
  endfunction

  static function bit [59:0] mac_key(int unsigned vid, bit [47:0] m);
    return {12'(vid), m};
  endfunction

  function void set_mac(int unsigned vid, bit [47:0] m, ita_pkg::em_dest_kind_e kind,
                        int unsigned index, bit is_static = 1'b1);
    ita_pkg::em_entry_t e;
    e = '0;
    e.valid = 1'b1;
    e.is_static = is_static;
    e.key.vid = 12'(vid);
    e.key.mac = m;
    e.dest.kind = kind;
    e.dest.index = 10'(index);
    mac[mac_key(vid, m)] = e;
  endfunction

  // Records a write of entry e (its key names the entry) executed in core cycle c.
  function void log_mac(ita_pkg::em_entry_t e, longint unsigned c);
    bit [59:0] k;
    k = {e.key.vid, e.key.mac};
    if (!mac_log.exists(k)) mac_base[k] = mac.exists(k) ? mac[k] : '0;
    mac_log[k].push_back('{cycle: c, e: e});
    mac[k] = e;
  endfunction

  function bit lookup_mac(int unsigned vid, bit [47:0] m, output ita_pkg::em_entry_t e);
    bit [59:0] k;
    k = mac_key(vid, m);
    if (view_en && mac_log.exists(k)) begin
      e = mac_base[k];
      foreach (mac_log[k][i]) if (mac_log[k][i].cycle <= view_cycle) e = mac_log[k][i].e;
      if (e.valid) return 1'b1;
      e = '0;
      return 1'b0;
    end
    if (mac.exists(k) && mac[k].valid) begin
      e = mac[k];
      return 1'b1;
    end
    e = '0;
    return 1'b0;
  endfunction

  function void set_vlan(int unsigned vid, vlan_t v);
    vlan[vid] = v;
  endfunction

  function bit get_vlan(int unsigned vid, output vlan_t v);
    if (vid >= cfg.vlans || !vlan.exists(vid) || !vlan[vid].valid) begin
      v = '{valid: 0, member: 0, untagged: 0, flood_group: 0, learn_en: 0, route_en: 0};
      return 1'b0;
    end
    v = vlan[vid];
    return 1'b1;
  endfunction
endclass : ita_mdl_tables
