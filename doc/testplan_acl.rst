Test plan: ternary ACL
======================

The ternary ACL has a testbench of its own (``dv/tb/acl``, ``make test TB=acl``): the unit
alone, the bench presenting lookups (one per cycle) and acting as the table-access master. It
is written from the chapter "Ternary ACL" alone; only the unit's port list and its package's
type declarations were taken from the RTL. The bench forms the key ``K`` and the upper key
``KU`` itself from the chapter's tables (it does not call the package's key function), so the
key layout is checked independently of the design. Runs are registered in both shipped
configurations (Edge-switch 512 slots, Lab-min 16), start from random initial state
(``+verilator+rand+reset+2``, ``--x-initial unique``), run with the unit's assertions on and a
fixed seed, and end with ``TEST PASSED`` or ``TEST FAILED``; a cycle watchdog
(``+max_cycles``) fails a run that does not end. A run passes only with no error, at least one
lookup checked and at least one hit.

Bench parts
-----------

* Model (``ita_acl_model``): the slots (value, mask, valid, upper, the read-back ``ipv6`` bit,
  action), the staging register, the default action and the commit count; the lowest-index
  linear search with the pair rule (an even slot with an upper half above it hits only when
  both slots are valid, it matches ``K`` and the upper half matches ``KU`` in bits 255:64); the
  commit (one-slot commit invalidating the partner of a broken IPv6 pair, IPv6 commit of both
  halves, deletion of a pair) and its refusals (slot out of range, IPv6 at an odd slot,
  redirect actions with kind 3, a port above the CPU port or a queue at or above ``NQUEUES``).
* Environment (``ita_acl_env``): one monitor process per cycle checks the outputs, then the
  drivers act; lookups, staging writes, commits, reads, refused accesses and default-action
  writes, one table access at a time.
* Tests, one per file, on a base class (``ita_acl_test_base``: start-up, stimulus, traffic,
  read-back): ``random``, ``update``, ``ipv6``, ``reset``.

Stimulus: a few flows (random parse results, L2, IPv4 or IPv6, with VLAN, MPLS, TCP or UDP
present at random, the fields of absent headers left random so that their zeroing is checked);
rules from a flow's key with sparse masks (each field compared whole, in random bits, or not at
all), random value bits where the mask is 0, sometimes one compared bit flipped; upper halves
with random bits 63:0 in value and mask; random actions, one in sixteen refused. Lookups take a
flow, a quarter of them with one field changed (address bits, upper IPv6 address bits
included, ports, VID, DSCP, TCP flags), or a random frame.

Checks on every run
-------------------

* Every result exactly ``ACL_LATENCY`` = 8 cycles after its lookup, in order; no result in a
  cycle without a lookup 8 cycles before (``o_res`` all zero then, no hit event); hit, index
  and the whole 32-bit action equal to the model's (the default action on a miss, index 0).
* The hit event with every hit and only then: index equal to the result's, bytes equal to the
  lookup's ``meta.len``.
* While a commit is in flight (from the cycle before its request to its response) a result
  equals the model's table before or after the commit as a whole; once a lookup saw the new
  table, no later one may see the old; lookups driven before that window must see the old
  table, lookups from the response on the new one.
* Table access: every answer with its tag, none without a request; 3 cycles from the request
  for staging writes, reads, configuration accesses and refused accesses, 8 for a commit (when
  the init sweep had ended); ``err`` as the chapter lists it; read-back of words 0 to 3 (value
  and mask as written) and of the control word (valid, upper, ``ipv6``, action, other bits 0);
  read-and-clear set at random on reads (no effect); default action and status (``init_done``,
  commit count, ``NSLOTS``) read back.
* Start-up: lookups in every cycle during the init sweep miss with the default action 0; a
  status read issued during the sweep is answered after it; ``o_init_done`` rises ``NSLOTS``
  cycles after reset release (at most 3 cycles later accepted).
* At the end of every run, every slot is read back.

Tests
-----

