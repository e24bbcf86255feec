Test plan: egress scheduler
===========================

This chapter is the test plan of the egress scheduler's unit testbench (``dv/tb/sch``, top
``ita_tb_sch``, make target ``make test TB=sch``), which drives ``ita_sch`` alone in both
shipped configurations (Lab-min: 4 + 1 ports x 4 queues; Edge-switch: 8 + 1 ports x 8
queues). Runs, plusargs and configurations are registered in the folder's ``tb.mk``.

The bench is class based (one class or test per file). Its expected values come from a model
written from the chapter "Egress scheduler (SCH)" (sections Terms, Decision rule, Shaper,
Shaper tolerance, Pipeline, Pause, credits, Hazards, Corner case and Tables) and from
"Interfaces between units" (table-access bus), not from the RTL; the RTL's port list was
read to connect the unit. Every run starts from random initial state
(``+verilator+rand+reset+2``, built with ``--x-assign unique --x-initial unique``) with the
RTL's assertions on, and begins with a reset of 8 cycles. A run passes only when the binary
exits 0, prints ``TEST PASSED`` and prints no error line. The cycle watchdog
(``+max_cycles``, 20,000,000 cycles by default) fails a run that does not end; a table access
without a response within 1,000 cycles and a drain that does not end within 400,000 cycles
are errors.

What the bench plays
--------------------

All inputs are driven on the falling edge of the clock and the outputs sampled there.

* **Queue manager.** Per queue a list of frame lengths. The occupancy ``i_q_pkts`` is a
  register: in cycle c+1 it counts the enqueues and the dequeue requests of cycle c. A
  request for a queue whose occupancy is 0 in the request cycle is an error. The dequeue
  response follows each request after the chapter's dequeue latency (2 cycles) with the
  length of the frame at the head of the list; every other field of the response is random
  (the chapter says the unit reads ``vld``, ``port``, ``queue`` and ``pkt.len`` only). Every
  queue below its backlog target gets one packet per cycle (more than the queue manager's one
  enqueue per cycle: the scheduler's occupancy input does not limit it, and with one enqueue
  per cycle the refill would set the shares of backlogged queues on Edge-switch, where the
  decisions come at one per cycle); random arrivals at most one per cycle, the first queue from
  a rotating pointer that draws one. Frame lengths: *mixed* (15 % 60-128 bytes, 70 %
  60-1,518, 10 % 1,000-1,518, 5 % 1,519 to the configuration's largest frame), *small*
  (60-128), *up to 1,518*, *any* (60 to the largest frame) or fixed.
* **Dispatcher.** Two descriptor slots per port. A response takes a slot; a response that
  finds no free slot is an error (a decision without a credit). The port's transmitter loads
  the next descriptor when it is idle, frees the slot (credit-return pulse in the next cycle)
  and is busy for the frame at 25 Gb/s (5 bytes per cycle, 24 bytes of preamble, gap and FCS
  added). A stopped transmitter (a MAC taking no beats) loads nothing. A *fast* mode frees each
  slot the cycle after its response (no line-rate limit), used where only the scheduler
  should limit the rate. Optional random extra cycles before a load.
* **Dequeue hold.** The queue manager's one-cycle hold pulse (chapter "Queue manager (QM)",
  Dequeue hold), never two in a row, at a random rate in the ``tables`` and ``random`` runs,
  low otherwise.
* **Pause.** A level per MAC port, set by the test; the CPU port's input is 0.
* **Table access.** One access outstanding at a time (the next request after the previous
  response), tag incremented per request, ``clr`` random. A response is expected exactly in
  the cycle after the request, with its tag; ``o_ta_rsp`` must be all zero in every other
  cycle, and after a request for another unit's table.

The model and the checks
------------------------

