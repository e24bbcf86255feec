Test plan: exact-match engine
=============================

The exact-match engine has a testbench of its own (``dv/tb/em``, ``make test TB=em``): the
engine alone, with the bench acting as the resolver (lookups with their ingress port and
learn enable) and as the control unit (table access). The learn engine and the aging sweeper
are inside the engine; the bench sees them only through their events (``o_evt_em``), their
interrupt pulses and the lookups and reads they change. Expected values come from the bench's
model (``ita_em_model``, with the learn queue, the configuration table and the learn and
aging decisions in ``ita_em_env``) and its own implementation of the two hashes
(``ita_em_hash``), all written from the exact-match chapter; the bench checks at the start of
the hash runs that its hashes and the design's agree on every key of the run. Every run is
built in both configurations, starts from random initial state and runs with assertions on;
each file's header comment says what it checks.

How the bench follows the maintenance slots
-------------------------------------------

The engine chooses the cycle of each maintenance slot itself (an idle lookup slot, or one its
claim made idle). The bench learns it from the slot's event, five cycles after the slot, and
then decides from its own model what the slot must have done: the learn queue's head (as the
bench's queue holds it), found or not with the table as it stood after the writes of the
slot's cycle plus two, which way or CAM slot, which event. It then applies the slot's hit-bit
write and entry write at the cycles the chapter gives. What depends on a cycle the bench
learns later (a learn event's admission or drop, the queue's fill, a learn-queue read's data,
the notify pulse) is decided five cycles late, in cycle order. Checked on every event: its
kind against the model's decision, the slot's cycle carries no lookup, no slot in the cycle
before, no table access of the engine held; every ``EMEV_LEARN_QFULL`` against the bench's
rate limit and queue; every interrupt pulse against the event it belongs to.

Runs
----

.. list-table::
   :header-rows: 1

   * - run
     - what it drives and checks
   * - ``smoke``
     - table-access writes and reads of both hash tables and the CAM, lookups of written and
       absent keys, priority, hit bits, error responses, another unit's table, a held read
       replaced; then a random phase of table access with hardware learning on
   * - ``capacity``
     - tables near capacity (buckets of both tables full, CAM in use) installed through table
       access; 2,000 cycles of one lookup pair per cycle at the full table, checked against
       the model at the fixed latency
   * - ``raw``
     - table-access writes aimed at the bucket being looked up in the same cycle and in every
       cycle of the lookup's flight, CAM writes likewise; in the second half hardware learning
       is on and source lookups come from random ingress ports, so the learn engine moves and
       inserts entries of the buckets under lookup (read-after-write forwarding with both
       writers); required: table-access writes that changed a lookup at every execution
       offset from -1 to +5 in both tables and the CAM (the learn writes' offsets are counted
       here and required in the run ``learn``)
   * - ``order``
     - one lookup at cycle *t* and exactly one table-access write at each execution offset
       from -1 to +6, to both tables and the CAM, five kinds of change, and writes of one
       location twice (offsets at least four apart); the expected result is written from the
       chapter's ordering rule, separately from the model
   * - ``hash``
     - bucket load of both hashes over random keys, sequential MACs under one VID, one OUI
       with sequential NICs and sequential OUIs with one NIC: chi-square and largest bucket
       against bounds justified in the test, double collisions against independent hashes
   * - ``hash_vid``
     - the same statistics over sequential VIDs with one MAC and with 24 MACs
   * - ``reset``
     - resets under traffic with hardware learning and aging on (learn events, re-checks,
       aging visits and table access in flight), a second reset during the init sweep, a
       bucket read held through the sweep returns zero, no event or interrupt in reset or
       during the sweep, the configuration table reads its reset value, keys written or
       learned before the reset miss
   * - ``learn``
     - hardware learning under a lookup in every cycle: new keys looked up again and again
       (one entry per key, ``EMEV_LEARN_DUP`` for the repeats), multicast sources (no event),
       table-access writes to learned entries under lookup; moves (``EMEV_LEARN_MOVE``, flags
       kept) and static entries looked up from other ports (no event); a full queue with the
       stall ignored (``EMEV_LEARN_QFULL``) while table access turns queued keys into static
       entries (re-check ``EMEV_LEARN_DUP``, never moved) and into dynamic entries of another
       port (``EMEV_LEARN_MOVE``); a key moved again and again with a table-access write of
       its entry requested three cycles after the idle slot the learn engine takes, so the
       write is held behind the slot's write and executes the cycle after it (a lookup sees a
       learn write in stage R's cycle and a CPU write in stage C's cycle; required: such
       lookups seen); a bucket of table 0 learned full and its overflow into
       table 1, then table 1 and the CAM full but two slots, the CAM learned full and learn
       failures (``EMEV_LEARN_FAIL`` with ``IRQ_EM_LEARN_FAIL``); ``LEARN_GAP`` drops; the
       learn rate with a lookup in every cycle and with none; a read-back of the table.
       Required: learn writes that changed a lookup in flight at every execution offset from
       -1 to +5 except +4, in both tables and the CAM (+4 is the slot's own cycle, which
       carries no lookup)
   * - ``notify``
     - learn-notify mode: the queue filled by lookups (nothing learned), ``IRQ_EM_LEARN_NTF``
       once per crossing of ``NTF_LEVEL``, drops at a full queue, ``TBL_EM_LEARNQ`` reads with
       lookups running and until a read returns valid 0 (entry, move flag and fill checked),
       ``NTF_LEVEL`` 0 and above the depth never pulse; a read in hardware mode pops the
       head; off mode keeps the queue and admits nothing, hardware mode then takes it; error
       answers for a learn-queue write, index 1 and ``LEARN_MODE`` 3, nothing changed
   * - ``age``
     - aging with hardware learning on: active and idle dynamic entries learned, static
       entries (half of them looked up as sources), aging turned on with the sweeper at entry
       0; sources keep the active ones hit, destinations look every key up (idle ones
       included) until ``AGE_SWEEPS`` has advanced by 3; every idle dynamic entry removed once
       (``EMEV_AGE_OUT`` with ``IRQ_EM_AGE_OUT``), every active and every static entry kept;
       aging off, the idle keys learned again; on Lab-min the same after a reset with
       ``AGE_NTF_EN`` clear (no interrupt)

