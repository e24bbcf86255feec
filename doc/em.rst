Exact-match engine (EM)
=======================

The exact-match engine holds the MAC/VLAN table. Every packet gets a destination lookup and a
source lookup in the same cycle, one packet per core cycle sustained, at a fixed latency. The
table is two hash tables of 4-way buckets plus an overflow CAM. Top module ``ita_em``
(``rtl/em/``), parameter ``CFG``.

Files: ``ita_em_pkg.sv`` (widths, hash functions, internal types), ``ita_em.sv`` (top: pipeline
control, init sweep, write and hit-bit arbitration, result select), ``ita_em_table.sv`` (one
hash table, instantiated twice), ``ita_em_cam.sv`` (overflow CAM), ``ita_em_access.sv`` (table
access and maintenance ports).

Function
--------

* Key ``em_key_t`` = {VID, MAC}, 60 bits. Entry ``em_entry_t`` = valid, static, key,
  destination (``em_dest_t``: kind port, group, discard or trap, and an index), 74 bits.
* Hash table 0 and hash table 1: ``CFG.MAC_BUCKETS`` buckets of 4 ways each. Overflow CAM:
  ``CFG.MAC_CAM`` slots in flops, compared in parallel.
* Each lookup searches bucket ``h0(key)`` of table 0, bucket ``h1(key)`` of table 1 and every
  CAM slot. A hit is a valid entry with an equal key. The result is taken from table 0 if it
  hits there, else table 1, else the CAM; within a bucket the lowest way wins, within the CAM
  the lowest slot. Software keeps a key in one place only; the priority only makes a duplicate
  deterministic.
* Result ``em_result_t``: ``hit``, ``dest``, ``is_static``, ``where`` (0 table 0, 1 table 1,
  2 CAM) and ``loc`` (``{bucket, way}`` for a table, the slot for the CAM). A miss returns all
  zero.
* Hit bits: one per entry. A source lookup with ``i_lkp_learn`` that hits sets the hit bit of
  the entry it found (the one in the result). Hit bits are cleared by the init sweep and by a
  maintenance hit-bit write (the aging sweeper, later).

Configurations: Edge-switch 2 x 2,048 buckets x 4 ways + 32 CAM slots (16,416 entries);
Lab-min 2 x 8 x 4 + 4 (68 entries).

Hash functions
--------------

Both hashes are pure XOR trees of the 60 key bits (no adds). ``h_t(key)`` is computed as:

1. The key as a 60-bit vector ``{vid[11:0], mac[47:0]}`` (VID in bits 59:48).
2. The CRC-16 remainder of the key, most significant bit (bit 59) first, initial remainder 0,
   no reflection, no final XOR: for each key bit ``b`` from 59 down to 0,
   ``fb = crc[15] ^ b; crc = (crc << 1) ^ (fb ? POLY : 0)``. Table 0 uses ``POLY = 0x8BB7``
   (the CRC-16/T10-DIF generator, x^16 + x^15 + x^11 + x^9 + x^8 + x^7 + x^5 + x^4 + x^2 + x
   + 1), table 1 uses ``POLY = 0x755B`` (the CRC-16/OPENSAFETY-B generator, x^16 + x^14 +
   x^13 + x^12 + x^10 + x^8 + x^6 + x^4 + x^3 + x + 1).
3. Folded to the bucket index width ``BW = log2(CFG.MAC_BUCKETS)``: bucket bit ``i`` is the XOR
   of remainder bits ``j`` (0 to 15) with ``j mod BW == i``.

