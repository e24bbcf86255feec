Test plan: top level
====================

The top-level tests run the whole switch (``ita_esw``, ``CFG = `ITA_CFG``) in
``dv/tb/top/ita_tb_top.sv`` against the reference model and the scoreboard of
:doc:`verification`. Each test is one class in one file, selected by ``+test=NAME``; each run
is registered in ``dv/tb/top/tb.mk``:

* testbench ``top`` (Edge-switch and Lab-min): ``model_parse``, ``random_unicast``,
  ``reset_traffic``, ``buffer_exhaust``, ``idle_latency``, ``table_writes``, ``interrupts``,
  ``reset_domains``;
* the same testbench, Edge-switch only (the performance targets): ``line_rate``,
  ``line_rate_25g``, ``parser_burst``.

Run them with ``make test TB=top CFG=lab`` and ``make test TB=top CFG=edge``. Every run
starts from random initial state (built with ``--x-assign unique --x-initial unique``, run
with ``+verilator+rand+reset+2``) with the design's and the environment's concurrent
assertions on, ends by itself (cycle watchdog ``+max_cycles``, default 3,000,000 core cycles)
and passes only when it prints ``TEST PASSED``: the scoreboard, the agents' checks, the
counter comparison and the test's own checks found nothing, and no assertion fired. Measured
figures are printed as ``MEASURE <name> = <value> <unit>``.

Tests
-----

.. list-table::
   :header-rows: 1

   * - run
     - what it does
     - what it checks
   * - ``model_parse``
     - the model's parse on the scapy corpus (``tests/cases/prs_corpus.txt``), then 1,000
       random header stacks of ``ita_hdr_stack`` (10% drawn by the solver, the rest by
       ``fill_urandom()``); the switch stays in reset
     - every cared field of every corpus frame equals the model's parse; each generated
       stack parses to exactly the headers and offsets built, and a frame is malformed
       exactly when a header fault was built. Prints "model parse: N frames, M mismatches"
       and "stack generator: N stacks, M mismatches"
   * - ``random_unicast``
     - register checks (scratch, unmapped addresses, refused table accesses); static MAC
       entries, VLANs, port, PCP and DSCP tables and the router MAC through AXI4-Lite
       (indirect table access); 2,000 frames (seed 7) from every MAC port and, in phase B,
       3% from the CPU inject port (pipeline and directed mode, invalid inject headers):
       random stacks and sizes
       from 60 bytes to the largest frame, the destination and VLAN mix of
       ``ita_seq_unicast``, tuser errors, runts, oversize frames, header faults; random
       ingress gaps (also inside frames), random egress tready (50-100%), random pause
       (short and long episodes), random trap-stream tready; 10% of the stacks drawn by the
       solver, 20% with every header size and fragment kind, 2% past the parser's limits.
       Phase A (200 frames): receive disabled on port 0, transmit disabled on port 1,
       drained before both are enabled again. The last MAC port has the ingress mirror flag
       and sends 4% of the frames
     - scoreboard per egress port and queue (and ingress port), in order; trap frames with
       their header; every drop accounted for by reason; every counter read back through
       AXI4-Lite against the model's counts. Then every drop reason, trap reason and
       resolver precedence row that this release can produce must have been reached by frames
       whose fate was confirmed ("reached ..." lines; see below)
   * - ``reset_traffic``
     - traffic as ``random_unicast`` (MAC ports only, 500 frames a phase); twice, every reset
       asserted one by one in random order under traffic, the drivers stopped at a frame
       boundary, the resets released in random order, init awaited, tables written again;
       then a last traffic phase
     - no assertion fires; no frame from before a reset leaves after the init sweep (an
       error, also in the tolerant windows); the last phase passes the scoreboard and the
       counter check on its own (the sweep cleared the counters)
   * - ``buffer_exhaust``
     - every egress port paused (held); every MAC port sends frames of the largest size
       (2,048 / 9,216 bytes) to random other ports, about 1.5 buffers' worth plus eight
       frames (Lab-min 20 frames for 256 cells, Edge-switch 178 for 16,384 cells); then the
       pauses are released
     - no frame leaves while paused (and the egress monitors check that no frame starts once
       pause has settled); the switch counts at least one ``DROP_BUF_EXHAUSTED`` (more cells
       offered than the buffer holds), printed as ``MEASURE buffer_exhaust_drops``; every
       admitted frame leaves intact and in order; frames lost only to untimed drops,
       reconciled with the counters; every counter against the model; at the end IRQ_STATUS
       equals the interrupt model's: init done, buffer exhausted, and ingress drop or no
       descriptor exactly when the switch counted such drops (the Edge-switch's check of the
       buffer-exhausted interrupt, see ``interrupts``)
   * - ``idle_latency``
     - one frame in the switch at a time, 16 frames of 64 bytes and 16 of 1,500 bytes over
       every ingress port (Ethernet / IPv4 / UDP, bridged, no edits)
     - from the last word at the parser input to the first word written into the egress FIFO
       (probes of ``ita_tb_probe``): prints ``MEASURE idle_latency_64B`` and
       ``MEASURE idle_latency_1500B`` (largest sample, cycles) and asserts at most 40 cycles
       in both configurations; every frame delivered, counters exact
   * - ``table_writes``
     - the bridging setup plus four dynamic stations in the untagged and the tagged VLAN,
       each key given one place in the MAC table; port 2 sends 64-byte frames to the hot key
       (first station, untagged VLAN) with the 25GbE spacing, the other MAC ports the random
       frames of ``ita_seq_unicast`` (30% of the frames to a host go to a dynamic station;
       Lab-min with up to 64 idle beats between frames); random tready 70-100%, short pauses.
       Meanwhile 40 indirect table-access writes (seed 23), the hot key three times in four:
       install to a random MAC port when not valid, else move to another MAC port (65%) or
       remove (valid 0); each write is read back at once under traffic
     - the read-back equals the entry written (hit bit 0, learning off); every write appears on
       the table-access request bus with the table, index and data written; frames to or from
       a dynamic station are decided for the table as their lookups saw it: the environment
       takes the cycle of each frame's parse result at the resolver and of each write's request
       from the probes, and the model applies the chapters' rules (lookups two cycles after the
       parse result, the resolver chapter; a lookup sees every write executed up to two cycles
       after it and a table-access write executes the cycle after its request, the exact-match
       chapter). Every frame by the scoreboard, every counter against the model. Required: at
       least one deferred decision differs from the decision when the frame was offered.
       Printed: deferred decisions, changed decisions, lookups with a write of their
       destination entry within 8 cycles (``cg_tbl``)
   * - ``interrupts``
     - after reset: the interrupt registers; 24 random software operations (IRQ_SET with any
       bits, IRQ_STATUS write-one-to-clear, IRQ_MASK, the per-unit views of units 0 to 5);
       then, each with the status cleared and a random mask over the units: a runt; a frame on
       a port with receive disabled (the ingress unit masked, then unmasked and cleared through
       its per-unit registers); a frame with an IPv4 header checksum error; a frame to the trap
       entry; a directed inject to the CPU port and an inject with an invalid header; a table
       access to a table id no unit owns with TA_TIMEOUT = 64; 150 random frames with CPU
       injects; on Lab-min buffer exhaustion (all egress paused, sixteen largest frames more
       than the buffer holds, from the ports other than the mirror port)
     - after reset IRQ_STATUS holds init done only, all masked, o_irq low and known; after each
       operation every interrupt register, the per-unit views of a random unit and o_irq
       against the interrupt model (o_irq within 6 control cycles of the write); after each
       event phase the status holds exactly the events of the phase's confirmed frames (ingress
       drop, malformed, trap as the units' chapters define them), the timeout event, buffer
       exhaustion, and the events of untimed drops exactly when the switch counted one; the
       timed-out access answers SLVERR with TA_STATUS timeout and read data 0; the underrun
       bit is never set; no frame is written into a paused port's egress FIFO; every frame
       and counter against the model
   * - ``reset_domains``
     - traffic from every MAC port and the CPU inject port (no idles inside frames; random
       tready 90-100%, no pause; Lab-min frames up to 512 bytes): six resets at random times
       and in random order, each held at least two control-clock cycles: a port's receive
       reset, a port's transmit reset, both on two ports at once, the control reset, the core
       reset (traffic stopped and the drivers flushed first, released once the frames on the
       wire have ended, then init and the configuration written again), and more receive and
       transmit resets; then a last phase of 200 frames counted from a baseline reading of the
       counters
     - lossy off: no drop the model cannot time is allowed. A frame a reset can take by the
       chapters' recovery rules (receive side: not past the parser input at the assertion, or
       driven before the release plus 32 core cycles; transmit side: first word in the egress
       FIFO before the release plus 32 cycles and not received at the assertion; core reset:
       every frame in the switch) may be lost and, if it leaves, must leave exactly as
       predicted; every other frame leaves, or is dropped, exactly as predicted; no frame from
       before a core reset leaves after the recovery; SCRATCH keeps its value over a control
       reset; the last phase's counters (reading minus baseline) equal the model's (strict)
   * - ``line_rate`` (``top``, Edge-switch)
     - Edge-switch: 20,000 64-byte frames, all eight ports, tvalid held high from frame to
       frame, egress always ready, no pause, destinations uniform over the other seven ports
     - prints ``MEASURE line_rate_zero_drops`` and asserts 0; every frame delivered in order
       with its bytes, every frame got a parse result and a descriptor, every counter equal
       to the model's (no untimed drop allowed)
   * - ``line_rate_25g`` (``top``, Edge-switch)
     - the same with the 25GbE inter-frame spacing (20 byte times per frame)
     - as ``line_rate``: ``MEASURE line_rate_25g_drops`` asserted 0
   * - ``parser_burst`` (``top``, Edge-switch)
     - Edge-switch: the testbench stops the core clock, the eight MAC ports write 400
       64-byte frames each (tvalid held high) into their ingress FIFOs, then the core clock
       restarts and the FIFOs drain at once; destinations uniform, egress always ready
     - the longest runs of consecutive core cycles with a new packet taken at the parser
       input, with a parse result leaving the parser, with a lookup pair entering the
       exact-match engine and with a descriptor leaving the resolver (``MEASURE
       parser_burst_packets_in``, ``_results``, ``_lookups``, ``_descriptors``), each asserted
       at least 1,000; ``MEASURE parser_burst_drops`` asserted 0; counters exact

Drop reasons, trap reasons and resolver rows reached
----------------------------------------------------

``random_unicast`` fails unless each of the following was reached by at least one frame whose
fate the run confirmed: a drop counts where both the model's count and the switch's drop
counter have it; a trap counts for frames received at the CPU port; a precedence row of the
action resolver chapter counts for frames received or dropped as predicted (the model
records the row that decided each frame).

* Drop reasons: receive disabled, runt, oversize, MAC error, malformed, unknown VLAN, VLAN
  filter, same port, discard entry, source discard, routing (routed frame; no prefix engine in
  this release), replication (group entry, flood and mirror; no replicator in this release),
  transmit disabled, invalid inject header.
* Trap reasons at the CPU port: reserved multicast, MAC entry with the trap action, router
  MAC without an IP header, directed inject to the CPU port, and a known-unicast frame to a
  port entry of the CPU port (trap reason none, trap header present).
* Resolver rows: 1 (malformed), 3 (directed inject), 4 (unknown VLAN; on Lab-min the traffic
  also holds VIDs beyond the VLAN table, not counted apart), 5, 6, 7, 8, 9, 10, 11, 12, 13 (to
  a MAC port, and to the CPU port counted apart), 14 (group entry), 15 (flood), and the final
  step's replication drop of a mirrored known-unicast frame.
* Not reachable from the ports, so not required: row 2 of the precedence (inject header out
  of range): the aggregator refuses every such header first and counts
  ``DROP_INJECT_HEADER`` itself, which is required above. Not produced by this release:
  ``DROP_NO_ROUTE``, ``DROP_TTL_EXPIRED``, ``DROP_EMPTY_GROUP``, ``DROP_ADMISSION``,
  ``TRAP_TTL_EXPIRED``, ``TRAP_ROUTE``, ``TRAP_COPY``.
* Untimed drops (ingress overflow, buffer exhausted, no descriptor) are reconciled, not
  required: the runs print the switch's counts of them ("untimed drop ... counted").

Targets and where they are measured
-----------------------------------

.. list-table::
   :header-rows: 1

   * - target (requirements)
     - run
     - status
   * - zero drops over 20,000 back-to-back 64-byte frames, all ports, uniform unicast
     - ``make test TB=top CFG=edge`` (``line_rate``, and ``line_rate_25g`` with the
       25GbE spacing)
     - asserted
   * - parser and lookups accept one packet per core cycle (ingress FIFOs filled, then
       released; at least 1,000 consecutive cycles)
     - ``make test TB=top CFG=edge`` (``parser_burst``)
     - asserted. The register map has no control that holds the ingress FIFOs; the
       testbench fills them by stopping the core clock while the MAC clocks run, which the
       switch sees as a core clock that pauses (no reset, no register change). The run's
       3,200 frames make the burst as long as the FIFOs allow without overflow
   * - at most 40 cycles, idle switch, last ingress word to first egress word (64 and 1,500
       bytes)
     - ``make test TB=top CFG=edge`` and ``CFG=lab`` (``idle_latency``)
     - asserted for bridged frames without edits; routed frames with edits are not measured
       (no routing and no editor in this release)
   * - full-stack parse latency at most 10 cycles
     - not measured at the top level (the parser testbench measures it)
     -
   * - incast, DWRR shares, line-rate multicast
     - none
     - not measured: no DWRR, no replicator in this release

Cover points
------------

Covergroups of ``ita_coverage`` (``dv/env``), collected in every run into
``$(BUILD)/test/top_<cfg>/<run>.dat`` (``--coverage-user``). Verilator's ``get_coverage()``
returns 0, so the figures are read from the data files: ``dv/tb/top/cov_report.sh
$(BUILD)/test/top_edge $(BUILD)/test/top_lab`` merges each folder's files with
``verilator_coverage --write`` and prints every coverpoint and cross with its bins hit, its
bins and the bins not hit. No make target calls it yet (the lead's Makefile; requested).

* ``cg_stack``: VLAN tags x MPLS labels x start lane at the parser input (``x_l2``); L3 x
  extension headers x L4 (``x_l3``); L3 x start lane (``x_lane``);
* ``cg_drop``: every drop reason of a frame dropped as predicted (bin ``r[i]`` is reason
  i + 1 of ``drop_reason_e``), by class (ingress or pipeline);
* ``cg_queue``: egress port x queue of every delivered frame (``x_pq``), and its size class;
* ``cg_coll``: cycles in which a parser stage's same-type collision output (the stage
  interface's ``o_coll``, probed read only) is high, by stage (0 Ethernet, 1 and 2 the tags,
  3 and 4 the labels, 5 IPv4/IPv6, 6 and 7 the extension headers, 8 TCP/UDP), crossed with
  egress back-pressure from a MAC (some port offering a beat its MAC does not take) and with
  back-pressure from the buffer manager on the parser's output. Every run also prints the
  counts ("same-type header collisions at the parser: ...");
* ``cg_tbl``: frames whose destination entry was written within 8 cycles of their lookup, by
  the offset of the write's execution from the lookup (``earlier`` -8 to -1, ``same`` 0,
  ``seen_after`` 1 and 2: seen by the lookup; ``unseen_after`` 3 to 8) and by the kind of
  write (install, move, remove);
* ``cg_reset``: single-domain resets by domain (receive, transmit, control, core) and whether
  a frame was taken;
* ``cg_irq``: interrupt event bits set by their events (not by IRQ_SET), masked or not.

Read from the data files of the last ``make test TB=top BUILD=... JOBS=2`` (both
configurations; 12 Edge-switch runs, 8 Lab-min runs):

.. list-table::
   :header-rows: 1

   * - item
     - Edge-switch
     - Lab-min
     - bins not hit, and why
   * - ``cg_stack.x_l2``
     - 72 / 72
     - 18 / 72
     - Lab-min: start lanes 2 to 7 do not exist (two lanes)
   * - ``cg_stack.x_l3``
     - 13 / 27
     - 13 / 27
     - the 14 bins not hit are combinations no stack has (the cross of independent
       coverpoints): extension headers with IPv4 or without L3, TCP or UDP without L3
   * - ``cg_stack.x_lane``
     - 24 / 24
     - 6 / 24
     - Lab-min: lanes 2 to 7
   * - ``cg_drop.cp_reason``
     - 14 / 21
     - 14 / 21
     - reasons 1, 14, 15 (ingress overflow, buffer exhausted, no descriptor: the model cannot
       time them, so no frame is predicted with them; they are reconciled through the
       counters), 11, 12, 13, 16 (no route, TTL, admission, empty group: not produced in this
       release)
   * - ``cg_queue.x_pq``
     - 72 / 72
     - 20 / 72
     - Lab-min: ports 5 to 8 and queues 4 to 7 do not exist
   * - ``cg_coll.x_stage_eg_bp``
     - 10 / 18
     - 0 / 18
     - Edge-switch: stages 2 (inner tag) and 7 (second extension header) cannot collide (the
       parser chapter), stages 4 (second label) and 6 (first extension header) can but were
       not hit; Lab-min: no collision is possible (the parser chapter)
   * - ``cg_tbl.x_offset_kind``
     - 10 / 12
     - 10 / 12
     - a write in the same cycle as the lookup for an install and a move (Edge-switch), for an
       install (same cycle and 1 to 2 cycles after, Lab-min); the same-cycle offset itself is
       hit on both
   * - ``cg_reset.x_kind_took``
     - 4 / 8
     - 5 / 8
     - resets that took no frame (not a goal: every kind took frames)
   * - ``cg_irq.x_bit_masked``
     - 7 / 16
     - 9 / 16
     - bit 3 (no descriptor: not provokable, see below) and bit 6 (underrun: never expected)
       in both; init done unmasked (it is set while every bit is masked after reset); the
       others are combinations of the random masks not drawn (malformed masked on both;
       Edge-switch: buffer exhausted unmasked, table-access timeout and trap unmasked)

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1

   * - corner case
     - where
   * - same-type header collision in one word while egress applies back-pressure
     - counted from the parser stages' collision outputs (``cg_coll``): on the Edge-switch
       ``random_unicast``, ``reset_traffic``, ``reset_domains``, ``table_writes`` and
       ``interrupts`` have collisions at Ethernet, the outer tag, the first label, L3 and L4,
       most of them while a MAC holds tready low (printed per run). ``line_rate`` and
       ``parser_burst`` have none: their 64-byte frames keep one start lane. Lab-min has no
       collision by construction
   * - learn or CPU write to the entry being looked up in the same cycle
     - ``table_writes``: CPU writes (indirect table access) of the entries under traffic,
       decided with the exact-match chapter's ordering rule; lookups with a write in the same
       cycle and one and two cycles later (seen) and three to eight later (not seen) are
       counted in ``cg_tbl``. A variant of the environment that moves the model's view one
       cycle earlier or later (not in the suite; Lab-min, 150 writes) failed with 11 and 12
       scoreboard errors, while the rule as written passed. No learning in this release
   * - tuser error on the last beat after cells were allocated
     - ``random_unicast`` (unicast; no multicast references in this release)
   * - enqueue and dequeue on a single-cell queue in one cycle while its shaper runs out of
       tokens
     - not at the top level (no shaper in this release)
   * - buffer exhaustion in the middle of a packet
     - ``buffer_exhaust`` (both configurations) and ``interrupts`` (Lab-min), forced and
       asserted; it also occurs now and then in ``random_unicast`` on Lab-min and is reconciled
       there

Not covered
-----------

VLAN edits (the bridging setup keeps every frame unedited); routing, multicast, mirroring
copies, learning and aging (not in this release; the placeholder drops are checked); counter
snapshot, capture and trace (not in this release); the incast, DWRR and multicast targets.
Table writes under traffic cover the exact-match entries only (the resolver's tables are
written before traffic; its chapter orders no packet against a configuration write). The
no-descriptor interrupt (bit 3) is exercised through IRQ_SET only: the shipped configurations
have as many packet descriptors as cells, so the cells run out first. The buffer-exhausted
interrupt on the Edge-switch is checked in ``buffer_exhaust`` (``interrupts`` runs its
exhaustion phase on Lab-min only, ``+exhaust=1`` runs it on the Edge-switch too). Counters
over a reset window are not compared (``reset_domains`` compares the phase after the resets
against a baseline); a reset shorter than the integration chapter's minimum is not applied.

Results of the last run
-----------------------

Run on this RTL with ``make test TB=top BUILD=<folder> JOBS=2`` (both configurations,
Verilator 5.052, the seeds of ``dv/tb/top/tb.mk``): 19 of 19 runs passed, 7 min 25 s of wall
time on the shared machine (two simulations at a time, builds included). Coverage from
``dv/tb/top/cov_report.sh`` on the same run's data files (section "Cover points").

.. list-table::
   :header-rows: 1

   * - figure
     - make target
     - Edge-switch
     - Lab-min
   * - ``MEASURE idle_latency_64B`` (target at most 40 cycles)
     - ``make test TB=top CFG=edge`` / ``CFG=lab``
     - 29 cycles
     - 28 cycles
   * - ``MEASURE idle_latency_1500B`` (target at most 40 cycles)
     - ``make test TB=top CFG=edge`` / ``CFG=lab``
     - 15 cycles
     - 15 cycles
   * - ``MEASURE line_rate_zero_drops`` (20,000 frames; target 0)
     - ``make test TB=top CFG=edge``
     - 0 frames
     - not run (Edge-switch target)
   * - ``MEASURE line_rate_25g_drops`` (20,000 frames; target 0)
     - ``make test TB=top CFG=edge``
     - 0 frames
     - not run
   * - ``MEASURE parser_burst_packets_in``, ``_results``, ``_lookups``, ``_descriptors``
       (target at least 1,000 cycles)
     - ``make test TB=top CFG=edge``
     - 3,200 cycles each (every frame of the burst)
     - not run
   * - ``MEASURE buffer_exhaust_drops`` (information; asserted at least 1)
     - ``make test TB=top CFG=edge`` / ``CFG=lab``
     - 65 frames
     - 9 frames
   * - ``table_writes``: deferred decisions, changed by a write, lookups with a write of their
       destination entry within 8 cycles (information; changed asserted at least 1)
     - ``make test TB=top CFG=edge`` / ``CFG=lab``
     - 1,533, 197, 24
     - 1,386, 517, 31
   * - same-type collision cycles at the parser (information), of them with egress
       back-pressure from a MAC
     - ``make test TB=top CFG=edge``
     - ``random_unicast`` 74 / 63, ``reset_traffic`` 69 / 50, ``table_writes`` 249 / 130,
       ``reset_domains`` 63 / 13, ``interrupts`` 5 / 1; the other runs 0
     - 0 (not possible)

The idle latency is the largest of 16 samples per size; the 1,500-byte figure is smaller
than the 64-byte one because the parse result and the lookups of a long frame are done before
its last word reaches the parser (store and forward at the ingress).

Wall time per run in that run (seconds; two simulations shared the machine at a time, so the
figures vary from run to run by a fifth or more):

.. list-table::
   :header-rows: 1

   * - run
     - Edge-switch
     - Lab-min
   * - ``model_parse``
     - 12
     - 12
   * - ``random_unicast``
     - 76
     - 35
   * - ``reset_traffic``
     - 76
     - 36
   * - ``buffer_exhaust``
     - 50
     - 9
   * - ``idle_latency``
     - 25
     - 5
   * - ``table_writes``
     - 43
     - 14
   * - ``interrupts``
     - 27
     - 9
   * - ``reset_domains``
     - 66
     - 17
   * - ``line_rate``
     - 37
     - not run
   * - ``line_rate_25g``
     - 41
     - not run
   * - ``parser_burst``
     - 30
     - not run

Reading every counter at the end of a run (266 indirect table reads through AXI4-Lite on
the Edge-switch) takes about 54,000 core cycles, 87 us of simulated time: in ``interrupts``
the last phase ends at core cycle 54,262 (87 us) and the run at 174 us. ``reset_domains``
reads the counters twice (baseline and end).
