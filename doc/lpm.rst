Prefix-match engine (LPM)
=========================

The prefix-match engine finds the longest matching prefix of a destination key and returns its
next-hop index. It is a pipelined multibit trie: eight levels of stride 8, one SRAM per level,
one lookup per core cycle, a fixed latency, no stall. It holds three families: IPv4 (32-bit
keys), IPv6 (the upper 64 bits of the address, prefixes up to /64) and MPLS (the 20-bit outer
label as a full-length prefix). Routes are built by software through table access in unused
nodes and committed by one atomic entry write (pointer swap). Top module ``ita_lpm``
(``rtl/lpm/``), parameter ``CFG``.

Files: ``ita_lpm_pkg.sv`` (stride, levels, node pools, entry layout), ``ita_lpm.sv`` (roots,
pipeline, drain status, init sweep), ``ita_lpm_level.sv`` (one level: its RAM, the entry
decode and the next address), ``ita_lpm_ta.sv`` (table access: request checks and service, on the common table-access front
end ``ita_ta_front``, which holds the capture, the pending flag, the wait count, the slot
claim every ``TA_CLAIM_WAIT`` cycles of waiting and the registered response).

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
   * - ``i_key`` (``lpm_key_t``)
     - in
     - lookup: ``vld``, ``family`` (``lpm_family_e``), ``addr`` (64 bits); at most one per cycle,
       not before ``o_init_done``
   * - ``o_res`` (``lpm_result_t``)
     - out
     - ``vld``, ``hit``, ``nhop``: exactly ``LPM_LATENCY`` = 9 cycles after the key, in order
   * - ``i_ta_req``, ``o_ta_rsp``
     - in/out
     - table-access bus; the engine owns ``TBL_LPM_NODE``, ``TBL_LPM_ROOT``, ``TBL_LPM_STATUS``
   * - ``o_ta_stall``
     - out
     - one-cycle request for one idle lookup slot (a node access waited ``TA_CLAIM_WAIT``
       cycles); the top ORs it into the parser's result hold
   * - ``o_irq_drained``
     - out
     - one-cycle pulse: every lookup that could have seen an entry as it was before the last
       node or root write has left (interrupt event ``IRQ_LPM_DRAINED``)
   * - ``o_init_done``
     - out
     - the init sweep of every level RAM finished

Key (formed by the resolver, see :doc:`rsv`): ``addr[63:0]`` with the key left-aligned and the
bits below it zero.

.. list-table::
   :header-rows: 1

   * - family (``lpm_family_e``)
     - key in ``addr``
     - levels used
   * - ``LPM_IPV4`` = 0
     - IPv4 destination address in bits 63:32 (first byte on the wire in 63:56), 31:0 zero
     - 0 to 3
   * - ``LPM_IPV6`` = 1
     - upper 64 bits of the IPv6 destination address (first byte in 63:56)
     - 0 to 7
   * - ``LPM_MPLS`` = 2
     - outer MPLS label (20 bits) in bits 63:44, 43:0 zero
     - 0 to 2
   * - 3
     - reserved: the lookup returns a miss (the resolver never issues it)
     - none

Trie
----

* Level ``k`` (0 to 7) uses key chunk ``c_k = addr[63-8k -: 8]``.
* A node at level ``k`` is 256 entries, one per value of ``c_k``. Level ``k`` has ``N_k`` nodes
  (table below), stored in one RAM of ``N_k * 256`` words; entry ``c`` of node ``n`` is at RAM
  address ``{n, c}`` (concatenation, no adder in front of any RAM).
* Each family has a root entry (``TBL_LPM_ROOT``, index = family) in flops: a default next hop
  (the /0 route) and a pointer to the family's level-0 node.
* A node entry (and a root entry) holds a next hop and a child pointer, independently:

  - ``nh_vld``, ``nhop``: a prefix ends in this entry; its next hop;
  - ``child_vld``, ``child``: node index at the next level (for a root: at level 0).

