Action resolver (RSV), bridging part
====================================

The action resolver turns each parse result into one packet descriptor (``pkt_desc_t``) at a
fixed latency, in order, without stalls. This release has the bridging part: ingress VLAN,
VLAN table, router-MAC check, traffic class, the two exact-match lookups and the written
precedence. Routing (prefix engine, next hops) and replication (groups, mirror, copy) are
coded as decisions but end in placeholder drops. Top module ``ita_rsv`` (``rtl/rsv/``),
parameter ``CFG``.

Files: ``ita_rsv_pkg.sv`` (table layouts, packet record), ``ita_rsv.sv`` (pipeline, EM
interface, replication placeholder), ``ita_rsv_tables.sv`` (the four tables, their table
access and init sweep), ``ita_rsv_resolve.sv`` (precedence, combinational).

Receive enable is not applied here: the ingress aggregator drops frames of a port whose
receive enable (a control register) is off, with ``DROP_RX_DISABLED``.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - core clock, synchronous active-low reset
   * - ``i_res_vld``, ``i_res`` (``parse_result_t``)
     - in
     - parse result, at most one per cycle, not before ``o_init_done``
   * - ``i_router_mac`` (``mac_t``)
     - in
     - router MAC (control register, quasi-static)
   * - ``o_lkp_vld``, ``o_lkp_dkey``, ``o_lkp_skey``, ``o_lkp_learn``
     - out
     - lookups to the exact-match engine (see :doc:`em`), at resolver stage 2
   * - ``i_em_vld``, ``i_em_dst``, ``i_em_src`` (``em_result_t``)
     - in
     - their results, ``EM_LATENCY`` cycles later (asserted to line up)
   * - ``i_ta_req``, ``o_ta_rsp``
     - in/out
     - table-access bus; RSV owns ``TBL_RSV_*``
   * - ``o_ta_stall``
     - out
     - one-cycle request to leave one input slot idle for a waiting table read; the top ORs
       it with the exact-match engine's and routes it to the parser input
   * - ``o_desc_vld``, ``o_desc`` (``pkt_desc_t``)
     - out
     - one descriptor per parse result, 8 cycles after it
   * - ``o_irq_trap``
     - out
     - pulse with a descriptor that delivers a frame to the CPU port with a trap reason
       (interrupt event bit ``IRQ_RSV_TRAP``)
   * - ``o_init_done``
     - out
     - init sweep of the resolver's tables finished

The exact-match engine is a sibling of the resolver in the top: the top connects
``o_lkp_*`` to ``ita_em``'s lookup inputs and ``ita_em``'s results to ``i_em_*``.

Pipeline and latency
--------------------

Cycle 0 is the cycle of ``i_res_vld``.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - ingress port (``meta.inj_port`` for a pipeline inject frame, else ``meta.src_port``);
       inject header checks; reserved-multicast and router-MAC compares of the DA; read of the
       port table at the ingress port and of the DSCP map at the DSCP
   * - 1
     - ingress VID (outer tag VID, or the port default VLAN when untagged or priority-tagged
       with VID 0); frame priority (tag PCP, or the port default priority); read of the VLAN
       table at the VID and of the PCP map (at the frame priority under trust PCP or DSCP, at
       the port default priority under trust port)
   * - 2
     - VLAN checks (unknown, ingress filter, routing enable), flood group, untagged set,
       traffic class and queue; EM lookups presented: ``{VID, DA}`` and ``{VID, SA}``
   * - 3 to 5
     - the packet record waits for the EM results
   * - 6
     - EM results; precedence (``ita_rsv_resolve``); registered
   * - 7
     - replication placeholder drop; registered to the output
   * - 8
     - ``o_desc_vld``, ``o_desc``

Latency: 8 cycles from parse result to descriptor (the specification's budget for lookups and
resolver is 12). Throughput: one descriptor per cycle, no stall. The stages are checked at
elaboration against ``EM_LATENCY``.

