Test plan: prefix-match engine
==============================

The prefix-match engine has a testbench of its own (``dv/tb/lpm``, ``make test TB=lpm``): the
engine alone, with the bench acting as the resolver (one lookup key per cycle) and as the
control unit (table access). It is written from the chapter "Prefix-match engine (LPM)"; only
the engine's port list was taken from the RTL. Every run is built in both shipped
configurations (Edge-switch: 4,096 IPv4 and 1,024 IPv6 prefixes, 4,096 next hops; Lab-min: 32,
8 and 16), starts from random initial state (``+verilator+rand+reset+2``, ``--x-initial
unique``), runs with assertions on and a fixed seed, and ends with ``TEST PASSED`` or ``TEST
FAILED``; a cycle watchdog (``+max_cycles``) fails a run that does not end. Each file's header
comment says what it checks.

Bench parts
-----------

* Longest-prefix model (``ita_lpm_model``): the route set as a list of prefixes per family,
  searched from the longest length down to /0 for the first prefix containing the key. It
  never builds or reads a trie.
* Route programmer (``ita_lpm_prog``): turns a family's prefix set into nodes by the chapter's
  trie construction rules (path nodes, controlled prefix expansion with the longest prefix of a
  level winning, child links independent of next hops, entry format) and plans each change by
  the chapter's route-update rules: new nodes built in unused nodes, then one commit write --
  in place when one reachable entry or the root is the whole change, otherwise the changed node
  copied into an unused node and its parent entry (or the root) written once; nodes made
  unreachable are reused only after the status reads drained. Node pools are computed by the
  bench from the chapter's blocks-per-level table, not taken from the engine. One shortcut: a
  node not written since the init sweep gets only its non-zero entries written (the chapter
  says such a node is all zero); a reused node gets every entry.
* Environment (``ita_lpm_env``): one tick per cycle; drives keys (a queue of chosen keys, else
  random keys inside random routes, 3 % random keys of every family and of the reserved
  family 3), honours ``o_ta_stall`` as the top's result hold does (no key in a cycle with the
  stall high), issues table accesses one at a time and checks every output each cycle.

Checks on every run
-------------------

* Every result exactly 9 cycles after its key, in order, none without a key; hit and next hop
  equal to the model's. Around a commit the bench keeps the old and the new route set: a key
  older than the commit's announcement (at least 9 cycles before its request) must give the old
  answer, a key after the commit's service cycle (the answer's cycle minus 2) the new one, a key
  in between either -- never a third value.
* Table access: every answer carries its tag, none without an access; root and status accesses
  answered 3 cycles after the request; a node access at level ``k`` answered by ``16 + k + 4``
  cycles after its request (claim wait, the hole's ``k`` cycles to level ``k``, service and
  answer, one cycle of margin).
