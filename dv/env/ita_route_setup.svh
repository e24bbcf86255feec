// ita_route_setup: the routing configuration of the top-level tests, on top of the bridging
// setup (ita_bridge_setup), written into the model's tables and, through the register layer
// and the route programmer (ita_lpm_programmer), into the switch.
//
// Routing is enabled on VID_UNTAGGED besides VID_ROUTED (untagged and tagged routed frames).
// Next hops 1 to 12 (0 stays as the init sweep leaves it: action drop): NH_TRAP has the trap
// action, NH_DROP the drop action, NH_CPU forwards to the CPU port, the others forward to
// random MAC ports (the ingress port included: routing between VLANs of one port) with random
// queue select, egress VID and tagging, MAC addresses (router MAC as source on some) and
// mirror (NH_MIRROR) and copy-to-CPU (NH_COPY) flags; the rewrite halves carry the MPLS
// operations: NH_PUSH1 pushes one label, NH_PUSH2 two (TTL and TC set), NH_SWAP swaps, NH_POP
// pops, NH_SWAP_TC swaps with a set TC; evid_en (the editor decides the outer tag) is set on
// some next hops with random values. Routes: the IPv4 set is nested prefixes under 10/8 (/8 to
// /32) and 96/3, no default route (addresses 128 to 223 have no route); the
// IPv6 set is a default route and nested prefixes under 2001:db8::/32 (/32 to /64); the MPLS
// set is labels 0x100 to 0x104. The traps and drops of the resolver's configuration entry
// are set by the test (no_route_trap, ttl_trap, ipx_trap).
class ita_route_setup;
  localparam int unsigned NH_TRAP = 10;
  localparam int unsigned NH_DROP = 11;
  localparam int unsigned NH_CPU = 12;
  localparam int unsigned NH_MIRROR = 3;
  localparam int unsigned NH_COPY = 4;
  localparam int unsigned NH_PUSH1 = 5;
  localparam int unsigned NH_PUSH2 = 6;
  localparam int unsigned NH_SWAP = 7;
  localparam int unsigned NH_POP = 8;
  localparam int unsigned NH_SWAP_TC = 9;
  localparam int unsigned NUM_NH = 13;

  bit no_route_trap;
  bit ttl_trap;
  bit ipx_trap;
  bit mirror_cfg_set;  // the test has set the mirror port and queue in the model's tables
  int unsigned errors;

  function new();
    no_route_trap  = 1'b0;
    ttl_trap       = 1'b0;
    ipx_trap       = 1'b0;
    mirror_cfg_set = 1'b0;
    errors         = 0;
  endfunction

  static function bit [63:0] v4(bit [7:0] a, bit [7:0] b, bit [7:0] c, bit [7:0] d);
    return {a, b, c, d, 32'd0};
  endfunction

  // Writes the resolver configuration entry from the model's (mirror, traps).
  task set_config(ita_env env);
    env.mdl.tbl.trap_no_route = no_route_trap;
    env.mdl.tbl.trap_ttl = ttl_trap;
    env.mdl.tbl.trap_ipx = ipx_trap;
    env.regs.set_rsv_config(env.mdl.tbl);
  endtask

  local function ita_mdl_tables::nhop_t rand_nhop(ita_env env, int unsigned i);
    ita_mdl_tables::nhop_t n;
    int unsigned vids[3] = '{
        ita_bridge_setup::VID_UNTAGGED,
        ita_bridge_setup::VID_TAGGED,
        ita_bridge_setup::VID_ROUTED
    };
    n = env.mdl.tbl.get_nhop(0);
    n.port = $urandom_range(env.cfg.nports - 1);
    n.queue = $urandom_range(env.cfg.nqueues - 1);
    n.qsel = $urandom_range(1);
    n.action = ita_mdl_tables::NH_FORWARD;
    n.vid = vids[$urandom_range(2)];
    n.untagged = $urandom_range(1);
    n.dmac = {8'h02, 8'h4e, 8'(i), 24'($urandom)};
    n.smac = {8'h02, 8'h53, 8'(i), 24'($urandom)};
    n.smac_router = $urandom_range(1);
    if ($urandom_range(3) == 0) begin
      n.evid_en = 1'b1;
      n.evid = vids[$urandom_range(2)];
      n.evid_untag = $urandom_range(1);
    end
    case (i)
      NH_TRAP: n.action = ita_mdl_tables::NH_TRAP;
      NH_DROP: n.action = ita_mdl_tables::NH_DROP;
      NH_CPU: n.port = env.cfg.cpu_port;
      NH_MIRROR: n.mirror = 1'b1;
      NH_COPY: n.copy_cpu = 1'b1;
      NH_PUSH1: begin
        n.mpls_op = ita_pkg::MOP_PUSH;
        n.label0  = 20'h5_0000 | 20'($urandom_range(16'hffff));
      end
      NH_PUSH2: begin
        n.mpls_op = ita_pkg::MOP_PUSH;
        n.push2 = 1'b1;
        n.label0 = 20'h6_0000 | 20'($urandom_range(16'hffff));
        n.label1 = 20'h7_0000 | 20'($urandom_range(16'hffff));
        n.ttl_set = 1'b1;
        n.ttl = 8'($urandom_range(2, 255));
        n.tc_set = 1'b1;
        n.tc = 3'($urandom);
      end
      NH_SWAP: begin
        n.mpls_op = ita_pkg::MOP_SWAP;
        n.label0  = 20'h8_0000 | 20'($urandom_range(16'hffff));
      end
      NH_POP: n.mpls_op = ita_pkg::MOP_POP;
      NH_SWAP_TC: begin
        n.mpls_op = ita_pkg::MOP_SWAP;
        n.label0 = 20'h9_0000 | 20'($urandom_range(16'hffff));
        n.tc_set = 1'b1;
        n.tc = 3'($urandom);
      end
      default: ;
    endcase
    return n;
  endfunction

  // Writes one next hop, both halves, into the model and the switch.
  task set_nhop(ita_env env, int unsigned i, ita_mdl_tables::nhop_t n);
    env.mdl.tbl.nhop[i] = n;
    env.regs.set_rsv_nhop(i, n);
    env.regs.set_ped_nhop(i, n);
  endtask

  task apply(ita_env env);
    ita_mdl_tables t;
    ita_mdl_tables::vlan_t v;
    bit ok;
    t = env.mdl.tbl;
    // Routing on the untagged VLAN too
    void'(t.get_vlan(ita_bridge_setup::VID_UNTAGGED, v));
    v.route_en = 1'b1;
    t.set_vlan(ita_bridge_setup::VID_UNTAGGED, v);
    env.regs.set_rsv_vlan(ita_bridge_setup::VID_UNTAGGED, v);
    set_config(env);
    for (int unsigned i = 1; i < NUM_NH; i++) set_nhop(env, i, rand_nhop(env, i));
    // IPv4: one /8 block with longer prefixes (the route mix's clustering, which the
    // Lab-min node pools are sized for), and a /3 in the level-0 node
    t.add_route(ita_pkg::LPM_IPV4, v4(96, 0, 0, 0), 3, 2);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 0, 0, 0), 8, 1);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 1, 0, 0), 16, 2);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 1, 2, 0), 24, NH_MIRROR);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 1, 2, 128), 25, NH_COPY);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 1, 2, 200), 32, NH_PUSH1);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 1, 3, 0), 24, NH_PUSH2);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 1, 4, 0), 22, NH_CPU);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 16, 0, 0), 12, 2);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 168, 0, 0), 16, NH_TRAP);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 168, 1, 0), 24, NH_DROP);
    t.add_route(ita_pkg::LPM_IPV4, v4(10, 168, 1, 64), 26, 1);
    // IPv6 (upper 64 bits)
    t.add_route(ita_pkg::LPM_IPV6, 64'h0, 0, 2);
    t.add_route(ita_pkg::LPM_IPV6, 64'h2001_0db8_0000_0000, 32, 1);
    t.add_route(ita_pkg::LPM_IPV6, 64'h2001_0db8_0001_0000, 48, NH_MIRROR);
    t.add_route(ita_pkg::LPM_IPV6, 64'h2001_0db8_0001_0002, 64, NH_PUSH1);
    t.add_route(ita_pkg::LPM_IPV6, 64'h2001_0db8_0002_0000, 47, NH_DROP);
    // MPLS labels (a label in bits 63:44, a /20)
    t.add_route(ita_pkg::LPM_MPLS, {20'h00100, 44'd0}, 20, NH_SWAP);
    t.add_route(ita_pkg::LPM_MPLS, {20'h00101, 44'd0}, 20, NH_POP);
    t.add_route(ita_pkg::LPM_MPLS, {20'h00102, 44'd0}, 20, NH_SWAP_TC);
    t.add_route(ita_pkg::LPM_MPLS, {20'h00103, 44'd0}, 20, NH_PUSH1);
    t.add_route(ita_pkg::LPM_MPLS, {20'h00104, 44'd0}, 20, NH_TRAP);
    for (int unsigned f = 0; f < 3; f++) begin
      env.lpm.commit_family(f, ok);
      if (!ok) begin
        errors++;
        $error("route_setup: family %0d does not fit the node pools", f);
      end
    end
  endtask

  // A destination address of the IPv4 set: inside a random route (a random host of it, so a
  // longer prefix may decide), or, with no_route, outside every route.
  function bit [31:0] v4_dst(ita_env env, bit no_route);
    ita_mdl_tables::route_t r[$];
    int unsigned i;
    if (no_route) return {8'd128 + 8'($urandom_range(95)), 24'($urandom)};
    env.mdl.tbl.live_routes(ita_pkg::LPM_IPV4, r);
    i = $urandom_range(r.size() - 1);
    return r[i].prefix[63:32] | (32'($urandom) & ~(~32'd0 << (32 - r[i].len)));
  endfunction

  function bit [63:0] v6_dst(ita_env env);
    ita_mdl_tables::route_t r[$];
    int unsigned i;
    env.mdl.tbl.live_routes(ita_pkg::LPM_IPV6, r);
    i = $urandom_range(r.size() - 1);
    if (r[i].len == 0) return {$urandom, $urandom};
    return r[i].prefix | ({$urandom, $urandom} & ~(~64'd0 << (64 - r[i].len)));
  endfunction

  // A label of the MPLS set, or (no_route) one outside it.
  function bit [19:0] label(bit no_route);
    if (no_route) return 20'h00200 + 20'($urandom_range(255));
    return 20'h00100 + 20'($urandom_range(4));
  endfunction
endclass : ita_route_setup