Lookups are not issued for a malformed frame, a frame with a bad inject header or a directed
inject frame (those slots are idle for the exact-match engine); their descriptor sees a miss.
``o_lkp_learn`` (the source hit sets the entry's hit bit) is the VLAN's learning enable, and
only for a known VLAN whose member the ingress port is.

Traffic class and queue
-----------------------

.. list-table::
   :header-rows: 1

   * - trust mode (port table)
     - traffic class
   * - port (0, and reserved 3)
     - ``PCP_MAP[port default priority]``
   * - PCP (1)
     - ``PCP_MAP[tag PCP]``, or ``PCP_MAP[port default priority]`` when untagged
   * - DSCP (2)
     - ``DSCP_MAP[DSCP]`` when IPv4 or IPv6 is present, else as trust PCP

The queue is the traffic class clipped to ``CFG.NQUEUES - 1``. A trapped frame goes to queue 0
of the CPU port; a directed inject frame to its inject queue.

Precedence
----------

The first row that applies decides. Trapped frames are forwarded to the CPU port
(``dst_port = cpu_port(CFG)``), queue 0, with ``rw.trap_hdr = 1`` and the trap reason.

.. list-table::
   :header-rows: 1

   * - #
     - condition
     - outcome
   * - 1
     - parser malformed mark
     - drop ``DROP_MALFORMED``
   * - 2
     - inject header out of range: pipeline or directed inject port above the CPU port id,
       directed queue at or above ``CFG.NQUEUES``, or inject mode 3
     - drop ``DROP_INJECT_HEADER``
   * - 3
     - directed inject (``INJ_DIRECTED``): no lookups, no VLAN checks
     - forward to ``inj_port`` / ``inj_queue``; to the CPU port itself with trap reason
       ``TRAP_INJECT_DIRECTED`` and the trap header
   * - 4
     - VID at or above ``CFG.VLANS``, or VLAN entry not valid
     - drop ``DROP_UNKNOWN_VLAN``
   * - 5
     - ingress port not a member of the VLAN
     - drop ``DROP_VLAN_FILTER``
   * - 6
     - source lookup hits an entry of kind discard
     - drop ``DROP_SRC_DISCARD``
   * - 7
     - DA 01-80-C2-00-00-00 to -0F
     - trap ``TRAP_RESERVED_MC``
   * - 8
     - DA = router MAC, VLAN routing enabled, IPv4 or IPv6 present (a routed frame)
     - drop ``DROP_ROUTING`` (the prefix engine is not in this release)
   * - 9
     - DA = router MAC, VLAN routing enabled, no IP header
     - trap ``TRAP_ROUTER_MAC``
   * - 10
     - destination lookup hits an entry of kind discard
     - drop ``DROP_DISCARD_ENTRY``
   * - 11
     - destination lookup hits an entry of kind trap
     - trap ``TRAP_EM_ENTRY``
   * - 12
     - destination entry of kind port, equal to the ingress port
     - drop ``DROP_SAME_PORT``
   * - 13
     - destination entry of kind port (known unicast)
     - forward to that port, queue from the traffic class; trap header when the port is the
       CPU port (trap reason none); mirror flag from the port table
   * - 14
     - destination entry of kind group
     - ``ACT_GROUP`` with the entry's group; mirror flag
   * - 15
     - destination miss (unknown unicast, broadcast, unknown multicast)
     - ``ACT_GROUP`` with the VLAN's flood group; mirror flag
   * - final
     - action not drop and (``ACT_GROUP`` or mirror or copy-to-CPU)
     - drop ``DROP_REPLICATION`` (the multicast replicator is not in this release); group,
       mirror and copy fields stay as resolved

A frame to the router MAC on a VLAN without routing is bridged (rows 10 to 15). A source entry
of kind port, group or trap has no effect (those kinds act only as destinations). Mirroring is
ingress mirroring per port, applied to rows 13 to 15 only: a dropped or trapped frame is not
mirrored. No copy-to-CPU source exists in this release (``copy_cpu`` is always 0); the
precedence and the final step already handle it.

The final step is its own pipeline stage at the end of ``ita_rsv.sv``; with the replicator it
becomes a plain register stage.

``drop_reason`` is ``DROP_NONE`` unless the action is drop; a trap does not record a drop it
overrode (trap header bytes 6-7 are then 0).

Descriptor fields
-----------------

Every descriptor carries ``vid`` (ingress VID), ``tc``, ``present``, ``off``, ``src_port``
(the ingress port as above: for a pipeline inject frame the port it acts as), ``len``,
``trace``, ``trace_id``, ``ts``, ``rw.vlan_vid`` (ingress VID) and ``rw.vlan_pcp`` (frame
priority). ``rw.routed`` and ``rw.nhop`` are 0. ``rw.vlan_op`` for known unicast, from the VLAN
table's untagged set at the destination port:

.. list-table::
   :header-rows: 1

   * - frame
     - egress untagged
     - egress tagged
   * - untagged
     - ``VOP_NONE``
     - ``VOP_PUSH`` (ingress VID, frame priority)
   * - tagged, VID not 0
     - ``VOP_POP``
     - ``VOP_NONE``
   * - priority-tagged (VID 0)
     - ``VOP_POP``
     - ``VOP_REWRITE`` (to the ingress VID)

Other outcomes carry ``VOP_NONE``: the replicator decides egress tagging per copy, and frames
to the CPU keep their tags.

Tables
------

Layouts are the packed structs of ``ita_rsv_pkg``, LSB first in the 128-bit table-access data;
other bits read 0 and are ignored on a write.

.. list-table::
   :header-rows: 1

   * - table
     - entries (Edge / Lab)
     - fields (bits)
   * - ``TBL_RSV_VLAN``
     - ``CFG.VLANS`` (4,096 / 64), index VID
     - member ports 8:0 (bit = port id, CPU port included), untagged ports 17:9, flood group
       27:18, learning enable 28, routing enable 29, valid 30
   * - ``TBL_RSV_PORT``
     - ``all_ports(CFG)`` (9 / 5), index port id
     - default VLAN 11:0, default priority 14:12, trust mode 16:15 (0 port, 1 PCP, 2 DSCP,
       3 as port), ingress mirror 17
   * - ``TBL_RSV_PCP_MAP``
     - 8, index PCP
     - traffic class 2:0
   * - ``TBL_RSV_DSCP_MAP``
     - 64, index DSCP
     - traffic class 2:0

Each table is one ``ita_ram_1r1w`` (VLAN 31 x 4,096 on Edge; the others are small and map to
flops). Packets read the port table and the DSCP map at stage 0 and the VLAN table and the PCP
map at stage 1, one read each per packet.

Table access: a write executes the cycle after its request (packets never use the write
ports); VLAN member and untagged bits at or above ``all_ports(CFG)`` are written as 0. ``err``
= 1 for an index out of range, a VLAN write with a flood group at or above ``CFG.NGROUPS``,
and any access to ``TBL_RSV_NHOP`` or ``TBL_RSV_GROUP`` (resolver tables not in this release).
A read takes the table's read port in a cycle without a packet read of that table; after 16
cycles of waiting the resolver raises ``o_ta_stall`` (one cycle, again every 16 cycles) as the
exact-match engine does. Every response comes two cycles after the access is served. A packet
that reads an entry in the cycle it is written gets the old entry: configuration writes are not
ordered against traffic.

Init sweep: after reset every entry of the four tables is written to zero, one index per cycle
over ``max(CFG.VLANS, 64)`` cycles, then ``o_init_done`` rises. After init every VLAN is
invalid, so every bridged frame is dropped as unknown VLAN until software configures the
tables.

Assertions
----------

A descriptor exactly 8 cycles after each parse result and none without one; EM results exactly
in the cycles the packet record expects them; no parse result before init; ``ACT_DROP`` if and
only if a drop reason is set; a forward goes to a port up to the CPU port and a queue below
``CFG.NQUEUES``; a trapped frame goes to the CPU port with the trap header; an EM destination
port is in range. In ``ita_rsv_tables``: packet reads in range and not before init; a
table-access read only in a free read slot.

Checks run
----------

* Verilator ``--lint-only -Wall`` and slang on ``ita_rsv`` in both configurations (Lab-min
  through a wrapper instance): clean.
* Yosys ``read_slang --ignore-assertions``, ``proc``, latch select, ``check -assert`` on both
  configurations: no latch, no problem.
* Verible format check on every file.
* The designer's debug bench (not part of the repository): ``ita_rsv`` with ``ita_em``,
  tables written and read back through the table-access bus, 5,000 cycles of random parse
  results (tags, VIDs incl. unknown and out of range, inject modes, router MAC, reserved
  multicast, broadcast, EM entries of every kind, malformed frames) against a model of the
  precedence above, both configurations, two seeds: every descriptor matched. Every drop and
  trap code of the table occurred; rows 14 and 15 both end in the replication drop and were
  not counted apart; routed frames were few (1 to 5 per run). Table-access reads of all four
  tables during traffic, with stretches of one parse result per cycle and ``o_ta_stall``
  honoured by one idle input cycle: every read returned the written value (about 200 per run,
  about 80 stall requests).
* The resolver is covered by the top-level tests, written separately from this chapter.

Known limitations
-----------------

* Routing: routed frames are dropped with ``DROP_ROUTING``; TTL checks, the next-hop table
  (``TBL_RSV_NHOP``) and ``TRAP_TTL_EXPIRED`` / ``TRAP_ROUTE`` / ``DROP_NO_ROUTE`` come with the
  prefix engine.
* Replication: flood, group destinations and mirror copies are dropped with
  ``DROP_REPLICATION``; the group table (``TBL_RSV_GROUP``) comes with the replicator.
* No egress VLAN membership filter, no copy-to-CPU source.
* MAC addresses are compared with ``mac_t`` bit 47:40 as the first byte on the wire (the
  reserved-multicast prefix depends on it).
