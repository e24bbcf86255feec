// ita_bridge_setup: the bridging configuration of the top-level tests, written into the
// reference model's tables and, through the register layer, into the switch.
//
// Hosts: hosts_per_port stations per MAC port, MAC 02:00:00:00:<port>:<host>, installed as
// static entries to their port in every VLAN below. VLANs: VID_UNTAGGED (default VLAN of
// every port, sent untagged everywhere, so bridged frames are not edited), VID_TAGGED and
// VID_FILTERED (sent tagged everywhere; VID_FILTERED excludes port 0 from its members),
// VID_ROUTED (tagged, routing enabled: frames to ROUTER_MAC in it are routed, or trapped when
// they carry no MPLS label and no IP header). VID_UNKNOWN is never written (not
// valid); vid_beyond() is a VID at or above the VLAN table (Lab-min only). Special
// destinations, in every VLAN: MAC_DISCARD (discard entry), MAC_TRAP (trap entry),
// MAC_SRC_DISCARD (discard entry, used as a source), MAC_GROUP (group entry), MAC_CPU (port
// entry to the CPU port). The router MAC register holds ROUTER_MAC. Learning is off in every
// VLAN. mirror_port (if below the port count) has the ingress mirror flag set, so each frame
// it forwards also leaves as a mirror copy (the resolver configuration's mirror port and
// queue, mir_port and mir_queue here). With floods set, every VLAN's flood group (group i of
// VLAN i) lists every member port in port order, the ingress port excluded, each copy tagged
// as the VLAN's untagged set says; the group of MAC_GROUP (GROUP_INDEX) lists the ports of
// grp_ports (bit = port) untagged, without exclusion. Without floods every group is empty
// (the init sweep), so floods and the group entry are dropped with DROP_EMPTY_GROUP. The
// replication list holds the flood groups' entries from 0 up, then GROUP_INDEX's.
// Traffic-class sources,
// default priorities and the PCP and DSCP maps are random when randomize_tc is set, else all
// zero; with write_maps clear (and randomize_tc clear) the maps are not written but left as
// the init sweep leaves every table (zero), which the model's maps equal.
class ita_bridge_setup;
  localparam int unsigned VID_UNTAGGED = 10;
  localparam int unsigned VID_TAGGED = 20;
  localparam int unsigned VID_FILTERED = 30;
  localparam int unsigned VID_UNKNOWN = 40;
  localparam int unsigned VID_ROUTED = 50;
  localparam bit [47:0] MAC_DISCARD = 48'h02_dd_00_00_00_01;
  localparam bit [47:0] MAC_TRAP = 48'h02_ee_00_00_00_01;
  localparam bit [47:0] MAC_SRC_DISCARD = 48'h02_5d_00_00_00_01;
  localparam bit [47:0] MAC_UNKNOWN = 48'h02_99_00_00_00_00;
  localparam bit [47:0] MAC_GROUP = 48'h02_66_00_00_00_01;
  localparam bit [47:0] MAC_CPU = 48'h02_cc_00_00_00_01;
  localparam bit [47:0] ROUTER_MAC = 48'h02_88_77_66_55_44;
  localparam int unsigned GROUP_INDEX = 5;
  localparam int unsigned NUM_VLANS = 4;

  int unsigned       hosts_per_port;
  bit                randomize_tc;
  bit                write_maps;
  int unsigned       mirror_port;  // MAC port with the ingress mirror flag, none when >= ports
  int unsigned       mir_port;  // mirror destination (resolver configuration)
  int unsigned       mir_queue;
  bit                floods;  // program the flood groups and the group of MAC_GROUP
  bit          [8:0] grp_ports;  // members of the group of MAC_GROUP
  bit                learn;  // learning enabled in every VLAN and on every MAC port
  int unsigned       egr_mirror_port;  // MAC port with the egress mirror flag, none when >= ports
  // Egress tagging: ports (bit = port) that send VID_UNTAGGED tagged, and that send the tagged
  // VLANs untagged (0: the VLAN's own tagging everywhere)
  bit          [8:0] untagged_vlan_tagged;
  bit          [8:0] tagged_vlans_untagged;
  int unsigned       installed;
  int unsigned       not_installed;

  function new();
    hosts_per_port        = 2;
    randomize_tc          = 1'b1;
    write_maps            = 1'b1;
    mirror_port           = ita_cfg_pkg::MAX_PORTS;
    mir_port              = 0;
    mir_queue             = 0;
    floods                = 1'b0;
    grp_ports             = '0;
    learn                 = 1'b0;
    egr_mirror_port       = ita_cfg_pkg::MAX_PORTS;
    untagged_vlan_tagged  = '0;
    tagged_vlans_untagged = '0;
    installed             = 0;
    not_installed         = 0;
  endfunction

  static function bit [47:0] host_mac(int unsigned port, int unsigned host);
    return {8'h02, 24'h0, 8'(port), 8'(host)};
  endfunction

  static function int unsigned vid_list(int unsigned i);
    case (i)
      0: return VID_UNTAGGED;
      1: return VID_TAGGED;
      2: return VID_FILTERED;
      default: return VID_ROUTED;
    endcase
  endfunction

  // A VID at or above the VLAN table of the configuration (unknown VLAN by its index), or 0
  // when the table covers every VID (Edge-switch).
  static function int unsigned vid_beyond(ita_mdl_cfg c);
    return (c.vlans < 4095) ? c.vlans + 3 : 0;
  endfunction

  // Installs a static entry in the switch and the model (flags: the entry's mirror and
  // copy-to-CPU bits).
  task entry(ita_env env, int unsigned vid, bit [47:0] m, ita_pkg::em_dest_kind_e kind,
             int unsigned index, bit mirror = 1'b0, bit copy_cpu = 1'b0);
    ita_pkg::em_entry_t e;
    bit ok;
    e = '0;
    e.valid = 1'b1;
    e.is_static = 1'b1;
    e.mirror = mirror;
    e.copy_cpu = copy_cpu;
    e.key.vid = 12'(vid);
    e.key.mac = m;
    e.dest.kind = kind;
    e.dest.index = 10'(index);
    env.regs.install_mac(e, ok);
    if (ok) begin
      env.mdl.tbl.mac[ita_mdl_tables::mac_key(vid, m)] = e;
      installed++;
    end else begin
      not_installed++;
    end
  endtask

  // Flood groups of the four VLANs and the group of MAC_GROUP (see the header).
  task groups(ita_env env);
    ita_mdl_tables t;
    int unsigned   a;
    t = env.mdl.tbl;
    a = 0;
    for (int unsigned i = 0; i < NUM_VLANS; i++) begin
      ita_mdl_tables::vlan_t  v;
      ita_mdl_tables::group_t g;
      void'(t.get_vlan(vid_list(i), v));
      g.base = a;
      g.len = 0;
      g.excl_src = 1'b1;
      for (int unsigned p = 0; p <= env.cfg.nports; p++) begin
        ita_mdl_tables::rep_t e;
        if (!v.member[p]) continue;
        e = '{port: p, untagged: v.untagged[p], vid: vid_list(i), routed: 0, nhop: 0};
        t.rep[a] = e;
        env.regs.set_rep(a, e);
        a++;
        g.len++;
      end
      t.group[v.flood_group] = g;
      env.regs.set_group(v.flood_group, g);
    end
    begin
      ita_mdl_tables::group_t g;
      g.base = a;
      g.len = 0;
      g.excl_src = 1'b0;
      for (int unsigned p = 0; p <= env.cfg.nports; p++) begin
        ita_mdl_tables::rep_t e;
        if (!grp_ports[p]) continue;
        e = '{port: p, untagged: 1'b1, vid: VID_UNTAGGED, routed: 0, nhop: 0};
        t.rep[a] = e;
        env.regs.set_rep(a, e);
        a++;
        g.len++;
      end
      t.group[GROUP_INDEX] = g;
      env.regs.set_group(GROUP_INDEX, g);
    end
  endtask

  task apply(ita_env env);
    ita_mdl_tables t;
    bit [8:0] all;
    t   = env.mdl.tbl;
    all = 9'((1 << (env.cfg.nports + 1)) - 1);
    // Ports (CPU port included)
    for (int unsigned p = 0; p <= env.cfg.nports; p++) begin
      ita_mdl_tables::port_t pc;
      pc.default_vid = VID_UNTAGGED;
      pc.default_pri = randomize_tc ? 3'($urandom) : 3'd0;
      pc.tc_src = randomize_tc ? ita_mdl_tables::tc_src_e'($urandom_range(2)) :
          ita_mdl_tables::TC_PORT;
      pc.mirror = (p == mirror_port);
      pc.egr_mirror = (p == egr_mirror_port);
      pc.learn_en = learn && (p < env.cfg.nports);
      t.port[p] = pc;
      env.regs.set_rsv_port(p, pc);
    end
    for (int unsigned i = 0; i < 8; i++) begin
      t.pcp_map[i] = randomize_tc ? 3'($urandom) : 3'd0;
      if (write_maps || randomize_tc) env.regs.set_pcp_map(i, t.pcp_map[i]);
    end
    for (int unsigned i = 0; i < 64; i++) begin
      t.dscp_map[i] = randomize_tc ? 3'($urandom) : 3'd0;
      if (write_maps || randomize_tc) env.regs.set_dscp_map(i, t.dscp_map[i]);
    end
    // Router MAC
    t.router_mac = ROUTER_MAC;
    env.regs.set_router_mac(ROUTER_MAC);
    // VLANs
    for (int unsigned i = 0; i < NUM_VLANS; i++) begin
      ita_mdl_tables::vlan_t v;
      int unsigned vid;
      vid = vid_list(i);
      v.valid = 1'b1;
      v.member = (vid == VID_FILTERED) ? (all & ~9'd1) : all;
      v.untagged = (vid == VID_UNTAGGED) ? (all & ~untagged_vlan_tagged) :
          (tagged_vlans_untagged & all);
      v.flood_group = i;
      v.learn_en = learn;
      v.route_en = (vid == VID_ROUTED);
      t.set_vlan(vid, v);
      env.regs.set_rsv_vlan(vid, v);
    end
    // Mirror destination
    t.mir_port  = mir_port;
    t.mir_queue = mir_queue;
    if (mir_port != 0 || mir_queue != 0) env.regs.set_rsv_config(t);
    if (floods) groups(env);
    // MAC entries
    for (int unsigned i = 0; i < NUM_VLANS; i++) begin
      int unsigned vid;
      vid = vid_list(i);
      for (int unsigned p = 0; p < env.cfg.nports; p++)
      for (int unsigned h = 0; h < hosts_per_port; h++)
      entry(env, vid, host_mac(p, h), ita_pkg::EMD_PORT, p);
      entry(env, vid, MAC_DISCARD, ita_pkg::EMD_DISCARD, 0);
      entry(env, vid, MAC_TRAP, ita_pkg::EMD_TRAP, 0);
      entry(env, vid, MAC_SRC_DISCARD, ita_pkg::EMD_DISCARD, 0);
      entry(env, vid, MAC_GROUP, ita_pkg::EMD_GROUP, GROUP_INDEX);
      entry(env, vid, MAC_CPU, ita_pkg::EMD_PORT, env.cfg.cpu_port);
    end
  endtask
endclass : ita_bridge_setup
