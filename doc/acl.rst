Ternary ACL (ACL)
=================

The ternary ACL is the ingress access-control stage. It sits beside the exact-match and
prefix-match engines, takes the parse result with the ingress port and the ingress VLAN, and
matches a key of L2 to L4 fields against a table of value/mask entries; the lowest-index
matching entry gives an action (permit, deny, trap, redirect, and the modifiers mirror,
copy-to-CPU, set traffic class, remark DSCP). One lookup per core cycle, fixed latency, no
stall. Top module ``ita_acl`` (``rtl/acl/``), parameter ``CFG``.

This release builds the unit and its unit-synthesis wrapper; it is not yet instantiated in
the top level, its table ids are not yet routed by the control unit, and the resolver does
not yet merge its result. The section "Resolver precedence" is the rule the resolver is to
follow; the section "Not built yet" lists the rest.

Files: ``ita_acl_pkg.sv`` (slot counts, key and action layouts, table ids, drop and trap
codes, result and event types), ``ita_acl.sv`` (top: key forming, pipeline, action RAM,
result), ``ita_acl_match.sv`` (the slot array: match flops, compare, pair rule),
``ita_acl_prio.sv`` (the three levels of the priority tree), ``ita_acl_ta.sv`` (table access,
staging register, commit, shadow RAMs, init sweep), ``ita_acl_clk_gate.sv`` (the clock-gate
technology wrapper of a slot's storage).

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
   * - ``i_lkp_vld``
     - in
     - a lookup this cycle; at most one per cycle, any cycle after reset (before the init
       sweep ends every slot is invalid, so a lookup misses)
   * - ``i_lkp_res`` (``parse_result_t``)
     - in
     - the frame's parse result (fields below), valid with ``i_lkp_vld``
   * - ``i_lkp_port`` (``port_t``)
     - in
     - the ingress port as the resolver defines it (``meta.inj_port`` for a pipeline inject
       frame, else ``meta.src_port``)
   * - ``i_lkp_vid`` (``vid_t``)
     - in
     - the ingress VID as the resolver defines it (outer tag VID, or the port default VLAN
       when untagged or priority-tagged)
   * - ``o_res`` (``acl_result_t``)
     - out
     - ``vld``, ``hit``, ``index``, ``action``: exactly ``ACL_LATENCY`` = 8 cycles after the
       lookup, in order
   * - ``o_hit_evt`` (``acl_hit_evt_t``)
     - out
     - ``vld``, ``idx``, ``bytes``: with every result that hits, the entry index and the
       frame length ``meta.len`` (for the per-entry hit counters, packets and bytes)
   * - ``i_ta_req``, ``o_ta_rsp``
     - in/out
     - table-access bus; the unit owns ``TBL_ACL_ENTRY`` and ``TBL_ACL_CFG``
   * - ``o_init_done``
     - out
     - the init sweep of the shadow RAMs finished; table accesses wait for it

There is no ``o_ta_stall``: table access never needs a lookup slot (section "Table access").

Where it sits: the resolver presents the lookup at its stage 1, where the ingress port and the
ingress VID are known, and takes the result at its stage 9, together with the prefix-match
result (``LPM_LATENCY`` = 9 cycles after the prefix key of stage 0). ``ACL_LATENCY`` = 8 is
therefore within the lookup latency that the prefix-match engine sets, and the resolver needs
no delay line for it.

Slots and entries
-----------------

The table has ``NSLOTS`` slots: Edge-switch 512, Lab-min 16 (``acl_slots(CFG)`` in
``ita_acl_pkg``). An IPv4 or L2 entry takes one slot; an IPv6 entry with full 128-bit
addresses takes two adjacent slots, the even slot ``2i`` (lower half) and the odd slot
``2i + 1`` (upper half), and has the index ``2i``. Entry indexes are slot indexes.

Each slot has a 256-bit value and a 256-bit mask. Mask bit 1: the key bit must equal the value
bit; mask bit 0: the key bit is not compared. A slot matches a key when every compared bit is
equal.

* An entry in one slot (``upper`` = 0 in the slot above, or the slot is odd and not an upper
  half) hits when it is valid and its slot matches key ``K``.
* An IPv6 entry at slot ``2i`` hits when both slots are valid, slot ``2i`` matches ``K`` and
  slot ``2i + 1`` matches ``KU`` (bits 255:64 of ``KU``; bits 63:0 of an upper-half slot are
  not compared, whatever its mask).
* The result is the hit of the lowest index; a miss returns the default action (section
  "Configuration").

Key
---

The key ``K`` (``acl_key_t``, 256 bits) is formed from the lookup inputs. A field of a header
that is absent is zero in the key, so that a model computes it from the parse result alone:

* ``ip_src``, ``ip_dst``, ``ip_proto``, ``tos`` are zero unless ``HDR_IPV4`` or ``HDR_IPV6`` is
  present;
* ``l4_sport``, ``l4_dport`` are zero unless ``HDR_TCP`` or ``HDR_UDP`` is present;
* ``tcp_flags`` is zero unless ``HDR_TCP`` is present.

.. list-table:: Key ``K``, also the layout of a slot's value and mask
   :header-rows: 1

   * - bits
     - field
     - source
   * - 255:252
     - ``port``
     - ``i_lkp_port``
   * - 251:240
     - ``vid``
     - ``i_lkp_vid``
   * - 239:224
     - ``ethertype``
     - ``ethertype`` (the EtherType after the tags)
   * - 223:176
     - ``mac_da``
     - ``mac_da``
   * - 175:128
     - ``mac_sa``
     - ``mac_sa``
   * - 127:96
     - ``ip_src``
     - ``ip_src[31:0]``: the IPv4 source address; for IPv6 the low 32 bits of the address
   * - 95:64
     - ``ip_dst``
     - ``ip_dst[31:0]``, likewise
   * - 63:56
     - ``ip_proto``
     - ``ip_proto`` (IPv4 protocol, or the IPv6 next header after the extensions)
   * - 55:48
     - ``tos``
     - ``{dscp, ecn}``
   * - 47:32
     - ``l4_sport``
     - ``l4_sport``
   * - 31:16
     - ``l4_dport``
     - ``l4_dport``
   * - 15:8
     - ``tcp_flags``
     - ``tcp_flags`` (CWR ECE URG ACK PSH RST SYN FIN, bit 15 = CWR)
   * - 7:0
     - ``flags``
     - bit 0 ``HDR_VLAN0``, 1 ``HDR_VLAN1``, 2 ``HDR_MPLS0``, 3 ``HDR_IPV4``, 4 ``HDR_IPV6``,
       5 ``HDR_TCP``, 6 ``HDR_UDP``, 7 ``fragmented``

.. list-table:: Upper key ``KU`` (compared by an upper-half slot)
   :header-rows: 1

   * - bits
     - field
   * - 255:160
     - ``ip_src[127:32]`` (zero unless IPv4 or IPv6 is present; zero for IPv4)
   * - 159:64
     - ``ip_dst[127:32]``, likewise
   * - 63:0
     - not compared

An IPv6 entry therefore matches all of the one-slot fields in its lower half (with the low
32 bits of both addresses there) and the upper 96 bits of both addresses in its upper half.
Software that wants an entry to apply to one family sets the ``flags`` bits 3 and 4 in its
value and mask.

Action
------

``acl_action_t``, 32 bits, as it is stored and as it appears in bits 39:8 of the control word
(table access):

.. list-table::
   :header-rows: 1

   * - bits (action)
     - bits (control word)
     - field
     - meaning
   * - 1:0
     - 9:8
     - ``fwd``
     - 0 ``ACL_PERMIT``: the resolver decides as without the ACL; 1 ``ACL_DENY``: drop with
       ``DROP_ACL``; 2 ``ACL_TRAP``: to the CPU port with ``TRAP_ACL``; 3 ``ACL_REDIRECT``:
       to the redirect destination
   * - 3:2
     - 11:10
     - ``rd_kind``
     - redirect destination: 0 ``ACL_RD_PORT`` (port, queue from the traffic class),
       1 ``ACL_RD_QUEUE`` (port and queue), 2 ``ACL_RD_LAG`` (a link aggregate, its member
       chosen by the LAG flow hash), 3 reserved (refused on a write)
   * - 7:4
     - 15:12
     - ``rd_port``
     - redirect port, at most the CPU port id
   * - 10:8
     - 18:16
     - ``rd_queue``
     - redirect queue (``ACL_RD_QUEUE``), below ``CFG.NQUEUES``
   * - 18:11
     - 26:19
     - ``rd_lag``
     - LAG index (``ACL_RD_LAG``)
   * - 19
     - 27
     - ``mirror``
     - also a copy to the mirror port
   * - 20
     - 28
     - ``copy_cpu``
     - also a copy to the CPU port, trap reason ``TRAP_ACL_COPY``
   * - 21
     - 29
     - ``set_tc``
     - the traffic class is ``tc``
   * - 24:22
     - 32:30
     - ``tc``
     - traffic class for ``set_tc``
   * - 25
     - 33
     - ``remark_dscp``
     - the editor writes ``dscp`` into the IP header (IPv4 with the incremental checksum)
   * - 31:26
     - 39:34
     - ``dscp``
     - DSCP for ``remark_dscp``

New codes, named in ``ita_acl_pkg`` until the shared package takes them over: drop reason
``DROP_ACL`` = 24, trap reasons ``TRAP_ACL`` = 10 and ``TRAP_ACL_COPY`` = 11.

Result and hit event
--------------------

``acl_result_t``: ``vld``; ``hit``; ``index`` (``ACL_IDX_W`` = 9 bits, the entry index of the
hit, 0 on a miss); ``action`` (the entry's action on a hit, the default action on a miss). Every
field is 0 when ``vld`` is 0.

``acl_hit_evt_t``: ``vld`` (= ``o_res.vld && o_res.hit``), ``idx`` (= ``o_res.index``),
``bytes`` (the lookup's ``meta.len``). It is emitted for every hit, whatever the resolver then
decides; the counters it feeds (packets and bytes per entry, 64-bit, in the observability
unit's counter SRAM) are not built yet. Every field of the hit event is 0 when ``vld`` is 0.

Pipeline and latency
--------------------

Cycle 0 is the cycle of ``i_lkp_vld``.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - 0
     - key ``K`` and ``KU`` formed (absent fields zeroed), registered; ``meta.len`` with them
   * - 1
     - every slot compares its stored bits with the key in four 64-bit chunks; the chunk
       results, the slots' valid bits and the upper-half bits registered
   * - 2
     - slot match (AND of the chunks) and the pair rule: the hit vector of ``NSLOTS`` bits
   * - 3
     - priority level A: in each group of 8 slots, the lowest hit and whether any
   * - 4
     - priority level B: in each group of 8 groups (64 slots)
   * - 5
     - priority level C: over the groups of level B (512 slots): the hit and its index
   * - 6
     - action RAM read at the index
   * - 7
     - action (hit) or default action (miss); result registered
   * - 8
     - ``o_res``, ``o_hit_evt``

Latency ``ACL_LATENCY`` = 8 for every lookup; one lookup per cycle; no stall, no handshake.
A lookup's match uses the slot contents of its cycle 1 only (values, masks, valid bits and
upper-half bits are sampled together), and its action is read in cycle 6 from the action RAM,
which a commit writes exactly five cycles after the slots (section "Commit and atomicity").

Table access
------------

.. list-table::
   :header-rows: 1

   * - table
     - index
     - access
   * - ``TBL_ACL_ENTRY`` (0xA0)
     - ``{slot[19:4], word[3:0]}``
     - words below
   * - ``TBL_ACL_CFG`` (0xA1)
     - 0: default action; 1: status
     - 0 read and write, 1 read only

``TBL_ACL_ENTRY`` words (128 bits each):

.. list-table::
   :header-rows: 1

   * - word
     - write
     - read
   * - 0
     - staging A value bits 127:0
     - the slot's value bits 127:0
   * - 1
     - staging A value bits 255:128
     - the slot's value bits 255:128
   * - 2
     - staging A mask bits 127:0
     - the slot's mask bits 127:0
   * - 3
     - staging A mask bits 255:128
     - the slot's mask bits 255:128
   * - 4 to 7
     - staging B (the upper half of an IPv6 entry): value 127:0, value 255:128, mask 127:0,
       mask 255:128
     - refused (``err``)
   * - 8
     - control word: the commit (below)
     - the slot's control word
   * - 9 to 15
     - refused
     - refused

Control word: bit 0 ``valid``; bit 1 ``ipv6`` (write: commit an IPv6 entry at this even slot
from staging A and B; read: the slot is the lower half of an IPv6 entry); bit 2 ``upper`` (read
only, ignored on a write: the slot is the upper half of the IPv6 entry at the slot below);
bits 39:8 the action (section "Action"); other bits 0 on a read, ignored on a write. An upper
half reads its action as 0. A slot that is not valid reads ``valid`` 0, ``ipv6`` 0 and
``upper`` 0, and action 0 until a commit at the slot writes one.

Staging writes (words 0 to 7) go to one staging register of the unit, whatever the slot
field of the index; they change no slot and no lookup sees them. Staging keeps its contents
after a commit, so entries that differ only in their action need one write each.

A commit (a write of word 8 at slot ``s``):

* ``ipv6`` = 0: slot ``s`` gets staging A, the valid bit, ``upper`` = 0 and the action. If
  ``s`` or its partner ``s XOR 1`` belonged to an IPv6 entry, the partner slot becomes invalid
  (``valid`` = 0, ``upper`` = 0, its value and mask kept) in the same cycle: the old IPv6 entry
  disappears whole.
* ``ipv6`` = 1 (``s`` even): slot ``s`` gets staging A, slot ``s + 1`` gets staging B with
  ``upper`` = 1 (when ``valid`` = 1; ``upper`` = 0 when ``valid`` = 0, which deletes the pair),
  both with the valid bit, in the same cycle; the action belongs to slot ``s``.

``err`` = 1 (nothing written, staging unchanged) for: a slot at or above ``NSLOTS`` (reads and
commits); a read of words 4 to 7; a word above 8; ``ipv6`` = 1 with an odd slot; with
``fwd`` = ``ACL_REDIRECT``: ``rd_kind`` = 3, ``rd_port`` above the CPU port id for kinds port
and queue, ``rd_queue`` at or above ``CFG.NQUEUES`` for kind queue. The same action checks
apply to the default action. Read-and-clear (``clr``) has no effect.

``TBL_ACL_CFG`` index 0: the default action in bits 39:8 (the control word's layout; bits 7:0
read 0), reset to 0 (permit, no modifier). Index 1 (read only): bit 0 ``init_done``, bits
31:16 the count of commits executed since reset (modulo 65,536), bits 47:32 ``NSLOTS``.
A write of index 1 or any index above 1 is refused.

Service: every access is served by the unit's own flops and RAM ports: lookups never read
the shadow RAMs, and a commit uses the action RAM's write port, which lookups never use. So
table access claims no lookup slot. Responses, counted from the request pulse: 3 cycles for
every access but a commit (staging write, read, configuration access, refused access); 8
cycles for a commit (the response leaves after the action RAM write, so the next commit
cannot overtake it). Accesses that arrive during the init sweep wait for its end. A new
request while one is in service is not expected (the control unit has one access outstanding);
one that arrives while another still waits for the init sweep replaces it.

Commit and atomicity
--------------------

A lookup sees every entry either as it was before a commit or as it is after it, never a mix:

* the slot flops (value, mask, valid, upper) of one commit, both slots of an IPv6 entry and
  the invalidated partner included, are written at one clock edge ``E``, the edge that ends
  the cycle after the request (a request that waits for the init sweep or for a commit in
  progress is served in the cycle after it ends); a default-action write takes effect at the
  same edge;
* a lookup samples all of them in its cycle 1: one whose cycle 1 ends at ``E`` or before
  sees the old entry, any later one the new entry;
* the action RAM (``ita_ram_1r1w``, a read in the same cycle as the write returns the old
  word) is written at edge ``E + 5``, the edge at which the lookup whose cycle 1 ended at
  ``E`` reads it (cycle 6), so that lookup gets the old action and every later one the new.

The shadow RAMs, from which table access reads a slot back, are written in the cycles after
``E``; a read that follows the commit's response returns the new contents.

The default action is one register, written at one edge; a miss takes it in cycle 7.

Init sweep
----------

After reset every slot is invalid and not an upper half (flops, reset), the staging register
and the default action are 0, and both shadow RAMs are written to zero, one slot per cycle;
``o_init_done`` rises ``NSLOTS`` cycles after the reset's release (Edge 512, Lab-min 16). The action RAM is not
cleared: it is read only at the index of a valid slot, and every valid slot was committed with
its action.

Implementation choice
---------------------

The platform has no TCAM macro. Two implementations were weighed for the Edge-switch table
(512 slots of 256 bits), at one lookup per 1.6 ns cycle:

1. Flops with a pipelined match and priority tree (built). Each slot stores each key bit as two
   flops; the match of a slot is an AND over its 256 bit compares, the hit vector goes through a
   three-level priority tree. 262,144 storage flops for Edge-switch, 8,192 for Lab-min. A commit
   writes a whole slot (or pair) at one edge, so the old-or-new rule costs one staging register.
2. SRAM decomposition: the key cut into ``c``-bit chunks, a RAM per chunk with ``2^c`` words of
   ``NSLOTS`` bits (word ``v`` has bit ``e`` set when slot ``e``'s chunk matches ``v``), all
   chunk RAMs read in parallel at the key's chunks and the words ANDed. It needs ``2^c / c``
   bits per key bit and slot (against 2 for flops): 32 for ``c`` = 8 (32 RAMs of 256 x 512
   bits, 64 macros of 256 x 256, about 179,000 um2 of macro area from the platform's macro
   abstracts), 10.7 for ``c`` = 6 (43 RAMs of 64 x 512, 86 macros of 64 x 256, about
   134,000 um2). Writing one entry changes one bit in each of the ``2^c`` words of every chunk
   RAM: with the platform's one-port macros without a write mask that is a read-modify-write
   of 256 words per RAM on the port the lookups need every cycle, so either lookups stall for
   hundreds of cycles per entry write, or every RAM is doubled and the banks swapped to keep
   the old-or-new rule. Neither meets one lookup per cycle with updates under traffic at a
   smaller area.

The flop design is chosen: its storage (about 0.45 um2 per bit with a write-enable
multiplexer, the figure the RAM map uses; about 0.29 um2 for a flop alone) is 76,000 to
118,000 um2 for Edge-switch before the compare logic, below the smaller SRAM option and
without its update problem. Its cost is the cell count (section "Synthesis figures"). The
storage flops of a slot change only at a commit of that slot, so each slot has a clock gate
(``ita_acl_clk_gate``: the platform's integrated clock-gate cell in the ASAP7 flow, a model
with the enable sampled at the falling clock edge and an AND elsewhere) instead of a
write-enable multiplexer per flop; a slot's valid and upper-half bits stay on the ungated
clock with their reset. Each stored bit pair is kept as "key bit 0
matches" and "key bit 1 matches" (value/mask converted at the commit), so a bit compare is one
AND-OR gate on the key bit and its complement; the 256 compares of a slot reduce in four
64-bit chunks in cycle 1 and the chunks in cycle 2. An upper-half slot selects ``KU`` instead of
``K`` for bits 255:64 (an odd slot's per-bit multiplexer), and forces chunk 0 to match.

Timing at 625 MHz: the longest paths are the key broadcast from ``key_r`` to every slot's
compare (a fan-out of 512 for a key bit, buffered), the compare and a 64-input AND in cycle 1;
the priority levels are 8-input priority encoders with index multiplexers; the action RAM read
of cycle 6 has its address registered. The figures measured are in the next section.

The clock-gate wrapper belongs with the common cells' technology wrappers; it sits in the
ACL's folder until the common cells take it over. Without it (a write-enable multiplexer per
storage flop) the Lab-min unit synthesized to 58,683 cells (same target, on that earlier
version) instead of the figure below.

Synthesis figures
-----------------

Measured with ``make synth-unit UNIT=acl UNIT_STEP=synth`` (Edge-switch) and the same with
``ITA_CFG=lab`` (Lab-min): the unit alone through the flow's synthesis, ASAP7, figures as
``syn/unit/summary.sh`` prints them (cells with the RAM macros, flip-flops, RAM macros, area
of cells and macros). The unit flow's file list does not yet take the unit's own file list (section "Not
built yet"); the runs passed it the unit's files in addition.

.. list-table::
   :header-rows: 1

   * - configuration
     - cells
     - flip-flops
     - RAM macros
     - area (um2)
   * - Lab-min (16 slots)
     - 40,410
     - 11,535
     - 2
     - 9,905.6
   * - Edge-switch (512 slots)
     - 711,279
     - 268,154
     - 10
     - 152,981.8

The RAM macros are the value/mask shadow, the control shadow and the action RAM (Lab-min: the
value/mask shadow only; the others are flops there). Of the Edge-switch flip-flops 262,144
are the slot storage; its 512 clock gates are cells of the count. The Lab-min unit stays
within the 60,000 cells a unit of the unit-by-unit layout may have; it is just above the
40,000 aimed at. Edge-switch is synthesized and timed, not laid out (the layout of a release is
Lab-min's); the Edge-switch synthesis of the unit took 84 minutes of wall time on a loaded
machine.

Timing: ``make synth-unit UNIT=acl UNIT_STEP=floorplan ITA_CFG=lab`` (Lab-min, slow corner,
after the floorplan, before placement: no placement wire delays, data pins only): no negative
slack, worst slack 946.82 ps; the worst path runs from the table-access request input to the
access-check register (7 cells). After placement, ``make synth-unit UNIT=acl UNIT_STEP=place
ITA_CFG=lab`` (slow corner, detailed placement, estimated wire parasitics): no negative slack,
worst slack 507.69 ps, from the commit sequence register to the control shadow (flops in
Lab-min, 11 cells). Not routed, not run at the fast corner: no timing sign-off.

Edge-switch timing was not measured: ``make synth-unit UNIT=acl UNIT_STEP=floorplan`` on the
Edge-switch netlist was started and stopped before its timing report (it held 3.6 GB while the
machine it shared ran out of memory). The paths named above are the expected critical ones,
not measured ones.

Resolver precedence (proposal)
------------------------------

The resolver presents the ACL lookup at its stage 1 for every frame for which it presents the
exact-match lookups (not for a malformed frame, a frame with a bad inject header or a directed
inject frame; their ACL slot is idle and no hit event is emitted), and takes the result at
stage 9. Rows of its precedence table (chapter "Action resolver"), with the ACL rows inserted
after row 6:

.. list-table::
   :header-rows: 1

   * - row
     - condition
     - outcome
   * - 1 to 6
     - as today: malformed, inject header, directed inject, unknown VLAN, VLAN ingress filter,
       source discard
     - as today (the ACL result is not used)
   * - A1
     - ACL hit, ``fwd`` = ``ACL_DENY``
     - drop ``DROP_ACL``
   * - A2
     - ACL hit, ``fwd`` = ``ACL_TRAP``
     - trap ``TRAP_ACL`` (to the CPU port, queue 0, trap header)
   * - A3
     - ACL hit, ``fwd`` = ``ACL_REDIRECT``
     - forward to the redirect destination: port (queue from the traffic class), port and
       queue, or LAG (member by the LAG hash); bridged edits only (VLAN tagging of the VLAN
       for that port, no routing rewrite, no TTL decrement); a redirect to the ingress port is
       forwarded; to the CPU port with the trap header and trap reason none
   * - 7 to 22
     - as today
     - as today, the ACL's modifiers applied to the outcome
   * - (miss)
     - ACL miss
     - the default action, taken as the action of a hit in rows A1 to A3 and the modifiers

Modifiers of a hit (and of the default action), applied to a forwarding outcome (row A3, or a
forward or group outcome of rows 7 to 22), never to a drop or a trap: ``mirror`` is one more
mirror request in the combination rule; ``copy_cpu`` one more copy-to-CPU request, with trap
reason ``TRAP_ACL_COPY`` when it is the only request (``TRAP_COPY`` when an entry or next hop
asks too); ``set_tc`` replaces the traffic class before the queue is chosen (a routed frame
whose next hop selects its queue keeps that queue); ``remark_dscp`` asks the editor to write
the DSCP (a new field of the rewrite instruction). The ACL runs before the reserved-multicast
trap (row 7) on purpose: an operator's deny can stop link-local control frames on a port; a
catch-all deny entry must therefore be written with that in mind.

Assertions
----------

Fixed latency (a result exactly ``ACL_LATENCY`` cycles after each lookup, none without one);
a hit's index below ``NSLOTS`` and a hit event exactly with each hit result; the priority
tree's flag and index equal those of a linear scan of the hit vector three cycles before; an
upper-half bit only in odd slots and only with the slot valid; a commit with ``ipv6`` only at
an even slot and inside the table; no request while another access is in service; no access
served during the init sweep; RAM addresses in range (the wrappers).

Not built yet
-------------

* The unit is not instantiated in the top level; its table ids are not in the shared
  ``table_id_e``, nor ``DROP_ACL``, ``TRAP_ACL``, ``TRAP_ACL_COPY`` in the shared enums, nor the
  slot count in the configuration record; the control unit does not route its table ids.
* The resolver does not merge the result (the precedence above is a proposal); the rewrite
  instruction has no DSCP field for the editor; LAG redirection waits for the LAG tables.
* The per-entry hit counters in the observability unit; the trace record of the ACL stage.
* The unit testbench and the reference model's ACL, written from this chapter by someone
  other than the designer.
* The unit flow's settings do not add the unit's file list to the design files (the unit is
  not in the design's file list); ``make synth-unit UNIT=acl`` needs that line.
* The clock-gate wrapper is not yet among the common cells.

Checks run
----------

* Verilator ``--lint-only -Wall`` and slang on the unit wrapper ``ita_unit_acl`` with
  ``LAB`` = 0 and 1 (the shared package, the common cells and ``rtl/acl/acl.f``): clean.
  Verible format check on every file of ``rtl/acl/``. ``make lint elab`` of the design: pass
  (the unit is not in the design's file list; the format check covers its files).
* A smoke bench of the designer (not part of the repository, not a substitute for the unit
  testbench), in both configurations: refused accesses (an IPv6 commit at an odd slot, a slot
  out of range, a read of word 5, a status write) answered with ``err``; the status word; a
  default action; random commits (Lab-min 48, Edge-switch 200: one-slot and IPv6 entries,
  some invalid, sparse random masks over the key of one of 16 flows, sometimes a flipped
  value bit), each overwriting slots and pairs at random; read-back of value, mask and control
  word of every slot (Lab-min) or of every 32nd (Edge-switch); 3,000 lookups, one per cycle,
  against a linear lowest-index search of the bench's own copy of the table (Lab-min 710 hits,
  Edge-switch 2,466); then 6,000 lookups, one per cycle, with 40 (Edge-switch 60) commits under
  them, each result equal to that search before or after the commit in flight; every hit with
  its hit event (index, bytes). Zero mismatches, concurrent assertions on; Lab-min also in
  three runs from random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``).
  The bench formed the key with the package's ``acl_key`` function, so the key layout itself
  was not checked independently of the design; the old-or-new check accepts the old entry
  even after a commit's response; reset under traffic and the init sweep with accesses
  waiting were not run. A fault planted in a copy of the priority tree (the highest index
  chosen) was caught by the bench (293 mismatches) and by the assertion ``a_index_lowest``.
