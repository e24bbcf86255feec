Exact-match engine (EM)
=======================

The sections Learning, Learn-notify mode, Aging, Configuration table, Maintenance slots and
their ordering, and Events and interrupts define behaviour that the RTL builds in this
release; the section "Checks run" says what has been run on it.

The exact-match engine holds the MAC/VLAN table. Every packet gets a destination lookup and a
source lookup in the same cycle, one packet per core cycle sustained, at a fixed latency. The
table is two hash tables of 4-way buckets plus an overflow CAM. The engine learns source
addresses in hardware through a learn queue (or hands the queue to the CPU in learn-notify
mode) and removes idle dynamic entries with an aging sweeper. Top module ``ita_em``
(``rtl/em/``), parameter ``CFG``.

Files: ``ita_em_pkg.sv`` (widths, hash functions, internal types, configuration and learn
queue layouts), ``ita_em.sv`` (top: lookup pipeline control, init sweep, write and hit-bit
arbitration, result select), ``ita_em_table.sv`` (one hash table, instantiated twice:
hashes, forwarding, compare, hit bits), ``ita_em_store.sv`` (the entry storage of one hash
table and its bucket reads, see "Entry storage"), ``ita_em_cam.sv`` (overflow CAM), ``ita_em_access.sv`` (table access, configuration table,
learn-queue reads, slot claims), ``ita_em_learn.sv`` (learn events, rate limit, learn queue,
notify interrupt), ``ita_em_mnt.sv`` (maintenance slots: learn engine, aging sweeper,
their decisions, writes and events).

Function
--------

* Key ``em_key_t`` = {VID, MAC}, 60 bits. Entry ``em_entry_t`` = valid, static, mirror,
  copy-to-CPU, key, destination (``em_dest_t``: kind port, group, discard or trap, and an
  index), 76 bits. The tables and the CAM store an entry in ``stored_entry_w(CFG)`` bits
  (``ita_em_pkg``): of ``dest.index`` only the ``dest_idx_w(CFG)`` low bits that a port id
  up to the CPU port or a group index below ``CFG.NGROUPS`` needs (Edge-switch 10, so the
  whole 76 bits; Lab-min 3, 69 bits). Every destination the resolver can act on fits; the
  index bits above are not stored and read 0 (on a lookup result and a table-access read).
* Hash table 0 and hash table 1: ``CFG.MAC_BUCKETS`` buckets of 4 ways each. Overflow CAM:
  ``CFG.MAC_CAM`` slots in flops, compared in parallel.
* Each lookup searches bucket ``h0(key)`` of table 0, bucket ``h1(key)`` of table 1 and every
  CAM slot. A hit is a valid entry with an equal key. The result is taken from table 0 if it
  hits there, else table 1, else the CAM; within a bucket the lowest way wins, within the CAM
  the lowest slot. Software keeps a key in one place only (the learn engine never creates a
  second entry for a key); the priority only makes a duplicate deterministic.
* Result ``em_result_t``: ``hit``, ``dest``, ``is_static``, ``mirror``, ``copy_cpu`` (the
  entry's flags, stored as written and returned unchanged; the resolver acts on those of the
  destination result), ``where`` (0 table 0, 1 table 1, 2 CAM) and ``loc`` (``{bucket, way}``
  for a table, the slot for the CAM). A miss returns all zero.
* Hit bits: one per entry. A source lookup with ``i_lkp_learn`` that hits sets the hit bit of
  the entry it found (the one in the result). A learn insert or move sets the hit bit of the
  entry it writes; the aging sweeper clears set hit bits. The init sweep clears them all. A
  table-access write leaves the hit bit as it was.

