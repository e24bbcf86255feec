// ita_test_routed: routed IPv4, IPv6 and MPLS traffic mixed with bridged traffic against the
// model (the action resolver chapter's rows 8 to 14, the prefix-match engine, the next hops'
// forwarding and rewrite halves, the editor's routed edits).
//
// Setup: the bridging setup with its flood groups (ita_bridge_setup, floods) and a random
// mirror destination, and the routing setup (ita_route_setup): next hops of every action,
// with mirror and copy flags, MPLS push, swap and pop, and nested IPv4, IPv6 and label routes
// built into trie nodes by the route programmer. Traffic: routed_pct (60) per cent routed
// frames (ita_seq_routed: routes hit at every depth, no-route addresses and labels, TTL and
// hop limit 0, 1, 2, 64, 255, IPv4 options and fragments), the rest the bridged mix of
// ita_seq_unicast; random ingress gaps, egress tready, pause. Phase A with the resolver's
// no-route, TTL and IP-exception trap bits clear (those frames are dropped), phase B with them
// set (trapped), each drained; the configuration entry is written between the phases only.
// Checks: every copy by the scoreboard, byte for byte (MAC rewrite, tag push, pop and
// rewrite, label push, swap and pop, TTL and hop-limit decrement, IPv4 header checksum); every
// counter against the model; no cell leaked at quiescence; reached: rows 8 to 13, 18 and 22,
// DROP_NO_ROUTE, DROP_NEXT_HOP, DROP_IP_EXCEPTION, DROP_TTL_EXPIRED, TRAP_NO_ROUTE,
// TRAP_ROUTE, TRAP_IP_EXCEPTION, TRAP_TTL_EXPIRED, TRAP_COPY, mirror and group copies.
// Plusargs: +frames=N (default 1200, half a phase each), +routed_pct=P.
class ita_test_routed extends ita_test_base;
  int unsigned frames;
  int unsigned routed_pct;
  ita_bridge_setup bs;
  ita_route_setup rs;
  ita_seq_unicast su;
  ita_seq_routed sr;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("routed", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 1200;
    if (!$value$plusargs("routed_pct=%d", routed_pct)) routed_pct = 60;
  endfunction

  local task phase(string what, int unsigned n);
    bit ok;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned src;
      src = $urandom_range(env.cfg.nports - 1);
      if ($urandom_range(99) < routed_pct) void'(env.send(sr.gen_frame(src)));
      else void'(env.send(su.gen_frame(src)));
    end
    $display("%s: phase %s: %0d frames queued", name, what, n);
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail($sformatf("phase %s: traffic did not drain", what));
  endtask

  virtual task body();
    reset_all(40, 20);
    init();
    bs = new();
    bs.floods = 1'b1;
    bs.grp_ports = 9'h003;
    bs.mir_port = $urandom_range(env.cfg.nports - 1);
    bs.mir_queue = $urandom_range(env.cfg.nqueues - 1);
    bs.apply(env);
    rs = new();
    rs.apply(env);
    su = new(env, bs);
    su.oversize_pct = 0;
    sr = new(env, rs);
    sr.len_max = edge_cfg ? 1500 : 600;
    random_agents(70);
    env.mdl.lossy = 1'b1;
    $display("%s: %0d trie node writes, %0d root writes", name, env.lpm.node_writes,
             env.lpm.root_writes);
    phase("A (route exceptions dropped)", frames / 2);
    rs.no_route_trap = 1'b1;
    rs.ttl_trap = 1'b1;
    rs.ipx_trap = 1'b1;
    rs.set_config(env);
    phase("B (route exceptions trapped)", frames - frames / 2);
    check_no_leak();
    env.sb.finish();
    check_counters(1'b0);
    tally();
    need_row(ita_mdl_resolver::ROW_NO_ROUTE);
    need_row(ita_mdl_resolver::ROW_NH_TRAP);
    need_row(ita_mdl_resolver::ROW_NH_DROP);
    need_row(ita_mdl_resolver::ROW_IP_EXCEPTION);
    need_row(ita_mdl_resolver::ROW_TTL);
    need_row(ita_mdl_resolver::ROW_ROUTED);
    need_row(ita_mdl_resolver::ROW_FORWARD);
    need_row(ita_mdl_resolver::ROW_FLOOD);
    need_drop(ita_pkg::DROP_NO_ROUTE);
    need_drop(ita_pkg::DROP_NEXT_HOP);
    need_drop(ita_pkg::DROP_IP_EXCEPTION);
    need_drop(ita_pkg::DROP_TTL_EXPIRED);
    need_trap(ita_pkg::TRAP_NO_ROUTE);
    need_trap(ita_pkg::TRAP_ROUTE);
    need_trap(ita_pkg::TRAP_IP_EXCEPTION);
    need_trap(ita_pkg::TRAP_TTL_EXPIRED);
    need_trap(ita_pkg::TRAP_COPY);
    need_kind(ita_mdl_copy::CK_MIRROR);
    need_kind(ita_mdl_copy::CK_GROUP);
  endtask
endclass : ita_test_routed