Lookup, as the pipeline computes it (every lookup takes every cycle of the pipeline, whatever
its depth)::

    best_vld = root[f].nh_vld;  best = root[f].nhop
    ptr_vld  = root[f].child_vld;  ptr = root[f].child
    for k in 0..7:
        if ptr_vld:
            e = level[k][{ptr, c_k}]
            if e.nh_vld:  best_vld = 1;  best = e.nhop
            ptr_vld = e.child_vld;  ptr = e.child
    hit = best_vld;  nhop = best  (0 on a miss)

A lookup of family 3 is a miss. A pointer at or above its level's pool is never followed (the
path ends there, as for ``child_vld = 0``); table access refuses to write one, so this matters
only for the random register contents before reset. The result is the longest prefix because
a longer prefix lies at the same or a deeper level and software expands prefixes inside a node
with the longer one winning (rules below).

Entry format
------------

The same layout for ``TBL_LPM_NODE`` and ``TBL_LPM_ROOT``, LSB first in the 128-bit
table-access data word; other bits read 0 and are ignored on a write.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 11:0
     - ``nhop``
     - next-hop index (below ``CFG.NHOPS``: 4,096 Edge, 16 Lab-min)
   * - 12
     - ``nh_vld``
     - a prefix ends in this entry (root: the family has a default route)
   * - 24:16
     - ``child``
     - node index at the next level (root: at level 0), below that level's ``N``
   * - 28
     - ``child_vld``
     - the child pointer is valid (root: the family has a level-0 node)

A RAM word stores only the configured widths: ``nhop`` ``idx_w(CFG.NHOPS)`` bits, ``child``
``idx_w(N_{k+1})`` bits; level 7 stores no child. A read returns the fields zero-extended.

