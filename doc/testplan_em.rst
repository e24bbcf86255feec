Test plan: exact-match engine
=============================

The exact-match engine has a testbench of its own (``dv/tb/em``, ``make test TB=em``): the
engine alone, with the bench acting as the resolver (lookups), as the control unit (table
access) and as the learning and aging engines (maintenance ports). Expected values come from
the bench's model (``ita_em_model``) and its own implementation of the two hashes
(``ita_em_hash``), both written from the exact-match chapter; the bench checks at the start of
the hash runs that its hashes and the design's agree on every key of the run. Every run is
built in both configurations, starts from random initial state and runs with assertions on;
each file's header comment says what it checks.

Runs
----

.. list-table::
   :header-rows: 1

   * - run
     - what it checks
   * - ``smoke``
     - table-access writes and reads of both hash tables and the CAM, lookups of written and
       absent keys, index-out-of-range errors
   * - ``capacity``
     - tables near capacity (buckets of both tables full, CAM in use) installed through table
       access; 2,000 cycles of one lookup pair per cycle at the full table, checked against
       the model at the fixed latency
   * - ``raw``
     - table-access writes aimed at the bucket being looked up in the same cycle and in every
       cycle of the lookup's flight, CAM writes likewise (read-after-write forwarding)
   * - ``order``
     - one lookup at cycle *t* and exactly one write at each offset from -1 to +6, to both
       tables and the CAM, by table access and by the maintenance port, five kinds of change,
       writes of one location twice; the expected result is written from the chapter's
       ordering rule, separately from the model
   * - ``mnt``
     - maintenance read and hit-bit write ports mixed with table access under full-rate
       lookups; ``o_ta_stall`` raised for a waiting read and again after 16 cycles when the
       bench ignores it
   * - ``hash``
     - bucket load of both hashes over random keys, sequential MACs under one VID, one OUI
       with sequential NICs and sequential OUIs with one NIC: chi-square and largest bucket
       against bounds justified in the test, double collisions against independent hashes
   * - ``hash_vid``
     - the same statistics over sequential VIDs with one MAC and with 24 MACs
   * - ``reset``
     - resets under traffic, a second reset during the init sweep, a bucket read held
       through the sweep returns zero

Not covered
-----------

* A table-access read and a maintenance read waiting at the same time (their shared stall
  counter is not checked).
* The exact cycle in which a table-access read held through the init sweep is served (its
  answer and data are checked).
* The first ``o_ta_stall`` is accepted anywhere from 16 to 18 cycles after the request, as the
  chapter does not fix the cycle.
* Learning and aging are not built; the maintenance ports are driven by the bench only.