* ``o_ta_stall``: one cycle long, only while a node access has waited at least the claim wait.
* Drain: for each executed write (service cycle ``s`` = answer cycle - 2) no ``o_irq_drained``
  in ``s`` .. ``s + 10``; when no other write is requested in ``s + 1`` .. ``s + 12``, a pulse in
  ``s + 11`` or ``s + 12``; a pulse only after a write executed since the last pulse. A status
  read served in ``q`` must read drained = 0 when a write was executed in ``q - 10`` .. ``q``, 1
  when the last write was 12 or more cycles before; its write count equals the writes the bench
  saw executed (refused writes not counted), init_done = 1. No pulse while a write requested
  before it still waits for its slot (the chapter's "none is pending").
* ``o_init_done`` rises exactly ``max N_k * 256`` cycles after the first cycle out of reset (1,280
  Lab-min, 39,424 Edge-switch) and never falls without a reset.

Runs
----

.. list-table::
   :header-rows: 1

   * - run
     - what it drives and checks
   * - ``capacity``
     - a random route set of the chapter's route mix filled to the configuration's counts (IPv4
       with /0, /1-/16, /17-/24, /25-/32 of which half host routes; IPv6 with /0, /1-/32, /33-/48,
       /49-/64 of which half /64; the MPLS labels; prefixes clustered in the chapter's blocks per
       level, lengths at a level's last bit one time in three equal to a deeper block, so that
       prefixes nest), loaded family by family by a root commit while lookups run; then every
       prefix's boundary keys (first and last address inside, one below, one above), 4,000
       cycles of random keys, reads of the roots and 300 entries against the programmer's image,
       the pool sizes and stride of the status table against the chapter.
   * - ``update``
     - the full route set, then 40 changes under one lookup per cycle: prefix added (also a /1 to
       /7 that expands into several level-0 entries), removed, next hop changed, default route
       changed, MPLS label changed,
       committed in place, by a copied node and its parent entry, or by the root (the commit kind
       is chosen at random where both are allowed); the changed prefix's boundary keys are looked
       up before, during and after each commit; drained read after each commit before nodes are
       reused; at the end all boundary keys and 200 entry reads. Fails when no lookup in a commit
       window had distinct old and new answers.
   * - ``drain``
     - a small route set; 30 bursts of 1 to 4 writes (root commits of a default route, building
       writes to unused nodes) with gaps of 0 to 14 cycles, each followed by status reads until
       drained; then directed pairs of root writes whose second write is served 10, 11, 12 and 13
       cycles after the first (twice each), the edge of the drain window; four root commits each
       followed at once by a building write to an unused level-0 node, which waits for the claim
       past the drain count (pending write); at least one drained pulse per burst.
   * - ``stall``
     - IPv6 keys inside prefixes longer than /56 only, so that every lookup reads all eight
       levels; 60 node accesses (writes to unused nodes, reads of written entries, levels 0 to 7
       in turn) that only the claim can serve. Fails when no stall pulse came.
   * - ``errors``
     - the chapter's refused accesses on a loaded set: node index at or above each level's pool
       (read and write), root index 3, status index 9, status writes, child pointer at or above
       the next level's pool (nodes and root), child at level 7, next hop at or above the
       next-hop count (Lab-min only); each answered with ``err`` and writing nothing (entry reads
       back unchanged, write count unchanged, no drained pulse, lookups unchanged); unwritten
       entries read zero; requests to tables the engine does not own (0x14, 0x34, 0x23) get no
       answer within 40 cycles.
   * - ``reset``
     - a small route set, then 3 resets of 1 to 5 cycles under one
       lookup per cycle with a level-0 node write outstanding: no result or answer of the lost
       lookups and access, the init sweep's length, every lookup a miss, status count 0 and
       drained, roots and formerly written entries read zero; the set loaded again and all
       boundary keys checked.

Figures are printed as ``MEASURE`` lines (``make test TB=lpm``): prefixes and labels loaded per
family, nodes per level with the pool, lookups checked per family, latency minimum and
maximum, lookups in commit windows and how many of them saw the old or the new answer, stall
pulses, drained pulses and their distance from the last write, the longest node-access wait
per level.

Not covered
-----------

* The next-hop check ``nhop`` at or above ``CFG.NHOPS`` in Edge-switch: 4,096 next hops fill
  the 12-bit field, so no such value exists.
* The status write counter's wrap at 65,536 (no run executes that many writes).
* Commits by a copied path from the root down when a deeper node is the first changed one
  (the programmer copies only the changed node and links it from its unchanged parent); which
  commit kinds a run made is printed (``lpm_commits_<kind>``), a kind may be absent in a run.
  Updates that need more unused nodes than the pools hold are skipped and counted
  (``lpm_updates_skipped_no_node``).
* Lookups before ``o_init_done`` (an assertion error by the chapter, not driven), key bits below
  the family's width set (the resolver clears them; not driven), i_key driven with X.
* In Lab-min only 16 next hops exist, so old and new answers of a change are often equal; the
  commit-window figures say how many lookups could tell them apart.
* Reset: the reset lengths are 1 to 5 cycles; a reset during the init sweep is not driven.
* Planted bugs: a probe was run once on copies of the engine's files outside the
  repository (no make target runs it). These are deliberate test bugs, never part of the
  product:

  .. list-table::
     :header-rows: 1

     * - deliberate test bug (Lab-min build)
       - runs and result
     * - a level's next hop not taken when the entry also has a child (nested prefixes lost)
       - ``capacity``, ``update``, ``drain``: lookup mismatches, failed
     * - drain count two cycles short
       - ``capacity``, ``update``, ``drain``: early drained pulses, failed
     * - drained status ignores a pending write
       - ``capacity``, ``update``: passed (not killed); ``drain``: failed only after the
         pending-write case and its check were added; ``stall``: passed (not killed)

Failing run found and fixed
---------------------------

* ``lpm/lab/drain`` and ``lpm/edge/drain`` failed on the first RTL of the engine:
  ``o_irq_drained`` pulsed in a cycle ``p`` although a node or root write was requested in
  ``p - 1``: (a) a write executed in ``s``, the next root write requested in ``s + 11`` and
  executed in ``s + 12``, the pulse in ``s + 12``; (b) a write executed in ``s``, a node write
  requested in ``s + 11`` that waits for its slot, the pulse in ``s + 12`` while it waits. The
  chapter says that the pulse comes in the cycle in which ``drained`` returns to 1, and
  ``drained`` is 1 only when no write was executed in the last 11 cycles and none is pending.
  The engine now takes the pulse from the drained status itself (its rising edge, with a
  write executing in the cycle counted as not drained); ``make test TB=lpm`` passes all six
  runs in both configurations.
