Test plan: top level
====================

The top-level tests run the whole switch (``ita_esw``, ``CFG = `ITA_CFG``) in
``dv/tb/top/ita_tb_top.sv`` against the reference model and the scoreboard of
:doc:`verification`. Each test is one class in one file, selected by ``+test=NAME``; each run
is registered in ``dv/tb/top/tb.mk``:

* testbench ``top`` (Edge-switch and Lab-min): ``model_parse``, ``random_unicast``,
  ``reset_traffic``, ``buffer_exhaust``, ``idle_latency``;
* the same testbench, Edge-switch only (the performance targets): ``line_rate``,
  ``line_rate_25g``, ``parser_burst``.

Run them with ``make test TB=top CFG=lab`` and ``make test TB=top CFG=edge``. Every run starts from random initial state (built with
``--x-assign unique --x-initial unique``, run with ``+verilator+rand+reset+2``) with the
design's and the environment's concurrent assertions on, ends by itself (cycle watchdog
``+max_cycles``, default 3,000,000 core cycles) and passes only when it prints
``TEST PASSED``: the scoreboard, the agents' checks, the counter comparison and the test's own
checks found nothing, and no assertion fired. Measured figures are printed as
``MEASURE <name> = <value> <unit>``.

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
       reconciled with the counters; every counter against the model
   * - ``idle_latency``
     - one frame in the switch at a time, 16 frames of 64 bytes and 16 of 1,500 bytes over
       every ingress port (Ethernet / IPv4 / UDP, bridged, no edits)
     - from the last word at the parser input to the first word written into the egress FIFO
       (probes of ``ita_tb_probe``): prints ``MEASURE idle_latency_64B`` and
       ``MEASURE idle_latency_1500B`` (largest sample, cycles) and asserts at most 40 cycles
       in both configurations; every frame delivered, counters exact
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

Covergroups of ``ita_coverage``, collected in every run (data files
``$(BUILD)/test/<tb>_<cfg>/<run>.dat``; Verilator cannot report them at run time, and no
make target reads them yet, so no coverage figure is claimed here):

* header stack (tags, labels, L3, extension headers, L4) crossed with the start lane at the
  parser input (``cg_stack``);
* every drop reason, by class (``cg_drop``);
* every egress port and queue, by size class (``cg_queue``).

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1

   * - corner case
     - where
   * - same-type header collision in one word while egress applies back-pressure
     - ``random_unicast`` on the Edge-switch sends minimum-size frames with shared words under
       random tready; whether a collision occurred is not counted at the top level
   * - learn or CPU write to the entry being looked up in the same cycle
     - not at the top level (no table writes under traffic; no learning in this release)
   * - tuser error on the last beat after cells were allocated
     - ``random_unicast`` (unicast; no multicast references in this release)
   * - enqueue and dequeue on a single-cell queue in one cycle while its shaper runs out of
       tokens
     - not at the top level (no shaper in this release)
   * - buffer exhaustion in the middle of a packet
     - ``buffer_exhaust`` (both configurations), forced and asserted; it also occurs now and
       then in ``random_unicast`` on Lab-min and is reconciled there

Not covered
-----------

VLAN edits (the bridging setup keeps every frame unedited); routing, multicast, mirroring
copies, learning and aging (not in this release; the placeholder drops are checked); table
writes under traffic; interrupts and the interrupt output; counter snapshot, capture and
trace; resets of a single domain under traffic (``reset_traffic`` resets every domain);
the incast, DWRR and multicast targets.

Results of the last run
-----------------------

Run on this RTL with ``make test TB=top CFG=lab``, ``make test TB=top CFG=edge`` and
``make test TB=top CFG=edge`` (Verilator 5.052, the seeds of ``dv/tb/top/tb.mk``):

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

Every run of the three targets passed. The idle latency is the largest of 16 samples per
size; the 1,500-byte figure is smaller than the 64-byte one because the parse result and the
lookups of a long frame are done before its last word reaches the parser (store and forward
at the ingress).