``ita_sch_model`` holds the configuration and the state of the chapter per cycle: tokens
(bytes x 4096) and owed flag of every queue and port shaper, deficits, DWRR pointers, credit
counters, busy windows (5 cycles), the registered choice of each queue stage and the charge
capture register. In each cycle t it evaluates rule 1 to 6 (available with the in-flight
correction, shaper open, eligible, strict-priority choice, DWRR choice or round start, port
ready, with no port ready in a cycle with the dequeue hold) and then moves to t+1 with the
decision the unit made in t (the request it put out in t+1), the dequeue response of t, the
credit returns of t and a table write of t. The port round robin is not predicted. Checks,
in every cycle:

* a decision goes to a port that is ready by rule 6 (data, credit, no pause, port shaper
  open, not busy, no dequeue hold) and names the model's choice of queue (rule 1 to 5: an
  available queue behind an open shaper, the highest eligible strict-priority queue, the
  strict-priority group above the DWRR group, the DWRR choice from the pointer with deficit >
  0);
* work conservation: a cycle with a ready port and no decision is an error and is counted
  (``MEASURE sch_skipped_eligible``); a ready port not decided within ``all_ports`` - 1
  cycles is an error (``MEASURE sch_ready_port_max_wait``);
* the queue-manager model's check that no request is for an empty queue, the dispatcher
  model's check that no response finds its slots full, no request in the cycle after a reset
  cycle;
* every table response: err as section Tables states; a read of configuration the fields
  last written (reserved bits 0); a read of state the model's snapshot of the request cycle:
  tokens, deficit, avail, shaper_open, deficit_pos, selected and owed of a queue; tokens,
  credits, pause, has_data, ready, busy, shaper_open, dwrr_ptr, choice_queue, from_dwrr and
  owed of a port. Masked, because the chapter does not define them: choice_queue and
  from_dwrr without a choice, owed of a shaper that is off or in its first cycle on.

At the end of each run every shaper is switched off, traffic stops, and the bench waits until
every queue is empty, every response is in and every port holds its two credits, then reads
every configuration and state entry.

Runs
----

