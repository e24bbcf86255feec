Action resolver (RSV)
=====================

The action resolver turns each parse result into one packet descriptor (``pkt_desc_t``) at a
fixed latency, in order, without stalls: ingress VLAN, VLAN table, router-MAC check, traffic
class, the two exact-match lookups, the prefix lookup with the next-hop table (routing), the
multicast group table, mirror and copy-to-CPU decisions and the written precedence. The
resolver only decides: the multicast replicator turns a group, mirror or copy-to-CPU
descriptor into copies (see its chapter), the editor applies the rewrite instruction with the
next hop's rewrite half. Top module ``ita_rsv`` (``rtl/rsv/``), parameter ``CFG``.

Files: ``ita_rsv_pkg.sv`` (table layouts, packet record), ``ita_rsv.sv`` (pipeline, EM and LPM
interfaces, the trace taps registered by the common cell ``ita_tap_reg``),
``ita_rsv_tables.sv`` (the tables, their write registers, their table access on the common
front end ``ita_ta_front`` and init sweep),
``ita_rsv_resolve.sv`` (precedence, combinational).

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
   * - ``o_lkp_vld``, ``o_lkp_dkey``, ``o_lkp_skey``, ``o_lkp_learn``, ``o_lkp_port``
     - out
     - lookups to the exact-match engine (see :doc:`em`), at resolver stage 2;
       ``o_lkp_port`` (``port_t``) is the packet's ingress port, valid with ``o_lkp_vld``
   * - ``i_em_vld``, ``i_em_dst``, ``i_em_src`` (``em_result_t``)
     - in
     - their results, ``EM_LATENCY`` cycles later (asserted to line up)
   * - ``o_lpm_key`` (``lpm_key_t``)
     - out
     - prefix lookup to the prefix-match engine (see :doc:`lpm`), at resolver stage 0
   * - ``i_lpm_res`` (``lpm_result_t``)
     - in
     - its result, ``LPM_LATENCY`` cycles later, at stage 9 (asserted to line up)
   * - ``i_ta_req``, ``o_ta_rsp``
     - in/out
     - table-access bus; RSV owns ``TBL_RSV_*``
   * - ``o_ta_stall``
     - out
     - one-cycle request to leave one input slot idle for a waiting table read; the top ORs
       it with the exact-match and prefix engines' and routes it to the parser's result hold
   * - ``o_desc_vld``, ``o_desc`` (``pkt_desc_t``)
     - out
     - one descriptor per parse result, ``RSV_LAT`` = 11 cycles after it
   * - ``o_irq_trap``
     - out
     - pulse with a descriptor that delivers the frame itself to the CPU port with a trap
       reason (rows marked trap below; not a copy-to-CPU) (interrupt event ``IRQ_RSV_TRAP``)
   * - ``o_init_done``
     - out
     - init sweep of the resolver's tables finished

The exact-match and prefix engines are siblings of the resolver in the top: the top connects
``o_lkp_*`` to ``ita_em``'s lookup inputs (``o_lkp_port`` through the net ``lkp_port``),
``ita_em``'s results to ``i_em_*``, ``o_lpm_key`` to ``ita_lpm``'s key and its result to
``i_lpm_res``.

Pipeline and latency
--------------------

Cycle 0 is the cycle of ``i_res_vld``.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - ingress port (``meta.inj_port`` for a pipeline inject frame, else ``meta.src_port``);
       inject header checks; reserved-multicast and router-MAC compares of the DA; routing
       flags (family, TTL at or below 1, IP exception); prefix lookup presented
       (``o_lpm_key``, rules below); read of the port table at the ingress port and of the
       DSCP map at the DSCP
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
     - EM results taken into the packet record
   * - 7, 8
     - the packet record waits for the LPM result
   * - 9
     - LPM result; reads of the next-hop table at its ``nhop`` (when it hits) and of the
       group table at the frame's group (the destination entry's group, else the VLAN's
       flood group)
   * - 10
     - next-hop and group entries; precedence (``ita_rsv_resolve``); registered
   * - 11
     - ``o_desc_vld``, ``o_desc``