Configurations: Edge-switch 2 x 2,048 buckets x 4 ways + 32 CAM slots (16,416 entries), learn
queue of 32 entries; Lab-min 2 x 8 x 4 + 4 (68 entries), learn queue of 8 entries. The learn
queue depth is ``ita_em_pkg::lq_depth(CFG)``: 32 for a table of at least 1,024 hash entries,
else 8.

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
     - learning enabled for this frame (the resolver folds the VLAN's and the ingress port's
       learn enables): a source hit sets its hit bit, and a source miss or move makes a
       learn event
   * - ``i_lkp_port`` (``port_t``)
     - in
     - ingress port of the frame, valid with ``i_lkp_vld``; the port a learned entry points to
   * - ``o_res_vld``
     - out
     - results of the lookup presented ``EM_LATENCY`` = 4 cycles earlier
   * - ``o_res_dst``, ``o_res_src`` (``em_result_t``)
     - out
     - destination and source result
   * - ``i_ta_req``, ``o_ta_rsp``
     - in/out
     - table-access bus; EM owns ``TBL_EM_BUCKET0``, ``TBL_EM_BUCKET1``, ``TBL_EM_CAM``,
       ``TBL_EM_LEARNQ``, ``TBL_EM_CFG`` and drives ``o_ta_rsp`` to zero outside its response
       cycle
   * - ``o_ta_stall``
     - out
     - one-cycle request to leave one lookup slot idle (a table-access read or a maintenance
       slot that waited ``TA_CLAIM_WAIT`` cycles); the top routes it (ORed with the
       resolver's) to the parser input
   * - ``o_evt_em`` (``cnt_evt_t``)
     - out
     - maintenance events, at most one per cycle, ``idx`` = ``em_evt_e``, ``bytes`` = 0; the
       top connects it to ``evt.em``
   * - ``o_irq_learn_fail``, ``o_irq_learn_ntf``, ``o_irq_age_out``
     - out
     - interrupt event pulses for ``IRQ_EM_LEARN_FAIL``, ``IRQ_EM_LEARN_NTF``,
       ``IRQ_EM_AGE_OUT``
   * - ``o_init_done``
     - out
     - init sweep finished (stays high until reset)

``ita_em`` has no maintenance ports: the learn engine and the aging sweeper sit inside it and
use the lookup pipeline itself (see "Maintenance slots and their ordering").

Pipeline and latency
--------------------

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - H
     - t
     - lookup presented, or a maintenance slot issued in a cycle without a lookup; both
       hashes of both keys (XOR trees), registered (Edge-switch: registered as the read enable
       and address of each RAM bank); an aging slot's bucket replaces the hash
   * - R
     - t+1
     - bucket read of each lane (lane 0 at ``h(dkey)`` or the maintenance slot's bucket,
       lane 1 at ``h(skey)``): Edge-switch the RAM banks are read, Lab-min the one-hot bucket
       select of each lane is registered; read of the hit word that holds the bucket (the
       source bucket for a lookup, lane 0's for a maintenance slot); keys registered for the
       CAM
   * - C
     - t+2
     - bucket data (Edge-switch: one-hot select of the bank read; Lab-min: one-hot select of
       the bucket from the flops); read-after-write forwarding of entries and hit words;
       4-way compare per table and lookup; first free way per table; parallel CAM compare and
       first free slot (against the slots with this cycle's write applied); registered
   * - S
     - t+3
     - CAM lowest-slot select and destination mux; select table 0 / table 1 / CAM; hit-bit
       set of the source entry found; learn event of the source result; decision of a
       maintenance slot and its hit-bit write; results registered
   * - out
     - t+4
     - ``o_res_vld``, ``o_res_dst``, ``o_res_src``; learn event into the learn queue;
       entry write of a maintenance slot
   * - event
     - t+5
     - ``o_evt_em`` and the interrupt pulses of the slot presented in cycle t

Latency: ``EM_LATENCY`` = 4 cycles (``ita_pkg``; the resolver aligns to it, and ``ita_em``
checks at elaboration that its pipeline matches). Throughput: one lookup pair per cycle,
never stalled. Every cycle's slot is a lookup, a maintenance slot or empty; a slot yields at
most one event, five cycles after it was presented, so events never collide.

Learning
--------

A lookup makes a *learn event* at stage S when all of these hold:

* ``i_lkp_learn`` is set and the learn mode (``TBL_EM_CFG.LEARN_MODE``) is hardware or
  notify;
* the source MAC address is a unicast address (bit 40 of ``mac_t``, the group bit of its first
  octet, is 0);
* the source result is a miss (a *new* event), or a hit on a dynamic entry whose destination
  is not {kind port, index ``i_lkp_port``} (a *move* event). A hit on a static entry, or on a
  dynamic entry that already points to the ingress port, makes no event.

The event {key = source key, port = ``i_lkp_port``, move flag} enters the learn queue in
cycle t+4 unless it is dropped there:

* Rate limit: after an event is admitted, the next one is admitted only ``LEARN_GAP`` cycles
  later or more (``LEARN_GAP`` = 0: no limit). The gap counter is loaded with ``LEARN_GAP``
  in the cycle of an admission and counts down by one per cycle; an event is admitted when it
  is zero.
* Queue full: ``lq_depth(CFG)`` entries are held.

A dropped event (rate limit or full queue) is counted as ``EMEV_LEARN_QFULL``. The queue never
stalls a lookup. Events are admitted in lookup order; the queue is first in, first out.

Learn queue entry (also the ``TBL_EM_LEARNQ`` read data, 128 bits, LSB first):

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 47:0
     - ``mac`` (source MAC address)
   * - 59:48
     - ``vid``
   * - 63:60
     - ``port`` (ingress port, ``port_t``)
   * - 64
     - ``move``: the source hit a dynamic entry of another destination (else: a miss)
   * - 65
     - ``valid``: an entry was popped by this read (0: the queue was empty, bits 64:0 are 0)
   * - 71:66
     - reserved, 0
   * - 79:72
     - ``fill``: entries in the queue before this read
   * - 127:80
     - reserved, 0

Learn engine (hardware mode, ``LEARN_MODE`` = 1): it takes the head of the learn queue into a
maintenance slot (popping it in the slot's cycle H). The slot re-checks the key with the
lookup pipeline itself (lane 0 of both tables at ``h0(key)`` and ``h1(key)``, and the
CAM), with the same forwarding as a lookup, and decides at stage S:

1. The key is found (same priority as a lookup):

   * static entry: no write, ``EMEV_LEARN_DUP`` (static entries never move);
   * dynamic entry with destination {port, ``port``}: no write, ``EMEV_LEARN_DUP``;
   * dynamic entry with another destination: the entry is rewritten in place with
     destination {kind port, index ``port``}, its other fields (mirror, copy-to-CPU) kept;
     hit bit set; ``EMEV_LEARN_MOVE``.

2. The key is not found: the new entry {valid, dynamic, mirror 0, copy-to-CPU 0, key,
   destination {port, ``port``}} is written to the first (lowest) invalid way of bucket
   ``h0(key)`` of table 0, else of bucket ``h1(key)`` of table 1, else to the lowest invalid
   CAM slot, with its hit bit set; ``EMEV_LEARN_INSERT``. With no invalid way or slot:
   no write, ``EMEV_LEARN_FAIL`` and the ``IRQ_EM_LEARN_FAIL`` pulse.

The queue entry's move flag is informative only: the re-check decides. Because a slot sees
every write executed before its stage C, including the write of the slot before it (see
"Maintenance slots and their ordering"), two events for one key never create two entries: the
second finds the first's entry (``EMEV_LEARN_DUP``, or ``EMEV_LEARN_MOVE`` when the ports
differ).

In the off mode (``LEARN_MODE`` = 0) no event is admitted and the learn engine takes nothing
from the queue; entries already queued stay until the mode is hardware again or the CPU reads
them.

Learn rate (specified): the learn engine takes one queue entry per maintenance slot, and a
maintenance slot can be issued every second cycle (one learn per 2 cycles, 312.5 million per
second at 625 MHz) while lookups leave idle slots. Under a lookup in every cycle, a waiting
slot claims one after ``TA_CLAIM_WAIT`` = 16 cycles (see "Slot claims"), so the engine
sustains at least one learn per 32 cycles (19.5 million per second at 625 MHz) under any
lookup load, provided that the parser turns a claim into an idle slot within 16 cycles, that
no table-access read waits at the same time, and that no aging visit is due (with both due,
they alternate, and each gets at least one slot per 64 cycles). Justification: at the
specification's line rate of 64-byte frames an idle slot comes on average every 2.7 cycles,
so the engine learns faster than one per 32 cycles there; the whole Edge-switch table
(16,416 entries) is learned in under 1 ms at the guaranteed rate, far below any aging time
that software sets (seconds), and the rate limit ``LEARN_GAP`` lets software hold the event
rate below it. These figures come from the pipeline's structure; ``make test TB=em``, run
``learn``, measures them (see "Checks run").

Learn-notify mode
-----------------

With ``LEARN_MODE`` = 2 the events are queued as above but the learn engine does not take
them: the CPU reads them through table access. A read of ``TBL_EM_LEARNQ`` (index 0) pops the
head entry and returns it (layout above); a read of an empty queue returns ``valid`` = 0 and
pops nothing. A read is served in the first cycle after its request (no lookup slot is
needed). A write to ``TBL_EM_LEARNQ``, or an index other than 0, is answered with ``err``.

Notify interrupt: in notify mode, when an event is admitted in a cycle after which the
queue's fill (with a pop of the same cycle taken into account) equals ``NTF_LEVEL`` (not 0),
``o_irq_learn_ntf`` (``IRQ_EM_LEARN_NTF``) pulses once, in the cycle after the admission.
``NTF_LEVEL`` = 0 never pulses; a level above the queue depth never pulses. Software reads the queue until
``valid`` = 0 and then clears the status bit (CTL's write-one-to-clear); an event that reaches
the level again pulses again.

A CPU read of ``TBL_EM_LEARNQ`` in hardware mode pops the head just the same; the entry
popped is not learned. While a table access of EM is held (a learn-queue read included), the
learn engine issues no slot, so the two never pop in one cycle.

Aging
-----

The aging sweeper visits one entry per visit, in the order table 0 entries ``{bucket,
way}`` 0 to ``4 * CFG.MAC_BUCKETS - 1``, table 1 entries likewise, CAM slots 0 to
``CFG.MAC_CAM - 1``, then again from table 0 entry 0 (one *sweep*; ``AGE_SWEEPS`` counts
completed sweeps). A visit is due ``AGE_PERIOD`` cycles after the previous visit was issued
(``AGE_PERIOD`` 0 or 1: every cycle), only while ``AGE_EN`` is set; clearing ``AGE_EN`` stops
the sweeper at its position and setting it again resumes there. The visit timer is loaded with
``AGE_PERIOD`` when a visit is issued and runs down whether ``AGE_EN`` is set or not, so a new
``AGE_PERIOD`` applies from the next visit on, and the first visit after ``AGE_EN`` is set is
due at once when the timer has run out (always after reset). A due visit takes a
maintenance slot. At its stage S:

* invalid entry: nothing;
* valid entry with its hit bit set: the hit bit is cleared (static entries included);
* valid dynamic entry with its hit bit clear: the entry is removed (written all zero),
  ``EMEV_AGE_OUT``, and with ``AGE_NTF_EN`` the ``IRQ_EM_AGE_OUT`` pulse;
* valid static entry with its hit bit clear: nothing. Static entries never age.

The hit bit that a visit sees includes every hit-bit write issued before its stage C (by
lookups up to cycle t+2 of a visit presented in cycle t); a lookup hit in a later cycle of
the visit's flight sets the bit after the visit's decision (the entry survives a clear, or is
removed by a removal decided before the hit and relearned by the next source miss).

Aging time: a dynamic entry that no source lookup hits is removed between one and two sweep
times after its last hit or learn, where a sweep time is ``(8 * CFG.MAC_BUCKETS +
CFG.MAC_CAM) * AGE_PERIOD`` cycles, plus the waits of due visits for a slot. On Edge-switch an
aging time of 300 s at 625 MHz needs ``AGE_PERIOD`` of about 11.4 million per sweep of 16,416
entries.

Configuration table
-------------------

``TBL_EM_CFG`` (0x14), index 0, 128 bits, LSB first; every field resets to 0 (learning off,
aging off). Any other index is answered with ``err``. A write takes effect in the cycle it
executes (the cycle after its request) and answers two cycles later; read-only fields are
ignored on a write; a write of ``LEARN_MODE`` = 3 is answered with ``err`` and changes
nothing.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 1:0
     - ``LEARN_MODE``
     - 0 off, 1 hardware learning, 2 learn-notify, 3 reserved (write refused)
   * - 2
     - ``AGE_EN``
     - aging sweeper runs
   * - 3
     - ``AGE_NTF_EN``
     - each age-out pulses ``IRQ_EM_AGE_OUT``
   * - 15:4
     - reserved
     - read 0
   * - 31:16
     - ``LEARN_GAP``
     - rate limit: cycles from one admitted learn event to the next (0: no limit)
   * - 63:32
     - ``AGE_PERIOD``
     - cycles from one aging visit to the next
   * - 71:64
     - ``NTF_LEVEL``
     - learn-queue fill that pulses ``IRQ_EM_LEARN_NTF`` in notify mode (0: never)
   * - 95:72
     - reserved
     - read 0
   * - 103:96
     - ``LQ_FILL``
     - read only: entries in the learn queue
   * - 111:104
     - reserved
     - read 0
   * - 127:112
     - ``AGE_SWEEPS``
     - read only: completed sweeps, modulo 65,536 (reset to 0)

Maintenance slots and their ordering
------------------------------------

A *maintenance slot* (a learn re-check or an aging visit) enters the lookup pipeline at stage
H in a cycle t without a lookup, when all of these hold: the init sweep is done; no
maintenance slot was issued in cycle t-1; no table-access request to one of EM's tables is held
in cycle t (so a held entry write, a waiting bucket read and a learn-queue read, which pops the
queue, always go first). With a learn entry and a due aging visit both waiting, they alternate
(the one not served last goes first).

A waiting learn entry or aging visit that is not issued in a cycle is simply issued in a later
one: the learn entry stays at the head of the queue, the aging visit stays due.

A maintenance slot presented in cycle t reads the table as it stands after every write
executed in cycle t+2 or earlier (the same rule as a lookup), decides at stage S (t+3),
writes its hit bit in cycle t+3 and its entry in cycle t+4. Its decision and its write are one
atomic read-modify-write because:

* no other entry write executes in cycle t+3 or t+4: a table-access write is held while a
  maintenance slot is at stage S or in its write cycle (it executes in the first cycle after
  its request without one; since no slot is issued while a table access of EM is held, it
  waits at most four cycles, for the two slots issued before it arrived), and the next
  maintenance slot comes no earlier than t+2, so its write is at t+6 or later;
* no lookup sets a hit bit in cycle t+3 (that cycle's stage S holds the maintenance slot);
* the next maintenance slot (presented at t+2 or later) sees the write of cycle t+4 at its
  stage C by forwarding.

A write is *executed* in the cycle it drives the RAM write ports (or the CAM flops): a
table-access write the cycle after its request pulse (after init) when no maintenance slot is
at stage S or in its write cycle, else the first cycle after without one; a maintenance
slot's entry write four cycles after the slot was presented.

Read-after-write forwarding
---------------------------

   A lookup (or maintenance slot) presented in cycle *t* returns the result for the table as
   it stands after every write executed in cycle *t+2* or earlier, and no write executed
   later.

So a table-access write requested in the same cycle as a lookup of that entry (or the cycle
after), or a learn insert executed up to cycle t+2, is seen by the lookup; the corner case "a
learn or CPU write to the entry being looked up in the same cycle" of the requirements returns
the new entry. The forwarding window, the writes that the storage does not hold yet when
stage C (cycle *t+2*) compares, depends on the storage (see "Entry storage"):

.. list-table::
   :header-rows: 1

   * - storage
     - holds at stage C the writes executed
     - forwarded at stage C
   * - flops (Lab-min)
     - up to *t+1* (a write updates the flops at the end of its cycle)
     - the write of *t+2*, from the write port
   * - RAM banks (Edge-switch)
     - up to *t-1* (a write reaches the banks the cycle after it executes; the banks are read
       at stage R, *t+1*, and a read returns the word as it was before the same cycle's
       write)
     - the writes of *t* and *t+1*, from two registers, and of *t+2*, from the write port

How:

* Each table keeps the writes of the window that precede stage C's cycle (bucket, way,
  entry) in ``store_fwd_regs(CFG)`` registers (``ita_em_pkg``: 0 or 2), and stage C
  substitutes a write's entry for the way it wrote if its bucket equals the lookup's bucket.
* The write executed in cycle *t+2* is substituted at stage C directly from the write port,
  after the registered ones (the later write wins).
* A substitution replaces what the compare uses, not the stored word: the written entry's key
  is compared with the lookup's key once per write and lookup, and that match and the
  written entry's valid, static, mirror, copy-to-CPU and destination fields take the place
  of the way's own (the CAM likewise compares the written key once and gives that match to
  the slot written). The result is the same as substituting the whole entry.
* The CAM compares at stage C against the slots with the cycle's write applied, and stage S
  reads the destination from the slots as they stand after that write: the same state.
* Writes from cycle *t+3* on are not seen: the lookup's result is fixed at stage C.

Hit bits are kept in words of ``HWW`` entries (whole buckets; see "RAMs"), and a hit-bit write
is a read-modify-write of its word: every lookup and every maintenance slot reads the word of
its bucket at stage R (a lookup: the word of its source bucket in each table; a slot: the word
of its lane-0 bucket), stage C replaces it by the word written in cycle t+1 (registered) and
in cycle t+2 (from the write port) to the same word, and stage S writes it back with the one
bit changed: a lookup's source-hit set, or the slot's hit-bit write. Stage S holds one lookup
or one slot, so only it writes a hit word in its cycle, and no bit write is lost. An aging
visit takes its entry's hit bit from the word as forwarded at stage C.

Hit-bit sets are issued at stage S (cycle *t+3*) for the entry the lookup found, even if a
write has replaced that entry since stage C. Hit-bit write priority per table in one cycle:
init sweep, then a lookup's set, then a maintenance slot's write (which never meets a
lookup's set, see above).

Slot claims
-----------

A table-access bucket read, or a maintenance slot (a non-empty learn queue in hardware mode,
or a due aging visit), that waits ``TA_CLAIM_WAIT`` = 16 cycles for an idle slot raises
``o_ta_stall`` for one cycle, and again after every further 16 cycles while it waits. The top
routes it to the parser input, which then leaves one cycle without a new frame; the gap
reaches the lookup pipeline some fixed number of cycles later and EM uses it there. EM never
assumes where the gap lands: it waits for a free slot, so the scheme is correct for any delay
between the stall and the gap. A waiting table-access read has priority over a maintenance
slot for an idle slot.

Events and interrupts
---------------------

``o_evt_em`` carries one ``em_evt_e`` per event (``vld``, ``idx``, ``bytes`` = 0), five cycles
after the slot that made it:

.. list-table::
   :header-rows: 1

   * - event
     - made by
   * - ``EMEV_LEARN_INSERT``
     - a learn re-check that inserted a new dynamic entry
   * - ``EMEV_LEARN_MOVE``
     - a learn re-check that rewrote the port of a dynamic entry
   * - ``EMEV_LEARN_FAIL``
     - a learn re-check with no free way in either bucket nor a free CAM slot (also
       ``IRQ_EM_LEARN_FAIL``)
   * - ``EMEV_LEARN_QFULL``
     - a learn event dropped by the rate limit or a full learn queue
   * - ``EMEV_LEARN_DUP``
     - a learn re-check that found its key with nothing to change (static, or same port)
   * - ``EMEV_AGE_OUT``
     - an aging visit that removed a dynamic entry (also ``IRQ_EM_AGE_OUT`` with
       ``AGE_NTF_EN``)

``IRQ_EM_LEARN_NTF`` pulses as described in "Learn-notify mode". Interrupt pulses come in the
same cycle as the event they belong to (the notify pulse: the cycle after the admission).

Entry storage
-------------

Each hash table keeps its entries in ``ita_em_store``, organized by the size of the table
(``ita_em_pkg::store_in_flops``: at most 4,096 stored bits, the size below which the RAM
wrappers build flops anyway). An entry is stored in ``stored_entry_w(CFG)`` bits: the
destination word (kind and stored index, ``stored_dest_w``: Edge-switch 12 bits, Lab-min 5) in
the low bits and the key word above it (valid, static, mirror, copy-to-CPU, key: 64 bits).
Lane 0 serves the destination lookup, maintenance slots and table-access reads; lane 1 the
source lookup.

* Flops (Lab-min, 8 buckets x 4 ways x 69 bits per table): one copy per table, written at
  most one entry per cycle at the end of the cycle the write executes in. Both lanes read
  it at stage C through one-hot AND-OR multiplexers of whole buckets; the one-hot bucket
  select of each lane is registered at stage R (lane 0: the lookup's or slot's bucket, or in
  a cycle without either the bucket of a table-access read firing then). No read register
  and no forwarding register: the flops hold every write up to the cycle before stage C.
* RAM banks (Edge-switch, 2,048 buckets): one copy per lane, the copies written together.
  Per way a key-word RAM in banks of ``key_bank_d`` = 128 buckets (64 x 128, one
  register-file tile of 128 words x 64 bits, every bit used) and a destination-word RAM in
  banks of ``dest_bank_d`` = 512 buckets (12 x 512, which the RAM map packs four words to a
  row into one such tile): 16 + 4 banks of 4 ways per lane, 80 tiles per lane and table, where
  one 76-bit way RAM of 2,048 words took 32 tiles (76 of each 128 row bits used). The read
  enable and row of each bank are registered at stage H next to the bank (one-hot over a
  lane's banks; a bank's address register loads only when that bank is read); a lane reads
  one key bank and one destination bank per lookup. In a cycle without a lookup or slot at
  stage H, lane 0 reads the bucket of a table-access read that may fire in the next cycle.
  A write's enable (per bank and way), row (per bank) and data (one register per table)
  are registered in the cycle it executes and reach the banks in the next cycle. At stage
  C each lane selects the data of the bank it read by a one-hot AND-OR multiplexer whose
  select is registered at stage R.

A write of one entry writes only its way's RAMs (or flops) and needs no read-modify-write (the
RAM wrapper has no write mask). The two RAM copies of a table exist because each lookup of a
packet needs a read port of its own; the flops of Lab-min are one copy with a multiplexer per
lane.

RAMs
----

.. list-table::
   :header-rows: 1

   * - array
     - instances
     - width x depth (Edge / Lab)
     - ports and access rate
   * - key-word bank (one way of 128 buckets), Edge-switch
     - 2 tables x 2 lanes x 16 banks x 4 ways = 256, ``ita_ram_1r1w``
     - 64 x 128
     - read: one per lookup of its lane whose bucket is in the bank (lane 0 also maintenance
       slots and table-access reads in free slots); write: both lanes' banks together, at
       most one entry per cycle and table
   * - destination-word bank (one way of 512 buckets), Edge-switch
     - 2 tables x 2 lanes x 4 banks x 4 ways = 64, ``ita_ram_1r1w``
     - 12 x 512
     - as the key-word banks
   * - entry flops, Lab-min
     - 2 (one per table), flops in ``ita_em_store``
     - 8 buckets x 4 ways x 69
     - read: by both lanes at stage C in every cycle (one-hot multiplexers); write: at most
       one entry per cycle
   * - hit-bit RAM (``HWW`` hit bits of whole buckets per word, bit = entry index ``{bucket,
       way}`` modulo ``HWW``)
     - 2 (one per table), ``ita_ram_1r1w``
     - 32 x 256 / 16 x 2 (``HWW`` = 32 for at least 64 entries per table, else half the
       entries)
     - read: one word per lookup or slot at stage R, table-access reads in free slots; write:
       one word per cycle (init clears, read-modify-write of a lookup's set or a slot's
       write at stage S)
   * - CAM slots and CAM hit bits
     - flops
     - 32 x 76 + 32 / 4 x 69 + 4
     - compared every cycle, written at most once per cycle
   * - learn queue
     - flops, ``ita_sync_fifo``
     - 65 x 32 / 65 x 8
     - one push and one pop per cycle

On Edge-switch the RAM map builds each key-word bank from one ``fakeregfile_128x64``, each
destination-word bank from one (packed four words to a row) and each hit-bit RAM from one
(packed two words to a row): 322 tiles, where the way RAMs of one 76 x 2,048 array per way and
copy took 512 (514 with the hit bits). The figures of the synthesis are in the implementation
chapter.

Table access
------------

Tables: ``TBL_EM_BUCKET0`` and ``TBL_EM_BUCKET1``, index = ``{bucket, way}`` (bucket times 4
plus way, below ``4 * CFG.MAC_BUCKETS``); ``TBL_EM_CAM``, index = slot (below
``CFG.MAC_CAM``); ``TBL_EM_LEARNQ`` and ``TBL_EM_CFG`` as above. Entry data layout, 128 bits,
LSB first:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 9:0
     - ``dest.index`` (port id or group index); only its ``dest_idx_w(CFG)`` low bits are
       stored (Lab-min: bits 2:0), the bits above are ignored on a write and read 0
   * - 11:10
     - ``dest.kind`` (0 port, 1 group, 2 discard, 3 trap)
   * - 59:12
     - ``key.mac``
   * - 71:60
     - ``key.vid``
   * - 72
     - ``copy_cpu``
   * - 73
     - ``mirror``
   * - 74
     - ``is_static``
   * - 75
     - ``valid``
   * - 126:76
     - reserved: read 0, ignored on a write
   * - 127
     - hit bit of the entry: returned by a read, ignored on a write

This is ``em_entry_t`` zero-extended, except that a read returns the hit bit in bit 127.

Responses: ``err`` = 1 for an index out of range, for a write of a valid entry whose
destination the resolver cannot act on (kind port with an index above the CPU port id, kind
group with an index at or above ``CFG.NGROUPS``), for a write to ``TBL_EM_LEARNQ`` and for a
``TBL_EM_CFG`` write of ``LEARN_MODE`` = 3; nothing is written then. Every response (write
acknowledge, error, read data) comes two cycles after the access is served. A request that
arrives while an older one is held replaces it (the older one is not answered). During the
init sweep requests are held and served after it.

Table-access writes
~~~~~~~~~~~~~~~~~~~

Lookups never use the RAM write ports, so an entry write executes the cycle after its request
unless a maintenance slot is at stage S or in its write cycle (see above); it then waits, at
most four cycles. A table-access write does not change the hit bit. A ``TBL_EM_CFG`` write
executes the cycle after its request.

Table-access reads
~~~~~~~~~~~~~~~~~~

A CAM read, a ``TBL_EM_CFG`` read and a ``TBL_EM_LEARNQ`` read are served at once (flops, no
port conflict). A bucket read needs lane 0 of its table; it is served in a cycle where stage R
holds no lookup and no maintenance slot and no maintenance slot's entry write executes. The
hit-bit RAM is read in the same cycle (its read port is used by nothing else in such a
cycle). A bucket read that waits claims a slot as described in "Slot claims".

This was chosen over the alternatives because it adds no RAM: a third, read-only copy of each
table for the CPU would cost 2 x 2,048 x 4 x 76 bits more on Edge, and stealing a read port
while a lookup needs it is not possible at a fixed latency. The cost is one lost input cycle
per 16 cycles of waiting, only while a CPU read waits under a full-rate burst.

A read (bucket or CAM) served in cycle *c* returns the entry and its hit bit after every write
executed before cycle *c*, and none executed in cycle *c* or later. How: no entry write
executes in cycle *c* (the access engine holds only the read, and a maintenance write in *c*
makes the read wait a cycle); lane 0 delivers the bucket in cycle *c+1*, from the flops as
they stand then (Lab-min), or from the RAM banks, read in cycle *c* at the address
registered in cycle *c-1*, with the write executed in *c-1* substituted from the table's
forwarding register (Edge-switch; the banks hold the writes up to *c-2*); the hit word is read
in cycle *c* (the RAM reads before it writes); the CAM slots are sampled into a register in
cycle *c*. A table-access read is served in the first cycle after its request with a free
slot and no maintenance entry write (a CAM read: the first cycle after its request).

Init sweep
----------

After reset EM writes zero to every entry index ``{bucket, way}`` of both tables (every
copy) and to its hit bit, one index per cycle, and to CAM slot *i* in cycle *i*; CAM valid
and hit flops, the learn queue, the configuration table and the sweeper's position are reset.
This takes ``max(4 * CFG.MAC_BUCKETS, CFG.MAC_CAM)`` cycles (8,192 on Edge, 32 on Lab-min),
then ``o_init_done`` rises. Lookups, accesses and maintenance slots wait for it.

Assertions
----------

In ``ita_em``: no lookup before the init sweep ends; a result exactly ``EM_LATENCY`` cycles
after each lookup and none without one; never a lookup and a maintenance slot in one stage;
never a lookup's hit-bit set and a slot's hit-bit write in one cycle; no access or slot during
init. In ``ita_em_access``: at most one entry write per cycle; no table-access entry write
while a slot is at stage S or writing; a slot's entry write only in that window; a bucket read
only in a free slot and without a maintenance entry write. In ``ita_em_table``: table-access
reads of lane 0 only in a free slot and a cycle without an entry write, with matching bucket
and hit-bit addresses; aging-visit reads only inside a pipeline slot; a
valid port or group entry written with its whole index (no stored bit lost). In
``ita_em_cam``: the lowest-slot select is one-hot; a hit-bit set only with a source match; a
lookup set and a slot's hit-bit write never together; slot indices in range; a valid port or
group entry written with its whole index. In ``ita_em_store`` (RAM banks): per lane at most
one key bank and one destination bank read, and at most one way of one bank written, per
cycle. In ``ita_em_learn``: no pop of an empty queue; no learn event while learning is off (a push to a
full queue is refused by ``ita_sync_fifo`` and counted as a drop). In ``ita_em_mnt``: a slot
only without a lookup and never in two consecutive cycles; never a learn and an aging grant
together; a pop only with a head; never two events in one cycle; slot entry writes in range
and with a destination the resolver can act on; never a move of a static entry. The RAM
wrappers check their addresses.

Checks run
----------

What was run on the learning and aging RTL of this release, and what was not:

* Verilator ``--lint-only -Wall`` and slang on the whole design (``ita_esw_lab``,
  ``ita_esw_edge``) and on ``ita_em`` alone in both configurations: no warning in the
  exact-match engine. Verible format check on every file of ``rtl/em``.
* ``make elab`` (Yosys: no latch, combinational loop, undriven or multiply driven net) on both
  configurations, and the same script on ``ita_em`` alone in both configurations: passes.
* ``make test TB=top CFG=lab``: the top-level runs of the bridged path, which leave learning
  and aging off (their reset state); their results are in the test plan's top-level chapter.
* The unit testbench of EM (``make test TB=em``, runs smoke, capacity, raw, order, hash,
  hash_vid, reset, learn, notify, age, both configurations) checks learning, learn-notify and
  aging against its independent model: all 20 runs pass. Its runs, figures and limits are in
  the test plan's exact-match chapter; run ``learn`` measures 2.00 cycles per learn without
  lookups and 20.00 cycles per learn with a lookup in every cycle (against the at most 32 of
  "Learning").
* The top-level run ``learning`` (``make test TB=top``) checks learning, moves and aging
  through the whole switch against the reference model (test plan, top level).
* Lab-min synthesis of the engine alone (``make synth-unit UNIT=em UNIT_STEP=synth
  ITA_CFG=lab``), after the stored index was narrowed, forwarding was applied to compare
  results and attributes instead of whole entries (tables and CAM) and the flop way RAMs were
  read every cycle: the figures are in the implementation chapter. The unit bench (20 runs)
  passes after these changes. Not run: timing of the engine after these changes, and the
  Edge-switch synthesis of it (the changes leave Edge-switch's entry width unchanged).
* Entry storage (``ita_em_store``: Lab-min flops with one-hot multiplexers, Edge-switch RAM
  banks with registered read and write fan-out; commit cf574fa): ``make test TB=em`` in both
  configurations, 20 of 20 runs pass; ``make lint-verilator``, ``lint-slang`` and
  ``lint-format`` pass. ``make synth-unit UNIT=em UNIT_STEP=synth ITA_CFG=lab``: 36,724 cells,
  6,684 flip-flops, no macro, 5,439.8 um2 (before: 49,866 cells, 7,906 flip-flops).
  ``make synth-unit UNIT=em UNIT_STEP=synth`` (Edge-switch, the synthesis step of the
  placement run below): 72,325 cells, 7,893 flip-flops, 322 macros (``fakeregfile_128x64``),
  97,996.6 um2 (before, at an earlier commit: 94,183 cells, 6,470 flip-flops, 514 macros,
  151,674.6 um2). Not
  covered by the unit bench: its runs never serve a bucket read in the cycle of a write to
  the read entry (their counter of such reads is 0 in every run), so the rule that a bucket
  read waits out a maintenance entry write is not exercised by it; removing the rule on a copy
  of the Lab-min RTL left all 10 Lab-min runs passing. Likewise on Edge-switch, removing the
  substitution of the previous cycle's write into a bucket read's data (on a copy) left all 10
  Edge-switch runs passing: no run reads a bucket in the cycle after a write to it.
* Top level on the same RTL (``make test TB=top CFG=lab``, runs built once and run alone):
  table_writes, learning, random_unicast, mc_random, model_parse and idle_latency pass;
  idle_latency measures 35, 19, 36 and 20 cycles (64-byte and 1,500-byte frames, bridged and
  routed), as before the change. ``make test TB=top CFG=edge`` likewise: table_writes,
  line_rate (20,000 frames, no drop), learning, random_unicast, mc_random, model_parse and
  idle_latency pass; idle_latency measures 36, 19, 36 and 19 cycles (target: at most 40).
* Edge-switch placement (``make synth-unit UNIT=em UNIT_STEP=place``, commit cf574fa, started
  at the same time as the runs above on a machine shared with other flow runs): its timing-
  driven global placement inserted 23,758 buffers in 6,917 nets at its first timing step
  (overflow 63 percent) and estimated a worst slack of -1,208 ps there; it was stopped about
  90 minutes into placement, in the global placement's routability iterations (overflow
  between 33 and 65 percent, not converging), before the second timing step, the resizing and
  the detailed placement. There is therefore no placed figure of the engine: 625 MHz after
  placement is not shown, and the placer's intermediate estimate says it is likely missed
  (the run reported no failing path). The synthesis figures above are from this run's first
  step.

Known limitations
-----------------

* A table-access write leaves the hit bit of the replaced entry as it was.
* Learn-notify mode reports learn events only; age-outs are counted and may raise an
  interrupt but are not queued for the CPU.
* Hit bits are set only by source lookups with ``i_lkp_learn``: a dynamic entry (written by
  the CPU) of a station on a port or VLAN with learning disabled is never marked as hit and
  ages out while the station is active. Entries there should be static.
* Learn events are not filtered before the queue: until the first event of a new source is
  learned, every frame from it makes another event, so a burst fills the queue with repeats
  (counted as ``EMEV_LEARN_DUP`` in hardware mode, or seen by the CPU in notify mode) and
  drops events of other sources (``EMEV_LEARN_QFULL``); ``LEARN_GAP`` limits the rate only.
* While a table access of EM is held no maintenance slot is issued, so a bucket read that
  waits for a slot under a lookup in every cycle also holds learning and aging until its
  claim gets it served.
* The hit-bit RAM is packed into 32-bit words on Edge-switch (256 words per table, one macro
  tile where the RAM map uses a 32-bit macro); no register stage for address and enable
  fan-out to several tiles is built, as one tile needs none. Synthesis and timing of it have
  not been run.