Plusargs: ``+test``, ``+seed``, ``+cycles`` (length of the body), ``+frames`` (DWRR window).
The same runs in both configurations.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - run
     - plusargs
     - what it drives and checks
   * - ``smoke``
     - seed 1, 20,000 cycles
     - Every entry read back in its reset value (strict-priority group, shapers off, weight
       1, quantum_shift 4, overhead 0). Random arrivals on every queue (mixed lengths,
       dispatcher at 25 Gb/s): strict priority per port, round robin over the ports.
   * - ``dwrr``
     - seed 3, 20,000 frames
     - Every queue of every port in the DWRR group, distinct weights per port (1, 2, 3 ...
       in steps of 1, 2 or 3 by port, shuffled), quantum_shift 0 to 4 by port (shift 0:
       quanta below the largest frame), every queue backlogged (6 packets), mixed lengths,
       fast dispatcher. After 3,000 cycles a window until every port has at least 20,000
       frames (no queue empty in the window, checked); per queue the byte share against the
       weight share. ``MEASURE
       dwrr_max_share_error`` (basis points, largest over every queue of every port), target
       2 % relative (200 basis points). Goal: consecutive round starts.
   * - ``spdwrr``
     - seed 5, 60,000 cycles
     - Per port the lower half of the queues in the DWRR group and backlogged, the upper half
       in the strict-priority group with random arrivals, the highest behind a queue shaper of
       10 % of 25 Gb/s. Goals: a strict-priority decision while the DWRR group had an eligible
       queue, DWRR decisions, a queue held back by its shaper.
   * - ``shaper``
     - seed 7, 1,200,000 cycles
     - Queue shapers at 205 units (1 % of 25 Gb/s, burst 256, 60-128 byte frames) and 2,048
       units (10 %, burst 2,048, overhead 24), port shapers at 205 units (overhead 24) and
       8,192 units (40 %); on Edge-switch also a queue shaper at 10,240 units (50 %) and a port
       shaper at 1,024 units (5 %, overhead 24). Each on its own port with its queue(s)
       backlogged, dispatcher at 25 Gb/s. After 30,000 cycles of warm-up, the charged bytes
       C (length + overhead) of the frames decided in the window against R x W: ``MEASURE
       shaper_<name>_rate_error`` (basis points), the specification's tolerance 1 %, the
       chapter's bound B + 2 x L + R x (N + 8), and that this bound is at most 1 % of R x W
       (the window is long enough).
   * - ``pause``
     - seed 9, 60,000 cycles
     - Pause on every MAC port toggled at random (1 to 400 cycles, a quarter of them 1
       cycle), backlogged and random traffic in both groups. Goals: a port with data and
       credit held by pause; a decision in the last cycle before pause rises (its frame is
       then completed).
   * - ``credits``
     - seed 11, 60,000 cycles
     - Transmitters stopped at random (one third of periods of 1 to 600 cycles), random extra
       load delay, every queue backlogged with 60-128 byte frames. Goal: a port with data
       held for lack of a credit.
   * - ``corner``
     - seed 13
     - The customer's corner case, constructed exactly (see below), four variants on port 1,
       variant A also on the CPU port, variant B also on port 0.
   * - ``tables``
     - seed 15, 60,000 cycles
     - Random legal configuration writes of both tables (membership, weights, quantum_shift,
       overhead, shapers on and off, rates and bursts up to the widths) mixed with reads of
       configuration and state, an access every few cycles, under random and backlogged
       traffic, dequeue holds in 1 % of the cycles. Goals: table accesses answered, a
       ready port held by the dequeue hold.
   * - ``errors``
     - seed 17
     - Under light traffic: reads and writes of an index out of range in each table (first
       index past the end, 127, 128, 255, the largest index), any write of the state table,
       weight 0, a rate or burst bit above the configuration's width (queue and port
       tables): err and nothing changed (every entry read back). A write with every
       reserved bit set: no err, reserved bits read 0. The largest legal values. A read and a
       write of another unit's table: no response.
   * - ``reset``
     - seed 19, 40,000 cycles
     - Five times: random configuration (groups, shapers, quantum_shift, overhead), random
       traffic and pause, then reset for 1 to 12 cycles at a random point (the bench's queue
       manager and dispatcher reset with it); every entry then reads its reset value and the
       reset state. Goal: traffic between the resets.
   * - ``random``
     - seed 21, 150,000 cycles
     - Everything at random together: phases of 5,000 cycles with new arrival rates, backlog
       targets and length kinds per queue; pause and stopped transmitters; configuration
       writes and reads; dequeue holds in 0.5 % of the cycles.

The corner case
^^^^^^^^^^^^^^^