Figures
-------

.. list-table::
   :header-rows: 1

   * - figure
     - target (chapter)
     - measured
     - make target, run
   * - learn slots under a lookup in every cycle, claims honoured three cycles after the
       stall
     - at most 32 cycles per learn (exact-match chapter, Learning: learn rate)
     - 20.00 cycles per learn (``MEASURE em_learn_cycles_full_load``), both configurations
     - ``make test TB=em CFG=lab`` and ``CFG=edge``, run ``learn``
   * - learn slots with no lookups
     - one learn per 2 cycles (same section)
     - 2.00 cycles per learn (``MEASURE em_learn_cycles_idle``), both configurations
     - ``make test TB=em CFG=lab`` and ``CFG=edge``, run ``learn``

The full-load figure depends on the bench's stall-to-idle-slot delay (``+stall_delay=3`` in
the run ``learn``): one claim per 16 waiting cycles plus that delay plus the slot. The
chapter's bound assumes a delay of at most 16 cycles; larger delays were not run.

Cover points
------------

Printed at the end of every run (``em env:`` lines): hits per table for both lookups, key
kinds, table-access writes and learn-engine writes that changed a lookup in flight per table
and execution offset, events per kind, learn events admitted and dropped (gap, full queue),
interrupts per kind, learn-queue reads. The runs ``raw`` and ``learn`` require the offset
counts, the others the counts their header comments name.

Weaknesses and what is not covered
----------------------------------

* Aging visits that only clear a hit bit make no event, so the bench does not know their
  cycles: once aging has been on since the last reset, hit bits read through table access are
  not compared, and each ``EMEV_AGE_OUT`` is attributed to the next dynamic entry in sweep
  order that no source lookup has hit for a sweep time (at least the number of entries times
  ``max(AGE_PERIOD, 2)`` cycles). The run ``age`` is built so that this attribution is
  unambiguous (aging starts at entry 0 with every learned entry's hit bit set; active keys
  are hit many times per sweep); an age-out of a wrong entry then shows as a wrong lookup
  result. The aging time bound (removal within two sweep times) is checked only as "gone
  after three completed sweeps"; ``AGE_SWEEPS`` is checked to advance and to be zero after
  reset, not against a visit count.
* While a maintenance slot may be waiting or in flight, the bench accepts a table-access
  entry write answered three to seven cycles after its request (checked: never executed with
  a known slot at stage S or in its write cycle, and held only behind a known slot while
  aging is off), a bucket read served later than the first cycle without a lookup at stage
  R, and any ``o_ta_stall`` pattern of one-cycle pulses; the exact claim timing of a waiting
  learn entry or aging visit is not checked (the learn-rate figure shows its effect).
* ``LQ_FILL`` of a ``TBL_EM_CFG`` read is accepted within one entry of the bench's queue
  around the cycle it is served in.
* The chapter does not say whether a lookup's learn event takes the learn mode of stage S or
  of its admission a cycle later: the bench takes stage S and leaves no learn-enabled lookup
  in flight around a configuration write, so the difference is not exercised.
* The rate limit follows the chapter's counter description (loaded with ``LEARN_GAP`` in the
  admission cycle, counting down from the next): events ``LEARN_GAP`` + 1 cycles apart are
  admitted, ``LEARN_GAP`` cycles apart dropped. The chapter's summary sentence ("admitted
  only ``LEARN_GAP`` cycles later or more") also allows the spacing ``LEARN_GAP``; the engine
  behaves as the counter description, which the bench checks.
* Not covered: ``AGE_EN`` cleared and set again (sweeper stops and resumes at its position),
  ``AGE_PERIOD`` above 2 and the visit spacing it sets, the alternation of a waiting learn
  entry and a due aging visit (both are on together only in the run ``reset``, unchecked
  there beyond the events), a table-access bucket read and a maintenance slot waiting at the
  same time, the exact cycle in which a table-access read held through the init sweep is
  served (its answer and data are checked), learn events while ``LEARN_MODE`` changes.
* The learn engine's writes cannot be placed at chosen offsets by the bench: the run
  ``order`` places table-access writes only, and its pair cases are at least four cycles
  apart. Writes in both cycle *t+1* and *t+2* of one lookup come only from the run
  ``learn`` (a learn write followed by a held table-access write; the other order, a
  table-access write followed by a learn write the next cycle, cannot occur, as a
  table-access write is held while a slot is at stage S).
* On Edge-switch the run ``age`` looks up in every cycle only for the first 20,000 cycles of
  the sweep and in 30 % of the cycles after (a sweep of 16,416 visits each waiting for a
  claim would take about 330,000 cycles); the second round without the interrupt runs on
  Lab-min only.
* The first ``o_ta_stall`` of a bucket read without maintenance is accepted anywhere from 16
  to 18 cycles after the request, as the chapter does not fix the cycle.
