// ita_mdl_replicator: the reference copies of a frame that goes to the multicast replicator
// (the multicast replicator chapter, "Candidates and copy order"): for ACT_GROUP the
// replication-list entries rep_base to rep_base + rep_len - 1 (the address wraps at the list
// size), in address order, each a copy to the entry's port and the descriptor's queue, with
// the entry's egress tagging, VID, routed flag and next hop; an entry is excluded when the
// group excludes the ingress port and the entry's port is the ingress port, or when its port
// is above the CPU port. Then the mirror copy and the copy to the CPU port. The copies of
// ACT_FORWARD with a mirror or a copy request: the unicast copy first.
class ita_mdl_replicator;
  ita_mdl_cfg    cfg;
  ita_mdl_tables tbl;

  function new(ita_mdl_cfg c, ita_mdl_tables t);
    cfg = c;
    tbl = t;
  endfunction

  function void group_copies(ita_mdl_expect x);
    for (int unsigned i = 0; i < x.desc.rep_len; i++) begin
      int unsigned a;
      ita_mdl_tables::rep_t e;
      ita_mdl_copy c;
      a = (int'(x.desc.rep_base) + i) % cfg.cfg.REP_ENTRIES;
      e = tbl.get_rep(a);
      if (x.desc.excl_src && e.port == x.desc.src_port) continue;
      if (e.port > cfg.nports) continue;
      c = x.add_copy(ita_mdl_copy::CK_GROUP, e.port, x.desc.dst_queue,
                     cfg.qid(e.port, x.desc.dst_queue));
      c.rep_idx = a;
      c.mc = 1'b1;
      c.rw = x.desc.rw;
      c.rw.vlan_op = ita_pkg::egress_vlan_op(x.desc.present[ita_pkg::HDR_VLAN0],
                                             (x.desc.prio_tag ? 12'd0 : x.desc.vid), e.untagged);
      c.rw.vlan_vid = 12'(e.vid);
      c.rw.routed = e.routed;
      c.rw.nhop = ita_pkg::nhop_t'(e.nhop);
      c.rw.trap_hdr = (e.port == cfg.cpu_port);
      c.trap_reason = ita_pkg::TRAP_NONE;
    end
  endfunction
endclass : ita_mdl_replicator