.. list-table::
   :header-rows: 1

   * - run
     - what it does
   * - ``random``
     - rounds of random commits (one-slot entries and IPv6 pairs, some invalid, some with
       refused actions), every few rounds the refused accesses (IPv6 at an odd slot, a slot
       above the table, reads of words 4 to 7 and above 8, writes above word 8, writes of the
       status and above, a refused default action) and a new default action, some read-back,
       then a lookup in every cycle
   * - ``update``
     - the table filled, then a lookup in every cycle while commits follow one another: new
       entries (mostly in the low slots), the last entry re-committed with only its action
       changed (staging kept: the action RAM's commit timing), deletions, one-slot commits over
       a half of a pair, reads between them
   * - ``ipv6``
     - mostly IPv6 flows and pair entries; pairs broken by a one-slot commit on either half,
       pairs deleted (``ipv6`` = 1, ``valid`` = 0); lookups changing upper address bits
   * - ``reset``
     - a populated table, a lookup in every cycle, a reset of 5 cycles in the middle of the
       traffic (lookups go on through it): no result of an earlier lookup after it, misses with
       the reset default action, ``o_init_done`` after the sweep, status with no commit, slots
       read back zero, then a commit without staging writes (the zeroed staging: a catch-all
       entry) and traffic again

Sizes (``dv/tb/acl/tb.mk``), each run about a minute of wall time on a loaded machine: Lab-min
``random`` and ``ipv6`` 300 rounds of 8,000 lookups, ``update`` 100,000 table operations under
traffic, ``reset`` 600 rounds of 4,000 lookups (600 resets); Edge-switch ``random`` and ``ipv6``
50 rounds of 12,000 lookups, ``update`` 20,000 operations after filling all 512 slots,
``reset`` 60 rounds of 8,000 lookups.

Results
-------

``make test TB=acl CFG=lab`` (Lab-min): all four runs pass. ``random``: 2,400,017 lookups
checked, 1,895,752 hits; ``ipv6``: 2,400,017 lookups, 1,228,708 hits; ``update``: 2,069,744
lookups, 79,116 of them while a commit that changed their result was in flight (70,282 saw the
new table), 86,325 commits; ``reset``: 600 resets, 2,992,817 lookups. ``o_init_done`` rose 16
cycles after reset release in every run. No disagreement between the unit and the chapter was
found. ``make test TB=acl CFG=edge`` (Edge-switch): all four runs pass. ``random``:
600,513 lookups, 600,000 hits; ``ipv6``: 600,513 lookups, 585,974 hits; ``update``: 413,941
lookups, 6,230 inside a commit window that changed their result (5,534 saw the new table),
17,740 commits; ``reset``: 60 resets, 599,793 lookups, 300,091 hits. ``o_init_done`` rose 512
cycles after reset release. A weakness of the Edge-switch stimulus: in ``random`` and
``update`` every lookup after the init sweep hits (512 slots of sparse masks over a few flows
leave no miss), so there the default action on a miss is checked only by ``ipv6`` and
``reset``.

Planted faults. These are deliberate test bugs, each applied by hand to a copy of the unit's
folder outside the repository (never to the product), with the Lab-min bench built on the copy
and the ``update`` and ``random`` tests run small (seed 33):

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - caught by
   * - the package's key function with ``l4_sport`` and ``l4_dport`` swapped
     - ``update`` and ``random`` (wrong index or a miss)
   * - the action RAM written one cycle early (four cycles after the slot write, not five)
     - ``update`` (a result with the new entry's slot and the old table's action: a mix);
       not ``random``, which commits only between bursts of traffic
   * - the hit event's bytes taken one pipeline stage early
     - ``update`` and ``random`` (bytes of the next lookup)

Not checked
-----------

* Read-back bits the chapter leaves open: the ``ipv6`` bit of a pair deleted with ``valid`` = 0,
  and the ``ipv6`` bit and action of a slot that became invalid as the partner of a broken
  pair; status bits other than 0, 31:16 and 47:32; reads of ``TBL_ACL_CFG`` indexes above 1.
* The default action written while lookups are in flight (the bench writes it only between
  bursts of traffic, so the edge at which a miss takes it is not checked).
* A reset while a table access is in service; a second request while one is in service or
  waiting for the init sweep (the chapter: not expected, or replaced).
* IPv4 parse results with non-zero upper address bits (the parser never gives them).
* The resolver's use of the result, the hit counters and everything the chapter lists as not
  built yet.