Two keys that collide in one table seldom collide in the other, so a full bucket in table 0
still leaves room in table 1 and then the CAM. The polynomials were chosen for these
properties of the folded hashes, computed over GF(2) for both shipped bucket widths (11 and 3
bits): each polynomial has an odd number of terms, so neither has the factor x + 1 (with it,
the parity of the bucket index equals the key's parity in both tables and double collisions
double); each hash maps the 12 VID bits, and the low 12 and 24 MAC bits, onto the full bucket
index (rank 11 and 3), so one MAC present in every VLAN spreads over every bucket; the two
hashes together have rank 12 on the VID bits, so no two keys that differ only in the VID share
a bucket in both tables. ``ita_em_pkg::em_hash`` is the implementation.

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
     - a lookup pair this cycle (never refused; not before ``o_init_done``)
   * - ``i_lkp_dkey``, ``i_lkp_skey`` (``em_key_t``)
     - in
     - destination key {VID, DA}, source key {VID, SA}
   * - ``i_lkp_learn``
     - in
     - a source hit of this lookup sets its hit bit
   * - ``o_res_vld``
     - out
     - results of the lookup presented ``EM_LATENCY`` = 4 cycles earlier
   * - ``o_res_dst``, ``o_res_src`` (``em_result_t``)
     - out
     - destination and source result
   * - ``i_ta_req``, ``o_ta_rsp``
     - in/out
     - table-access bus; EM owns ``TBL_EM_BUCKET0``, ``TBL_EM_BUCKET1``, ``TBL_EM_CAM`` and
       drives ``o_ta_rsp`` to zero outside its response cycle
   * - ``o_ta_stall``
     - out
     - one-cycle request to leave one lookup slot idle (see "Table-access reads"); the top
       routes it (ORed with the resolver's) to the parser input
   * - ``i_mnt_wr_vld``, ``o_mnt_wr_rdy``, ``i_mnt_wr_tbl`` (``em_tbl_e``), ``i_mnt_wr_idx``,
       ``i_mnt_wr_entry``
     - in/out
     - maintenance entry write (learning, aging): table 0, 1 or CAM, index ``{bucket, way}``
       or slot; taken when valid and ready; ready is low during init and in a cycle where a
       table-access write executes
   * - ``i_mnt_rd_vld``, ``o_mnt_rd_rdy``, ``i_mnt_rd_tbl``, ``i_mnt_rd_idx``,
       ``o_mnt_rd_vld``, ``o_mnt_rd_entry``, ``o_mnt_rd_hit``
     - in/out
     - maintenance read of an entry and its hit bit; data two cycles after it is taken; ready
       only in a free read slot not taken by a table-access read
   * - ``i_mnt_hit_vld``, ``o_mnt_hit_rdy``, ``i_mnt_hit_tbl``, ``i_mnt_hit_idx``,
       ``i_mnt_hit_val``
     - in/out
     - maintenance hit-bit write (aging clears, learning may set); ready low during init and
       in a cycle where a lookup sets a hit bit
   * - ``o_init_done``
     - out
     - init sweep finished (stays high until reset)

The maintenance ports are for the learning and aging engines, which are not built yet; until
they exist the top ties their valid inputs low. Their ready signals depend only on internal state.

Pipeline and latency
--------------------

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - H
     - t
     - lookup presented; both hashes of both keys (XOR trees), registered
   * - R
     - t+1
     - read of the bucket in each way RAM: copy 0 at ``h(dkey)``, copy 1 at ``h(skey)``;
       keys registered for the CAM
   * - C
     - t+2
     - RAM data; read-after-write forwarding; 4-way compare per table and lookup; parallel
       CAM compare (against the slots with this cycle's write applied); registered
   * - S
     - t+3
     - CAM lowest-slot select and destination mux; select table 0 / table 1 / CAM; hit-bit
       set of the source entry found; results registered
   * - out
     - t+4
     - ``o_res_vld``, ``o_res_dst``, ``o_res_src``

Latency: ``EM_LATENCY`` = 4 cycles (``ita_pkg``; the resolver aligns to it, and ``ita_em``
checks at elaboration that its pipeline matches). Throughput: one lookup pair per cycle,
never stalled.

RAMs
----

.. list-table::
   :header-rows: 1

   * - array
     - instances
     - width x depth (Edge / Lab)
     - ports and access rate
   * - way RAM (one way of a bucket)
     - 2 tables x 2 copies x 4 ways = 16, ``ita_ram_1r1w``
     - 74 x 2,048 / 74 x 8
     - read: one per lookup (copy 0 also maintenance reads in free slots); write: both copies
       of a table together, at most one entry per cycle
   * - hit-bit RAM
     - 2 (one per table), ``ita_ram_1r1w``
     - 1 x 8,192 / 1 x 32, address ``{bucket, way}``
     - read: maintenance only; write: one per cycle (init, lookup set, maintenance)
   * - CAM slots and CAM hit bits
     - flops
     - 32 x 74 + 32 / 4 x 74 + 4
     - compared every cycle, written at most once per cycle

A bucket is read as one row of four way RAMs at the same address, so a write of one entry
writes only its way RAM and needs no read-modify-write (the RAM macros have no write mask).
The two copies of a table exist because each lookup of a packet needs a read port of its own;
they are always written together.

Ordering and read-after-write forwarding
----------------------------------------

A write is *executed* in the cycle it drives the RAM write ports (or the CAM flops): a
table-access write the cycle after its request pulse (after init), a maintenance write in the
cycle it is taken. The rule:

   A lookup presented in cycle *t* returns the result for the table as it stands after every
   write executed in cycle *t+2* or earlier, and no write executed later.

So a table-access write requested in the same cycle as a lookup of that entry (or the cycle
after) is seen by the lookup; the corner case "a learn or CPU write to the entry being looked
up in the same cycle" of the requirements returns the new entry. How:

* Writes executed at or before cycle *t* are in the RAM when stage R reads it (cycle *t+1*).
* A write executed in cycle *t+1* hits the RAM in the same cycle as the read, which returns
  the old word. Each table keeps that write (bucket, way, entry) in a register, and stage C
  substitutes the entry for the way it wrote if its bucket equals the lookup's bucket.
* A write executed in cycle *t+2* is substituted at stage C directly from the write port,
  after the registered one (the later write wins).
* The CAM compares at stage C against the slots with the cycle's write applied, and stage S
  reads the destination from the slots as they stand after that write: the same state.
* Writes from cycle *t+3* on are not seen: the lookup's result is fixed at stage C.

Hit-bit sets are issued at stage S (cycle *t+3*) for the entry the lookup found, even if a
write has replaced that entry since stage C.

Table access
------------

Tables: ``TBL_EM_BUCKET0`` and ``TBL_EM_BUCKET1``, index = ``{bucket, way}`` (bucket times 4
plus way, below ``4 * CFG.MAC_BUCKETS``); ``TBL_EM_CAM``, index = slot (below
``CFG.MAC_CAM``). Data layout, 128 bits, LSB first:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 9:0
     - ``dest.index`` (port id or group index)
   * - 11:10
     - ``dest.kind`` (0 port, 1 group, 2 discard, 3 trap)
   * - 59:12
     - ``key.mac``
   * - 71:60
     - ``key.vid``
   * - 72
     - ``is_static``
   * - 73
     - ``valid``
   * - 126:74
     - reserved: read 0, ignored on a write
   * - 127
     - hit bit of the entry: returned by a read, ignored on a write

This is ``em_entry_t`` zero-extended, except that a read returns the hit bit in bit 127.

Responses: ``err`` = 1 for an index out of range, or for a write of a valid entry whose
destination the resolver cannot act on (kind port with an index above the CPU port id, kind
group with an index at or above ``CFG.NGROUPS``); nothing is written then. Every response
(write acknowledge, error, read data) comes two cycles after the access is served. A request
that arrives while an older one is held replaces it (the older one is not answered). During
the init sweep requests are held and served after it.

Table-access writes
~~~~~~~~~~~~~~~~~~~

Lookups never use the RAM write ports, so a write executes the cycle after its request. A
table-access write has priority over a maintenance write in that cycle (the maintenance port
sees ready low for one cycle). A table-access write does not change the hit bit.

Table-access reads (decision)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A CAM read is served at once (flops, no port conflict). A bucket read needs the read port of
one copy; it is served from copy 0 (the destination copy) in a cycle where stage R holds no
lookup. The hit-bit RAM is read in the same cycle (its read port is used by nothing else).

If no such cycle comes for 16 cycles (a burst of one packet per cycle), EM raises
``o_ta_stall`` for one cycle, and again after every further 16 cycles while the read waits. The
top routes it to the parser input, which then leaves one cycle without a new frame; the gap
reaches the lookup pipeline some fixed number of cycles later and EM serves the read there.
EM never assumes where the gap lands: it waits for a free slot, so the scheme is correct for
any delay between the stall and the gap. The same request is raised for a maintenance read
that waits 16 cycles.

This was chosen over the alternatives because it adds no RAM: a third, read-only copy of each
table for the CPU would cost 2 x 2,048 x 4 x 74 bits more on Edge, and stealing a read port
while a lookup needs it is not possible at a fixed latency. The cost is one lost input cycle
per 16 cycles of waiting, only while a CPU read waits under a full-rate burst. At the
specification's line rate (64-byte frames, 8 x 25 Gb/s, at most one frame per 1.6 cycles on
average) idle slots come every few cycles, so the stall is rare.

A read (table access or maintenance, bucket or CAM) served in cycle *c* returns the entry and
its hit bit after every write executed before cycle *c*, and none executed in cycle *c* or
later (the RAM reads before it writes; the CAM slots are sampled into a register in cycle
*c*). A table-access read is served in the first cycle after its request with a free slot (a
CAM read: the first cycle after its request).

Init sweep
----------

After reset EM writes zero to every entry index ``{bucket, way}`` of both tables (both
copies) and to its hit bit, one index per cycle, and to CAM slot *i* in cycle *i*; CAM valid
and hit flops are reset. This takes ``max(4 * CFG.MAC_BUCKETS, CFG.MAC_CAM)`` cycles (8,192 on
Edge, 32 on Lab-min), then ``o_init_done`` rises. Lookups and accesses wait for it.

Assertions
----------

In ``ita_em``: no lookup before the init sweep ends; a result exactly ``EM_LATENCY`` cycles
after each lookup and none without one; maintenance hit-bit index in range; no access served
during init. In ``ita_em_access``: at most one write and one read per cycle from the two
requesters; maintenance write and read indices in range and maintenance writes with a valid
destination; a bucket read only in a free slot. In ``ita_em_table``: maintenance reads only in
a free slot, with matching bucket and hit-bit addresses. In ``ita_em_cam``: the lowest-slot
select is one-hot; a hit-bit set only with a source match; slot indices in range. The RAM
wrappers check their addresses.

Checks run
----------

* Verilator ``--lint-only -Wall`` and slang on ``ita_em`` in both configurations (Lab-min
  through a wrapper instance): clean.
* Yosys ``read_slang --ignore-assertions``, ``hierarchy``, ``proc``, latch select,
  ``flatten``, ``check -assert`` on both configurations: no latch, no problem. Yosys'
  ``read_slang`` rejects the ``|->`` properties (also those of the common RAM wrappers), so the
  assertions are ignored for this structural check; the simulation runs them.
* Verible format check on every file.
* The designer's debug bench (not part of the repository): random lookups over a small key set
  (90 % of cycles, with idle stretches), table-access writes and reads in random cycles,
  honouring ``o_ta_stall`` by one idle cycle, and optionally random maintenance writes, reads
  and hit-bit writes, against a model of the ordering rules above; both configurations,
  30,000 to 40,000 cycles, four seeds: every lookup result, read, hit bit and maintenance read
  matched. Removing either forwarding path, or the CAM's write-applied compare, made it fail.
* The unit testbench of EM is written separately from this chapter; its runs and results are
  in the test plan's exact-match chapter.

Known limitations
-----------------

* No learning, learn queue or aging sweeper yet; the maintenance ports
  are their attachment points. The learn engine's re-check of a key will need either the
  source result of the packet that caused the learn event (it carries ``where`` and ``loc``)
  plus maintenance reads of the two candidate buckets, or a CAM key search that this release
  does not have.
* A maintenance hit-bit write waits while lookups set hit bits every cycle (ready low); at
  line rate such cycles are at most about six in ten, but a long full-rate burst delays it.
* A table-access write leaves the hit bit of the replaced entry as it was.