Latency: ``RSV_LAT`` = 11 cycles from parse result to descriptor, for every frame, bridged or
routed (the architecture's budget for lookups and resolver is 12: the prefix lookup starts at
stage 0, straight from the parse result). Throughput: one descriptor per cycle, no stall. The
stages are checked at elaboration against ``EM_LATENCY`` and ``LPM_LATENCY``.

EM lookups are not issued for a malformed frame, a frame with a bad inject header or a
directed inject frame (those slots are idle for the exact-match engine); their descriptor sees
a miss. ``o_lkp_learn`` (the source hit sets the entry's hit bit, and a miss or move is a
learn event) is the VLAN's learning enable AND the ingress port's learning enable, and only for
a known VLAN whose member the ingress port is.

Prefix lookup: issued at stage 0 when the DA equals the router MAC, the frame is not
malformed, not a directed inject frame, its inject header is valid, and it has an MPLS label
(``HDR_MPLS0``), else IPv4, else IPv6 (the VLAN's routing enable is read only at stage 1: a
lookup of a frame on a VLAN without routing is made and its result ignored). Family and key:

.. list-table::
   :header-rows: 1

   * - frame
     - family
     - ``addr``
     - TTL checked
   * - outer MPLS label present
     - ``LPM_MPLS``
     - ``{mpls0[31:12], 44'b0}`` (the outer label)
     - the outer label's TTL (``mpls0[7:0]``)
   * - IPv4, no MPLS
     - ``LPM_IPV4``
     - ``{ip_dst[31:0], 32'b0}``
     - IPv4 TTL
   * - IPv6, no MPLS
     - ``LPM_IPV6``
     - ``ip_dst[127:64]``
     - IPv6 hop limit

A frame without a lookup sees a miss. The LPM slot of a frame without a lookup is idle (the
prefix engine serves table accesses in it).

IP exception (IP families only, not MPLS): IPv4 with options (the IPv4 header is not 20 bytes:
``off.l4 - off.l3`` when TCP or UDP is present, else ``off.payload - off.l3`` when
``HDR_PAYLOAD`` is set, differs from 20; an IPv4 header with neither counts as an exception);
IPv4 or IPv6 fragment (``fragmented``). Other IPv6 extension headers are routed normally.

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
of the CPU port; a directed inject frame to its inject queue; a routed frame to the next hop's
queue when its queue select bit is set, else the traffic-class queue.

Precedence
----------

The first row that applies decides the outcome. Trapped frames are forwarded to the CPU port
(``dst_port = cpu_port(CFG)``), queue 0, with ``rw.trap_hdr = 1`` and the trap reason. A
*routed frame* is one with DA = router MAC on a VLAN with routing enabled and an MPLS label, an
IPv4 or an IPv6 header.

.. list-table::
   :header-rows: 1

   * - #
     - condition
     - outcome
   * - 1
     - parser malformed mark (routed or not)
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
     - routed frame, LPM miss
     - trap ``TRAP_NO_ROUTE`` if the configuration's no-route trap bit is set, else drop
       ``DROP_NO_ROUTE``
   * - 9
     - routed frame, next hop action trap
     - trap ``TRAP_ROUTE``
   * - 10
     - routed frame, next hop action drop
     - drop ``DROP_NEXT_HOP``
   * - 11
     - routed frame of an IP family with an IP exception
     - trap ``TRAP_IP_EXCEPTION`` if the IP-exception trap bit is set, else drop
       ``DROP_IP_EXCEPTION``
   * - 12
     - routed frame, TTL or hop limit (MPLS: label TTL) at or below 1
     - trap ``TRAP_TTL_EXPIRED`` if the TTL trap bit is set, else drop ``DROP_TTL_EXPIRED``
   * - 13
     - routed frame, next hop action forward
     - forward to the next hop's port, routed (descriptor fields below)
   * - 14
     - DA = router MAC, VLAN routing enabled, no MPLS label and no IP header
     - trap ``TRAP_ROUTER_MAC``
   * - 15
     - destination lookup hits an entry of kind discard
     - drop ``DROP_DISCARD_ENTRY``
   * - 16
     - destination lookup hits an entry of kind trap
     - trap ``TRAP_EM_ENTRY``
   * - 17
     - destination entry of kind port, equal to the ingress port
     - drop ``DROP_SAME_PORT``
   * - 18
     - destination entry of kind port (known unicast)
     - forward to that port, queue from the traffic class; trap header when the port is the
       CPU port (trap reason none)
   * - 19
     - destination entry of kind group, group list empty (``rep_len`` = 0)
     - drop ``DROP_EMPTY_GROUP``
   * - 20
     - destination entry of kind group
     - ``ACT_GROUP`` with the entry's group
   * - 21
     - destination miss (unknown unicast, broadcast, unknown multicast), flood group empty
     - drop ``DROP_EMPTY_GROUP``
   * - 22
     - destination miss
     - ``ACT_GROUP`` with the VLAN's flood group

The next hop's action decides before the TTL and IP-exception checks, so that traffic to the
router itself (a route with the trap action) reaches the CPU whatever its TTL or options;
a frame with no route is reported as such whatever its TTL. A frame to the router MAC on a VLAN
without routing is bridged (rows 15 to 22). A source entry of kind port, group or trap has no
effect (those kinds act only as destinations). A routed frame whose next hop port equals the
ingress port is forwarded (routing between VLANs of one port).

Mirror and copy-to-CPU
~~~~~~~~~~~~~~~~~~~~~~

Sources of a mirror request:

* ingress mirror: the port table's ingress mirror bit of the ingress port;
* egress mirror: the port table's egress mirror bit of the unicast destination port (row 13:
  the next hop's port; row 18: the entry's port); not applied to a group;
* entry mirror: ``em_result_t.mirror`` of the destination lookup (rows 18 and 20);
* next-hop mirror: the next hop's mirror bit (row 13).

Sources of a copy-to-CPU request: the destination entry's ``copy_cpu`` (rows 18 and 20) and
the next hop's copy bit (row 13). Rows 21 and 22 (a miss) have no entry, so only the ingress
mirror applies to them.

Combination rule, the whole of it:

.. list-table::
   :header-rows: 1

   * - outcome (row)
     - mirror requested
     - copy-to-CPU requested
     - descriptor
   * - drop (any drop row)
     - no
     - no
     - ``ACT_DROP``, its reason; ``mirror = 0``, ``copy_cpu = 0``
   * - drop
     - yes
     - no
     - as above: a dropped frame is not mirrored
   * - drop
     - no
     - yes
     - as above: a dropped frame is not copied
   * - drop
     - yes
     - yes
     - as above
   * - trap (rows 3 to CPU, 7, 8, 9, 11, 12, 14, 16)
     - no
     - no
     - forward to the CPU port with the trap reason; ``mirror = 0``, ``copy_cpu = 0``
   * - trap
     - yes
     - no
     - as above: a trapped frame is not mirrored (the ingress mirror bit is ignored)
   * - trap
     - no
     - yes
     - as above: no copy beside the trapped frame itself
   * - trap
     - yes
     - yes
     - as above
   * - forward unicast (rows 13, 18; not to the CPU port)
     - no
     - no
     - ``ACT_FORWARD``, ``trap_reason`` none
   * - forward unicast
     - yes
     - no
     - ``ACT_FORWARD``, ``mirror = 1``, ``mir_port``/``mir_queue`` from the configuration
   * - forward unicast
     - no
     - yes
     - ``ACT_FORWARD``, ``copy_cpu = 1``, ``trap_reason = TRAP_COPY``
   * - forward unicast
     - yes
     - yes
     - ``ACT_FORWARD``, ``mirror = 1``, ``copy_cpu = 1``, ``trap_reason = TRAP_COPY``
   * - forward unicast to the CPU port (row 13 or 18 with the CPU port)
     - any
     - any
     - ``ACT_FORWARD`` to the CPU port with the trap header, ``trap_reason`` none,
       ``copy_cpu = 0`` (the frame is already at the CPU); ``mirror`` as requested
   * - group (rows 20, 22)
     - no / yes
     - no / yes
     - ``ACT_GROUP`` with ``group``, ``rep_base``, ``rep_len``, ``excl_src``; ``mirror`` and
       ``copy_cpu`` (with ``trap_reason = TRAP_COPY``) as requested, each independently
   * - directed inject (row 3)
     - none
     - none
     - ``ACT_FORWARD``, no mirror, no copy

``mir_port``/``mir_queue`` are the configuration table's mirror port and queue in every
descriptor with ``mirror = 1`` (0 otherwise). The descriptor's own destination and its copies
are independent: a mirror copy and a CPU copy are made in addition to the forwarded frame or
the group's copies, by the replicator. What a copy carries (the frame as received or edited) is
the replicator's and the editor's chapter; the resolver's ``rw`` describes the forwarded frame.

``drop_reason`` is ``DROP_NONE`` unless the action is drop; a trap does not record a drop it
overrode (trap header bytes 6-7 are then 0).

Descriptor fields
-----------------

Every descriptor carries ``vid`` (ingress VID), ``tc``, ``present``, ``off``, ``src_port``
(the ingress port as above: for a pipeline inject frame the port it acts as), ``len``,
``trace``, ``trace_id``, ``ts``, ``rw.vlan_pcp`` (frame priority), ``prio_tag`` (1 when the
outer ingress tag is present with VID 0: a priority tag; the replicator needs it for the
priority-tag case of a copy's tag operation, :doc:`mcr`). ``group``, ``rep_base``,
``rep_len``, ``excl_src`` are set for ``ACT_GROUP`` only (0 otherwise); ``rep_base``,
``rep_len`` and ``excl_src`` are the group table's entry of ``group``. Fields not named for an
outcome are 0 (``dst_port`` of a group or a dropped frame, ``dst_queue`` and ``trap_reason`` of
a dropped frame).

Bridged frames: ``rw.routed = 0``, ``rw.nhop = 0``, ``rw.vlan_vid`` = ingress VID,
``rw.vlan1_op`` = ``VOP_NONE``. ``rw.vlan_op`` for known unicast, from the VLAN table's
untagged set at the destination port:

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

Other bridged outcomes carry ``VOP_NONE``: the replicator decides egress tagging per copy, and
frames to the CPU keep their tags.

Routed frames (row 13): ``action = ACT_FORWARD``, ``dst_port`` = the next hop's port,
``dst_queue`` as above, ``rw.routed = 1``, ``rw.nhop`` = the LPM result (the editor reads the
rewrite half at the same index: MAC addresses, MPLS push, pop or swap, TTL or hop-limit
decrement), ``rw.vlan_vid`` = the next hop's egress VID, ``rw.vlan_pcp`` = frame priority,
``rw.vlan1_op = VOP_NONE`` (an inner tag is kept), and ``rw.vlan_op`` from the ingress outer tag
and the next hop's egress-untagged bit:

.. list-table::
   :header-rows: 1

   * - frame
     - next hop egress untagged
     - next hop egress tagged
   * - untagged
     - ``VOP_NONE``
     - ``VOP_PUSH`` (egress VID)
   * - tagged (any VID)
     - ``VOP_POP``
     - ``VOP_REWRITE`` (to the egress VID)

Trapped, dropped and copied routed frames carry ``rw.routed = 0`` and ``rw.nhop = 0``. There
is no egress VLAN membership filter.

MPLS: the MPLS operation is the next hop's rewrite half's (``mpls_op_e``): an IP route whose
next hop pushes a label (label edge ingress), an MPLS label route (family ``LPM_MPLS``) whose
next hop swaps or pops. The resolver does not check that the operation fits the frame; a route
table that gives an IP route a swap or pop is the editor's chapter's case.

Tables
------

Layouts are the packed structs of ``ita_rsv_pkg``, LSB first in the 128-bit table-access data;
other bits read 0 and are ignored on a write.

.. list-table::
   :header-rows: 1

   * - table
     - entries (Edge / Lab)
     - fields (bits)
   * - ``TBL_RSV_VLAN`` (0x30)
     - ``CFG.VLANS`` (4,096 / 64), index VID
     - member ports 8:0 (bit = port id, CPU port included), untagged ports 17:9, flood group
       27:18, learning enable 28, routing enable 29, valid 30
   * - ``TBL_RSV_PORT`` (0x31)
     - ``all_ports(CFG)`` (9 / 5), index port id
     - default VLAN 11:0, default priority 14:12, trust mode 16:15 (0 port, 1 PCP, 2 DSCP,
       3 as port), ingress mirror 17, egress mirror 18, learning enable 19
   * - ``TBL_RSV_PCP_MAP`` (0x32)
     - 8, index PCP
     - traffic class 2:0
   * - ``TBL_RSV_DSCP_MAP`` (0x33)
     - 64, index DSCP
     - traffic class 2:0
   * - ``TBL_RSV_NHOP`` (0x34), forwarding half
     - ``CFG.NHOPS`` (4,096 / 16), index next hop
     - egress port 3:0, queue 6:4, queue select 7 (1: this queue, 0: the traffic class),
       action 9:8 (0 drop, 1 forward, 2 trap; 3 is refused), mirror 10, copy-to-CPU 11,
       egress VID 23:12, egress untagged 24
   * - ``TBL_RSV_GROUP`` (0x35)
     - ``CFG.NGROUPS`` (1,024 / 8), index group
     - ``rep_base`` 11:0 (first replication-list entry), ``rep_len`` 24:12 (entries, 0 =
       empty), ``excl_src`` 25 (no copy to the ingress port)
   * - ``TBL_RSV_CONFIG`` (0x36)
     - 1, index 0
     - mirror port 3:0, mirror queue 6:4, no-route trap 8, TTL trap 9, IP-exception trap 10

Each of the first six tables is one ``ita_ram_1r1w`` (VLAN 31 x 4,096, next hop 25 x 4,096,
group 26 x 1,024 on Edge; the rest are small and map to flops); the configuration entry is a
register. The egress mirror bits of the port table are also held in a register vector (written
with the port table), so that the decision stage reads the destination port's bit without a
second read of the port table. Packets read the port table and the DSCP map at stage 0, the
VLAN table and the PCP map at stage 1, the next-hop table (only when the LPM hits) and the
group table (only when EM lookups were issued) at stage 9, one read each per packet. After
init every entry is zero: next-hop action drop, every group empty, every trap bit clear (drop),
learning off on every port.

Table access: a write is served the cycle after its request (packets never use the write
ports) and reaches its table's RAM one cycle later through that table's write register
(enable, address, data), so that no register shared by the tables drives the write address
and write-mask pins of every tile; the init sweep goes through the same registers, and the
init-done output rises the cycle after its last write leaves them; VLAN member and untagged bits at or above ``all_ports(CFG)`` are written as 0. ``err``
= 1 (nothing written) for an index out of range; a VLAN write with a flood group at or above
``CFG.NGROUPS``; a next-hop write with a port above the CPU port, a queue at or above
``CFG.NQUEUES`` or action 3; a group write with ``rep_base`` at or above ``CFG.REP_ENTRIES``
or ``rep_base + rep_len`` above ``CFG.REP_ENTRIES``; a configuration write with a mirror port
above the CPU port or a mirror queue at or above ``CFG.NQUEUES``. A read takes the table's read
port in a cycle without a packet read of that table; after 16 cycles of waiting the resolver
raises ``o_ta_stall`` (one cycle, again every 16 cycles) as the exact-match engine does. The
configuration entry is read the cycle after the request. Every response comes two cycles after
the access is served. A packet that reads an entry in the cycle its write is served or the
next gets the old entry: configuration writes are not ordered against traffic (route changes are ordered by the
prefix engine's commit, see :doc:`lpm`; a next hop is rewritten in place only when the one
entry write is the whole change).

Init sweep: after reset every entry of the tables is written to zero, one index per cycle over
``max(CFG.VLANS, CFG.NHOPS, CFG.NGROUPS, 64)`` cycles (Edge 4,096, Lab-min 64), then
``o_init_done`` rises. After init every VLAN is invalid, so every bridged frame is dropped as
unknown VLAN until software configures the tables.

Assertions
----------

A descriptor exactly ``RSV_LAT`` cycles after each parse result and none without one; EM and
LPM results exactly in the cycles the packet record expects them; no parse result before init;
``ACT_DROP`` if and only if a drop reason is set; a forward goes to a port up to the CPU port and
a queue below ``CFG.NQUEUES``; a trapped frame (a trap reason other than ``TRAP_COPY``) goes to
the CPU port with the trap header; ``copy_cpu`` if and only if ``trap_reason = TRAP_COPY`` on a
non-drop descriptor; a drop carries neither mirror nor copy; a group descriptor has a non-empty
list; an EM destination port is in range. In ``ita_rsv_tables``: packet reads in range and not
before init; a table-access read only in a free read slot.

Checks run
----------

* Verilator ``--lint-only -Wall`` and slang on ``ita_rsv`` in both configurations (Lab-min
  through a wrapper instance, alone and with ``ita_lpm``): clean.
* Yosys (``make elab``) on both shipped configurations with the resolver and the prefix engine
  in the top: no latch, no loop, no undriven or multiply driven net.
* Verible format check on every file of ``rtl/rsv/``.
* A smoke bench (not part of the repository): ``ita_rsv`` with ``ita_lpm`` and a
  stand-in for the exact-match engine, Lab-min, tables written through table access, 16
  directed parse results back to back: routed IPv4 forward (push of the egress VID), next-hop
  trap and drop, TTL 1 (trap), no route (drop), fragment and IPv4 options (trap), next hop with
  mirror and copy, IPv6 on the default route, MPLS label route (label TTL used, the IPv4 TTL
  under it ignored) and MPLS label TTL 1, routing back out of the ingress port, flood to a
  group, known unicast with entry mirror and copy, group entry with an empty group, router MAC
  without IP; a next-hop write with action 3 refused. Every descriptor as this chapter gives
  it. Random traffic was not run on this bench.
* The top-level tests (``make test TB=top``) are written from this chapter by others; their
  results are in the project's test report and known issues.
* Table write registers (this revision): the resolver alone in the Edge-switch configuration
  through placement, ``make synth-unit UNIT=rsv UNIT_STEP=place`` (18,404 cells, 3,580
  flip-flops): worst setup slack +189.0 ps at the slow corner (WNS 0, TNS 0; worst path from
  a VLAN-table tile's read-select register to output ``o_lkp_learn``, 15 cells), where the
  revision before, with the write address and mask driven from the shared capture register,
  missed by 58.2 ps. The placement ran before the write enable of the port table (the one
  table whose depth is not a power of two) was qualified by its address bound for the cycles
  before reset; that qualification was not placed. Lint (Verilator ``-Wall``, slang) of both
  configurations: clean.