Queue q is the highest strict-priority queue of its port; its shaper is on with burst 30
bytes and rate 410 units, so it starts full with tokens T = 30 bytes, below the charged length
of its one-cell (64-byte) packet. The packet is enqueued in cycle e. Checked besides the
model: the request in e+3 (decision d = e+2, the chapter's latency of 2 from the occupancy);
the state snapshot of d+5 has tokens T - 64 bytes (negative) and the shaper closed; the second
packet's request exactly in x+2, x the first cycle whose registered tokens are >= 0 by the
rule of section Shaper (the owed refill of 2 x rate in d+5, then rate per cycle).

* A: the second packet is enqueued in d+1, the cycle of the request (occupancy 1 in d+2).
* B: the second packet is enqueued in d.
* C: as A, with the port shaper running out instead (queue shaper off); the port shaper is
  read by the port stage, so the second request is expected in x+1.
* D: as A, with the queue below q backlogged and the dispatcher in fast mode: the queue below
  is served while q waits, and q's second request comes within the busy window after x+2.

Cover points
------------

The bench has no covergroups. Its goals are counters that each run checks at the end
(``require``, an unmet goal is an error): named in the run table. Every run prints the
counts of cycles with a port held by pause, credits, a closed port shaper, a closed queue
shaper, the DWRR and strict-priority-over-DWRR decisions and the round starts.

Not covered
-----------

* The port round robin's order is not predicted; only that a decision goes to a ready port
  and the wait bound of ``all_ports`` - 1 cycles.
* The owed flag of a shaper that is off, and choice_queue and from_dwrr without a choice,
  are not compared (the chapter does not define them).
* Configuration writes in the tables and random runs are random; no run aims a write at the
  exact cycles of the fixed rules of section Hazards (a queue leaving and re-entering the
  DWRR group inside a busy window); they are checked only where the random writes hit them.
* The reset of the model is the chapter's reset state; the DWRR pointer's reset value is not
  stated by the chapter and is taken as 0.
* No formal proof, no line or toggle coverage, no mutants.
* The shaper windows count at the decision, not at a MAC.

Failing check found and fixed
-----------------------------

* **State read of avail one cycle late.** The ``avail`` bit (bit 64) of a queue's
  ``TBL_SCH_STATE`` entry answered the queue stage's availability of the cycle before the
  request, where the chapter (section Tables: a snapshot in the request cycle; avail after the
  in-flight correction of rule 1) gives that of the request cycle. Scenario: a queue holding
  one packet is decided in d; a state read of it in d+1 (the cycle its request is on
  ``o_deq_req``) answered avail = 1, the chapter's value is 0; a queue whose occupancy becomes
  non-zero in r answered avail = 0 to a read in r, the chapter's value is 1. The check failed
  ``sch/lab/tables``, ``sch/lab/random``, ``sch/edge/errors`` and ``sch/edge/reset``. The
  queue stage now gives the state read the availability of the request cycle; every run of
  both configurations passes (below).

What was run for this chapter
-----------------------------

``make test TB=sch CFG=lab`` and ``make test TB=sch CFG=edge``, every run, on this release's
RTL of the unit (including the dequeue-hold input). Each run took a few seconds to about a
minute of wall-clock time on a loaded machine (the longest, ``shaper`` on Edge-switch, 1.23
million cycles).

* Before the fix of the state read: on Lab-min ``tables`` and ``random``, on Edge-switch
  ``errors`` and ``reset`` failed on that check only; every other run passed.
* After it: all eleven runs pass in both configurations (``smoke``, ``dwrr``, ``spdwrr``,
  ``shaper``, ``pause``, ``credits``, ``corner``, ``errors``, ``tables``, ``reset``,
  ``random``).
* In every run of both configurations: ``MEASURE sch_skipped_eligible = 0 cycles``; the
  largest wait of a ready port (``sch_ready_port_max_wait``) was 4 cycles on Lab-min and 8
  on Edge-switch (bound ``all_ports`` - 1 = 4 and 8). No decision differed from the model's.
* DWRR (run ``dwrr`` of ``make test TB=sch``): ``MEASURE dwrr_max_share_error`` = 8 basis
  points on Lab-min and 170 basis points on Edge-switch (target 200), over at least 20,107 and
  20,108 frames per port; on Edge-switch the ports with quantum_shift 1 and 3 were at 170 and
  169 basis points, with jumbo frames up to 9,216 bytes in the mix.
* Shapers (run ``shaper`` of ``make test TB=sch``), rate errors in basis points against the
  specification's 1 % (100 basis points): Lab-min queue 1 % 4, queue 10 % 13, port 1 % 8,
  port 40 % 2; Edge-switch queue 1 % 8, queue 10 % 8, port 1 % 2, port 40 % 3, queue 50 % 2,
  port 5 % 2. Each within the chapter's bound.
* Corner case (run ``corner``): in both configurations the first request in e+3, tokens of
  -34 bytes with the shaper closed in d+5, the second request in d+346 (queue shaper, x =
  d+344) and d+345 (port shaper), and in variant D in d+349 with the queue below served 57
  times meanwhile.

Not run: a mutant of the unit, a formal proof, coverage of the RTL.