Trie construction rules (software and the testbench's route programmer)
-----------------------------------------------------------------------

For family ``f`` and prefix ``P/len`` (``P`` left-aligned as the key):

1. ``len`` = 0 (default route): ``nh_vld``/``nhop`` of root ``f``.
2. Otherwise the prefix lies at level ``k = (len - 1) div 8``, with ``r = len - 8k`` bits
   (1 to 8) in chunk ``c_k``. The path nodes exist: root ``f`` points to a level-0 node, and
   for each level ``j < k`` the entry ``c_j(P)`` of the path node at level ``j`` has
   ``child_vld`` set and points to the path node at level ``j + 1``.
3. In the level-``k`` path node, the prefix covers the ``2^(8-r)`` entries whose upper ``r``
   bits equal the top ``r`` bits of ``c_k(P)`` (controlled prefix expansion). Each entry of a
   node gets ``nh_vld = 1`` and the next hop of the longest prefix at that level that covers
   it; an entry covered by no prefix of that level has ``nh_vld = 0`` (the lookup keeps the
   best next hop of the upper levels). ``child_vld``/``child`` of an entry are independent
   of its next hop.
4. Limits: IPv4 prefixes are /0 to /32 (levels 0 to 3; level-3 entries of an IPv4 trie have
   ``child_vld = 0``); IPv6 /0 to /64; an MPLS label is a /20 (level 2, 16 entries). A node
   belongs to one family. Every entry of a node is written before the node is linked (RAM
   contents are zero after the init sweep, so a node is all-invalid until written).

Route mix and node pools
------------------------

The configuration gives the prefix counts ``P4 = CFG.IPV4_PREFIXES`` and ``P6 =
CFG.IPV6_PREFIXES``; the pools are computed from them by ``lpm_nodes()`` of ``ita_lpm_pkg``.
The route mix for which the pools are sized (the specification's route mix):

.. list-table:: IPv4 (Edge 4,096, Lab-min 32 prefixes, the default route included)
   :header-rows: 1

   * - lengths
     - share (Edge / Lab-min)
     - level
   * - /0
     - 1 / 1
     - root
   * - /1 to /16
     - 127 / 3
     - 0, 1
   * - /17 to /24
     - 3,072 / 20
     - 2
   * - /25 to /32 (host routes /32 included)
     - 896 / 8
     - 3

.. list-table:: IPv6 (Edge 1,024, Lab-min 8 prefixes, the default route included)
   :header-rows: 1

   * - lengths
     - share (Edge / Lab-min)
     - level
   * - /0
     - 1 / 1
     - root
   * - /1 to /32
     - 31 / 1
     - 0 to 3
   * - /33 to /48
     - 512 / 3
     - 4, 5
   * - /49 to /64
     - 480 / 3
     - 6, 7

MPLS: ``16 * max(1, P6 / 256)`` labels (Edge 64, Lab-min 16), in one 4,096-label block,
16 labels per level-2 node (labels that share their upper 16 bits).

A node at level ``k >= 1`` is needed for every distinct block (the first ``8k`` key bits) that
contains a prefix longer than ``8k`` bits. The route mix states how many such blocks there are
at most (prefixes cluster under a few allocations, as in an enterprise or edge table); the
blocks of a level lie inside the blocks of the level above, and every prefix at level ``k``
lies inside a level-``k`` block:

.. list-table:: blocks per level (the route mix's clustering) and pools
   :header-rows: 1

   * - level
     - IPv4 blocks
     - IPv6 blocks
     - MPLS blocks
     - pool ``N_k`` = blocks + spare (Edge)
     - Lab-min
   * - 0
     - (root node)
     - (root node)
     - (root node)
     - 4 (three families, one spare)
     - 4
   * - 1
     - ``max(1, P4/256)`` = 16
     - ``max(1, P6/256)`` = 4
     - 1
     - 21 + 3 = 24
     - 3 + 1 = 4
   * - 2
     - ``max(2, P4/64)`` = 64
     - ``max(1, P6/256)`` = 4
     - ``max(1, P6/256)`` = 4
     - 72 + 10 = 82
     - 4 + 1 = 5
   * - 3
     - ``max(2, P4/32)`` = 128
     - ``max(1, P6/128)`` = 8
     - 0
     - 136 + 18 = 154
     - 3 + 1 = 4
   * - 4
     - 0
     - ``max(1, P6/128)`` = 8
     - 0
     - 8 + 2 = 10
     - 1 + 1 = 2
   * - 5
     - 0
     - ``max(1, P6/32)`` = 32
     - 0
     - 32 + 5 = 37
     - 1 + 1 = 2
   * - 6
     - 0
     - ``max(2, P6/16)`` = 64
     - 0
     - 64 + 9 = 73
     - 2 + 1 = 3
   * - 7
     - 0
     - ``max(2, P6/16)`` = 64
     - 0
     - 64 + 9 = 73
     - 2 + 1 = 3

Spare nodes per level: ``1 + blocks/8``. An update that changes several entries of one node
builds the new copy in a spare node (rules below); after the commit has drained, the old node
is the spare.

Why these strides: IPv6 /64 in at most 8 levels needs 64 bits in 8 strides, so the average
stride is 8; equal strides of 8 give the smallest node (the memory of a sparse multibit trie is
nodes times node size) and put the common lengths /8, /16, /24, /32, /48, /56, /64 at a
level's last bit, where a prefix takes one entry and no expansion. A larger first stride would
save no level (IPv6 still needs eight) and cost a larger root node per family. The same
strides serve both configurations; only the pools scale. A compressed node (bitmap and
population count) would save memory but needs an adder in front of the next RAM, which the
architecture excludes.

Memory inventory (one ``ita_ram_1p`` per level, one port: lookups, table access and the init
sweep share it by the slot rules below):

.. list-table::
   :header-rows: 1

   * - level
     - Edge words x bits
     - Lab-min words x bits
   * - 0
     - 1,024 x 19
     - 1,024 x 8
   * - 1
     - 6,144 x 21
     - 1,024 x 9
   * - 2
     - 20,992 x 22
     - 1,280 x 8
   * - 3
     - 39,424 x 18
     - 1,024 x 7
   * - 4
     - 2,560 x 20
     - 512 x 7
   * - 5
     - 9,472 x 21
     - 512 x 8
   * - 6
     - 18,688 x 21
     - 768 x 8
   * - 7
     - 18,688 x 13
     - 768 x 5

A word is ``child_vld`` + ``child`` (``idx_w(N_{k+1})`` bits, none at level 7) + ``nh_vld`` +
``nhop`` (``idx_w(CFG.NHOPS)`` bits). Totals: Edge 2,205,440 bits, Lab-min 52,480 bits.

Pipeline and latency
--------------------

Cycle 0 is the cycle of ``i_key.vld``. The root entry of the key's family is selected from the
flops and the level-0 RAM is read at ``{root.child, c_0}`` in cycle 0. In cycle ``k + 1``
(``k`` = 0 to 6) the level-``k`` word arrives; the best next hop is updated and, when its
``child_vld`` is set, the level-``k+1`` RAM is read at ``{child, c_{k+1}}`` in the same cycle
(a RAM read and a small multiplexer per stage). Level 7's word arrives in cycle 8; the result
is registered and leaves in cycle 9: ``LPM_LATENCY`` = 9 (``ita_pkg``). A level is not read
when the lookup's path ended above it (no valid pointer): that slot is idle for table access.
One lookup per cycle, never a stall.

Table access
------------

.. list-table::
   :header-rows: 1

   * - table
     - index
     - access
   * - ``TBL_LPM_NODE`` (0x20)
     - ``{level[19:17], node[16:8], entry[7:0]}``
     - read and write, entry format above
   * - ``TBL_LPM_ROOT`` (0x21)
     - family 0 to 2
     - read and write, entry format above
   * - ``TBL_LPM_STATUS`` (0x22)
     - 0: status; 1 to 8: pool of level ``index - 1``
     - read only

``TBL_LPM_STATUS`` index 0: bit 0 ``drained``, bit 1 ``init_done``, bits 31:16 the count of
node and root writes executed since reset (modulo 65,536). Index 1 to 8: bits 15:0 the node
count ``N_k`` of level ``index - 1``, bits 23:16 the stride (8).

``err`` = 1 (nothing written) for: a node index at or above ``N_level``; a root index above 2;
a status index above 8 or any status write; on a write, ``nhop`` at or above ``CFG.NHOPS``,
``child_vld`` with ``child`` at or above the next level's pool (for a root: ``N_0``), or
``child_vld`` at level 7.

Service: a root or status access is served the cycle after its request (flops). A node access
at level ``k`` is served in the first cycle in which no lookup reads the level-``k`` RAM (no
lookup at that level, or one whose path ended above it). After ``TA_CLAIM_WAIT`` (16) cycles of
waiting the engine raises ``o_ta_stall`` for one cycle (again every 16 cycles while it waits);
the top ORs it into the parser's result hold, which holds the next parse result one cycle; the
empty slot reaches level ``k`` ``k`` cycles later and the access takes it. Every response comes
two cycles after the access is served. Accesses that arrive during the init sweep, root and
status reads included, wait for its end (init_done therefore reads 1).

Ordering: a node write in cycle ``t`` is seen by every lookup that reads that entry after
``t``; a root write in cycle ``t`` by every lookup with its key in a later cycle. A table-access
read of a node returns the entry as it is in its service cycle.

Route updates and commit
------------------------

Each lookup reads at most one entry per level and its root once, each in a fixed cycle, and
the RAM words are written whole, so one entry write is atomic. The update rules keep every
lookup on the complete old or the complete new route set:

1. An entry of a node that no root reaches may be written at any time (building).
2. A reachable entry (or a root) may be written only when that one write is the whole route
   change: the commit. Examples: a child pointer (or root pointer) moved to a subtree built by
   rule 1; ``child_vld`` set to link a new subtree or cleared to remove one; the next hop of a
   prefix that occupies exactly this entry.
3. A change that touches more than one reachable entry (a prefix expanded into several
   entries, a prefix added with a new path) is built as a copy: the changed node is copied into
   an unused node of its level with the changes (its unchanged child pointers point to the same
   children), new deeper nodes are built by rule 1, and the parent entry (or the root) is then
   written once to point to the copy.
4. Nodes that the commit made unreachable are not written until the engine reports drained;
   then they are unused again.

Drained: the engine counts ``LPM_DRAIN`` = ``LPM_LATENCY + 2`` = 11 cycles after each executed
node or root write (the two extra cycles cover the resolver's next-hop read of the last lookup
that could have used the old entry). ``drained`` (status bit 0) is 1 when no node or root write
was executed in the last 11 cycles and none is pending. ``o_irq_drained`` pulses in the cycle in
which ``drained`` returns to 1 after a write. Since table accesses are one at a time, software
that reads ``drained = 1`` after its commit's response knows that every lookup that could have
seen the old pointer has left.

Init sweep
----------

After reset the roots are invalid (flops, reset) and every level RAM is written to zero, all
levels in parallel, one word per cycle; ``o_init_done`` rises after ``max_k(N_k) * 256`` cycles
(Edge 39,424, Lab-min 1,280). A lookup before init is an assertion error; table accesses wait.

Assertions
----------

Fixed latency (a result exactly ``LPM_LATENCY`` cycles after each key, none without one); no
key before init; a result's next hop below ``CFG.NHOPS``; per level: a node access only in a
slot without a lookup read of that level, no lookup during the init sweep, the node pointer of
every lookup read inside the level's pool (table access refuses a child pointer outside the
next level's pool, so a RAM word never holds one), no child read at level 7; one level granted
per cycle to table access; RAM addresses in range (the wrappers).

Checks run
----------

* Verilator ``--lint-only -Wall`` and slang on ``ita_lpm`` in both configurations (Lab-min
  through a wrapper instance) and in the whole design: clean for the engine's files.
* Verible format check on every file of ``rtl/lpm/``.
* A smoke bench (not part of the repository, not a substitute for the unit
  testbench): a route programmer following the construction rules above builds a trie of 15
  prefixes (IPv4 /0, /8, /12, /16, /22 to /25, /32; IPv6 /32, /48, /56, /64; two MPLS labels),
  writes it through table access and checks results against a linear longest-match search of
  the prefix list, in both configurations: (1) 4,000 lookups, one per cycle, with level-2 node
  reads in parallel; (2) 3,000 IPv6 /64 lookups, one per cycle, that read all eight levels,
  with 20 level-7 node reads that could only be served by the slot claim (18 stall requests,
  honoured by the bench; every read returned the written entry); (3) a copy-on-write update
  (a level-2 node copied with a /17 added, the /16's next hop changed, committed by one
  level-1 entry write) under one lookup per cycle: every result matched the old or the new
  route set, results after the drained status only the new one; refused writes (child at
  level 7, node beyond the pool, status write) answered with ``err``. Zero mismatches, also in
  five runs of the Edge-switch build from random initial state (``--x-initial unique``,
  ``+verilator+rand+reset+2``). Not
  covered by it: prefix sets filled to capacity, random tries, reset under traffic, the
  status counter's wrap.
* Yosys (``make elab``) on both shipped configurations with the engine in the top: no latch,
  no loop, no undriven or multiply driven net.
* Not run: synthesis and timing (the unit wrapper ``syn/unit/ita_unit_lpm.sv`` exists, its
  flow entry is not added); the critical path expected is a level's RAM read through the
  child-pointer multiplexer into the next level's address, chip enable and tile decode.
