Test plan: top level
====================

The top-level tests run the whole switch (``ita_esw``, ``CFG = `ITA_CFG``) in
``dv/tb/top/ita_tb_top.sv`` against the reference model and the scoreboard of
:doc:`verification`. Each test is one class in one file, selected by ``+test=NAME``; each run
is registered in ``dv/tb/top/tb.mk``:

* testbench ``top`` (Edge-switch and Lab-min): ``model_parse``, ``random_unicast``,
  ``reset_traffic``, ``buffer_exhaust``, ``idle_latency``, ``table_writes``, ``interrupts``,
  ``reset_domains``;
* the same testbench, both configurations, for the units of this release: ``routed``,
  ``route_change``, ``mc_random`` (also as ``mc_random_s2``, ``mc_random_s3``,
  ``mc_random_mircpu``), ``edits``,
  ``learning``, ``counters``, ``shaper`` (and
  ``idle_latency`` measures routed, edited frames too);
* the same testbench, Edge-switch only (the performance targets): ``line_rate``,
  ``line_rate_25g``, ``parser_burst``, ``mc_target``;
* the same testbench, both configurations, the scheduler's targets: ``incast``, ``dwrr``
  (Lab-min with an offered load chosen from its configuration, see below);
* the same testbench, both configurations, admission at its reset state: ``slow_port``;
* the same testbench, both configurations, drops before init done and inject frames that end
  inside their header: ``early_drops``, ``inject_runt``.
* the same testbench, both configurations, the order of copies and unicast frames of one
  ingress port: ``flood_order``; Edge-switch only, a queue's cell count past 32,767:
  ``queue_cells``.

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
     - no assertion fires; no frame from before a reset leaves after init done (an
       error, also in the tolerant windows); the last phase passes the scoreboard and the
       counter check on its own (the counter banks' init zeroed the counters)
   * - ``buffer_exhaust``
     - admission thresholds off on every queue (``ALPHA`` 0, ``RESERVE`` 0, read back against
       the model; at the reset state each queue's excess would be dropped by admission before
       the buffer is full); every egress port paused (held); every MAC port sends frames of
       the largest size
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
       every ingress port (Ethernet / IPv4 / UDP, bridged, no edits); then as many routed,
       edited frames (to the router MAC, a /24 per egress port, next hops that rewrite the MAC
       addresses and push the egress tag; TTL decrement and IPv4 checksum)
     - from the last word at the parser input to the first word written into the egress FIFO
       (probes of ``ita_tb_probe``): prints ``MEASURE idle_latency_64B``,
       ``idle_latency_1500B``, ``idle_latency_routed_64B`` and ``idle_latency_routed_1500B``
       (largest sample, cycles) and asserts at most 40 cycles in both configurations; every
       frame delivered byte for byte, counters exact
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

   * - ``routed``
     - the bridging setup with flood groups and a random mirror destination, and the routing
       setup (``ita_route_setup``: next hops of every action with mirror and copy flags and
       MPLS push, swap and pop; nested IPv4, IPv6 and label routes built by the route
       programmer); 1,200 frames (seed 43), 60% routed (``ita_seq_routed``: every route depth,
       no-route addresses and labels, TTL and hop limit 0, 1, 2, 64, 255, IPv4 options and
       fragments), the rest the bridged mix; random gaps, tready 70-100%, pause. Phase A with
       the no-route, TTL and IP-exception trap bits clear, phase B with them set
     - every copy byte for byte (MAC rewrite, tags, labels, TTL, IPv4 checksum); counters;
       reached: rows 8 to 13, 18, 22, ``DROP_NO_ROUTE``, ``DROP_NEXT_HOP``,
       ``DROP_IP_EXCEPTION``, ``DROP_TTL_EXPIRED``, ``TRAP_NO_ROUTE``, ``TRAP_ROUTE``,
       ``TRAP_IP_EXCEPTION``, ``TRAP_TTL_EXPIRED``, ``TRAP_COPY``, mirror and group copies
   * - ``route_change``
     - the routing setup; routed IPv4 and IPv6 frames from every MAC port while 12 route
       changes are made one after the other (a next hop of a /24 and back, a new /25 and its
       removal, the next hop of an IPv6 /48), each built in unused nodes and committed by one
       root write, the old nodes reused only after ``TBL_LPM_STATUS`` reports drained; every
       frame decided at the cycle of its lookups (``defer_all``), the commit's cycle from the
       request bus (``track_lpm``)
     - old or new route set per frame, never a mix (either-way within one cycle of the
       commit); every commit taken by the model; at least one decision changed by a commit;
       drained within 50 status reads; no row or frame left in any source's ingress FIFO at
       quiescence (``TBL_ING_PORT``); no cell leaked. The load offers some ports more than
       they transmit (Edge-switch: ports 2 to 4 and the CPU port), so admission (its reset
       state) drops their excess, and on Lab-min ingress overflow takes frames too: counters
       reconciled as in the random runs, and per queue and source port (``check_losses``: each
       queue's drop counter against the unicast frames lost to it, the replicator's queue
       drops against the copies lost there, each receive counter against the frames lost from
       that port), the untimed drops printed by reason and by queue. Prints for information
       the parser input's cycles with a word taken, held back and without the buffer
       manager's ready while the traffic ran (per 10,000 cycles with ``+profile``)
   * - ``mc_random``
     - flood groups, the group of ``MAC_GROUP`` (random members, no exclusion), mixed egress
       tagging, ingress and egress mirror ports, a random mirror destination, entries with the
       mirror and copy flags; 1,500 frames (seed 53; the runs ``mc_random_s2`` and
       ``mc_random_s3`` the same with seeds 101 and 103, ``mc_random_mircpu`` with seed 107
       and the mirror port on the CPU port) of the bridged mix, 20% to the flagged
       entries; random gaps, tready 50-100%, pause, trap back-pressure; phase A with transmit
       disabled on port 1
     - every copy per port, queue and ingress port in order (unicast and replicated flows
       apart), byte for byte; counters including the replicator's tables; reached: rows 18
       (mirror, copy), 20, 22, copies of every kind, ``TRAP_COPY``, ``DROP_TX_DISABLED``
   * - ``edits``
     - mixed egress tagging; 800 frames (seed 59), half bridged (untagged, one or two tags,
       S-tag or C-tag outer, priority tags, IPv4, IPv6, no IP; unicast and broadcast), half
       routed with MPLS (label routes that swap, pop, push; IP routes whose next hops push);
       tready 100%
     - every copy byte for byte; counters strict; reached: outer-tag push, pop, rewrite, none;
       MPLS push, swap, pop and none on routed copies
   * - ``learning``
     - learning on every VLAN and MAC port, hardware mode; stations unknown, then learned (one
       frame each), then moved (half of them), then aged (aging on, half of them idle);
       every frame decided at the cycle of its lookups
     - frames to unknown stations flooded, to learned ones unicast, to moved ones at the new
       port, to aged ones flooded again (either-way where the learn write's cycle is open);
       every station's entry read back at the place the model computes (valid, dynamic, its
       port; invalid after aging); the exact-match event counters: inserts and moves equal the
       model's, no failure, no dropped event, age-outs equal the idle stations; counters strict
   * - ``counters``
     - flood groups, mirror, flagged entries and the routing setup, odd MAC ports with a
       smaller maximum (1,518 bytes, Lab-min 300); phase 1: 600 random bridged, routed and
       injected frames (seed 67) with tuser errors, runts, oversize frames, header faults and
       invalid inject headers, receive disabled on port 0 and transmit disabled on port 2,
       tready 80-100%, short pauses; a snapshot request; phase 2: 600 frames more; phase 3: a
       storm of one-beat runts with tvalid held high on every MAC port (400 per port, a good
       frame in every 40); phase 4: congestion of port 0 (every other MAC port sends frames of
       its maximum, at most 1,500 bytes, with tvalid held high; port 0's MAC takes 30% of the
       beats; 60 frames per port, on the Edge-switch 30 with port 0's queues at the smallest
       dynamic admission threshold)
     - every counter table (port, queue, drop reason, the replicator's copies and copy drops,
       the exact-match events) equal to the model's counts after phases 2 and 3 (strict: no
       untimed drop), and the snapshot values equal to the model's counts of phase 1; the
       snapshot count advanced by one; every drop reason that phases 1 to 3 produce (receive
       disabled, runt, oversize, MAC error, malformed, unknown VLAN, VLAN filter, same port,
       discard entry, source discard, no route, TTL expired, next-hop drop, IP exception,
       transmit disabled, invalid inject header) counted by the switch and the model; phase
       4: at least one untimed drop (admission, buffer exhausted, ingress overflow), every
       counter reconciled with the frames lost (non-strict comparison)
   * - ``trace``
     - bridging setup with flood groups, routing setup; the mirror copy of the last MAC port
       goes to a queue whose admission is closed (ALPHA 15, RESERVE 0); a group with source
       exclusion and one entry; background frames from the other MAC ports; traced inject
       frames of every kind in turn: bridged, flooded, routed, multicast, trapped, dropped at
       the resolver, at admission (directed to the closed queue), a copy dropped at the
       replicator (the mirror copy), no copy at all at the replicator, directed (CPU port
       included), dropped by the aggregator (runt, invalid inject header); six batches that
       fit the record buffer, one overfilled in stop mode, one in wrap mode (seed 89)
     - the tables' error answers; per batch WPTR, WRITTEN, LOST_FULL, LOST_BUSY 0, COMPLETE
       and IRQ_OBS_TRACE against the model's records; every record read by table access
       equal to the model's record of that frame and stage (per copy for the copy stages),
       with timestamps not decreasing along each frame and copy, one head cell in BM, ENQ
       and DEQ, DEQ's sojourn equal to its timestamp less ENQ's; FULL and LOST_FULL in stop
       mode, WRAPPED and nothing lost in wrap mode, every record read one of the model's;
       every copy predicted enqueued received, none from the closed queue; counters
       reconciled at the end. Not compared: timestamps and cell pointers (checked for
       consistency only), the editor record's TTL and VID, destination fields that the
       action does not use
   * - ``capture``
     - bridging setup with flood groups and random traffic classes, routing setup, odd MAC
       ports with a smaller maximum; random bridged (tuser errors, runts, oversize, no header
       faults), routed and injected frames, 150 per round (Edge-switch 300 in the first two
       rounds, 150 in the others); 16 rounds
       alternating one-shot and wrap: word 0 matches every frame (mask zero) in the first two
       rounds, then holds one condition per round (source port, destination port, group,
       drop reason at the join, trap reason, VID, IP protocol, L4 port bits, IPv6, a tag, MAC
       destination and source, IPv4 source and IPv6 destination bits), the other words
       random; then the freeze round (seed 97)
     - the tables' error answers and CAPS; per round MATCHED, TRIGGERED, STOPPED or WRAPPED,
       WRITTEN, WPTR, NOREC_FULL, NOREC_SLOT 0 and IRQ_OBS_CAPTURE against the model; every
       entry the mode keeps holds the bytes and metadata of a distinct matching frame (SEQ
       by entry, TS not decreasing with SEQ), per source the oldest (one-shot) or newest
       (wrap) matching frames; entries not written read zero (Edge-switch: the first four
       past the written ones and the last; of the written entries all bytes of every fourth
       and the first 32 bytes of the others); no further interrupt in wrap mode; every
       condition matched some frame, a one-shot round stopped, a wrap round overwrote; freeze:
       the snapshot equals the model's counts at the trigger frame (sent alone on the idle
       switch) while the live counters go on (strict)
   * - ``obs_exact``
     - bridging setup with flood groups, the group of MAC_GROUP, an ingress mirror port, the
       entries with mirror and copy flags of ``mc_random``, random traffic classes (seed 109).
       Phase 2: pause held on every MAC port, 30 (Edge-switch 100) unicast frames between MAC
       ports held in their queues, then released. Phases 3 and 4: 800 frames of the
       ``mc_random`` mix each, egress tready 15-60 %, pause episodes (10 % of them 1,500
       cycles), ingress gaps; bin edges ascending over 6 to 6,000 cycles (phase 3), then out
       of order with two equal and two zero (phase 4); meanwhile reads and clear-reads of
       watermarks and bins (mostly of queues that hold cells), snapshots read at the bins
       with a dequeue event within 4 cycles of the snapshot cycle and at two random queues.
       Phase 5: the other MAC ports send 300 (Edge-switch 60) short frames each to port 0
       with tvalid held high, the reads mostly watermarks of the queues being dequeued
     - against ``ita_mdl_obs`` (queue manager enqueues, dequeue requests and responses, the
       model's own cycle counts): the edges' reset values; every queue's watermark (MAX, CUR)
       exactly at every read, under traffic too; the buffer's exactly in phase 2 (while held
       and after the drain), elsewhere at least the cells the queues hold and at most the
       buffer, CUR 0 at quiescence; every bin's snapshot value exactly; live bins under
       traffic between the events issued before the request and by the answer; at the end of
       each phase the bins of every queue dequeued in it and of four other queues exactly
       (snapshot value, then live value with clear); every bin reached by some dequeue;
       counters reconciled, no cell leaked. Edge-switch: 300 frames per phase, 100 held, 60
       per port in phase 5
   * - ``trace_copies``
     - bridging setup without floods; a group of every port (CPU port included) and the
       longest group (Lab-min the whole replication list, 32 entries, so 34 copies with the
       mirror and CPU copies; Edge-switch 96 entries), both reached with the mirror and
       copy-to-CPU flags; traced inject frames sent back to back, 3 background unicast frames
       each; stop mode fitted (Lab-min 1 frame of 7 copies, Edge-switch 8 frames of 11 and
       one of 98), stop mode overfilled, wrap mode with two frames of the longest group, a
       batch with one port paused (seed 113)
     - WRITTEN, WPTR, LOST_FULL, FULL, WRAPPED as the records predicted, LOST_BUSY 0,
       COMPLETE the records with LAST, IRQ_OBS_TRACE; every record read against the model's
       (as ``trace``); the slot order (TS, then stage); each enqueued copy's ENQ record one
       cycle after its MCR record; the second traced frame's ING record before the first
       one's TX record of the paused port (no traced frame waits); every predicted copy
       received; counters strict
   * - ``cap_join``
     - bridging setup without floods; a group listing the MAC ports in turn over the whole
       replication list (Lab-min 32 entries, Edge-switch 64); bursts of 12 short frames (60
       to 100 bytes) per MAC port with tvalid held high, three in four to the group, four
       bursts per round; rounds: wrap with a mask-zero trigger, one-shot, wrap with the
       trigger moved to "action group" on word 1 while frames are in flight (seed 127)
     - CAPS (entries, 32 spare slots); MATCHED (every frame, or between the group frames and
       every frame in the third round), WRITTEN, NOREC_FULL, NOREC_SLOT 0, WRAPPED or
       STOPPED; every entry VALID with the SEQ its mode gives, no SEQ twice or missing, the
       bytes of a distinct frame of the round and the model's metadata (WORDS 0001, or 0010
       for a group frame after the change); the most frames parsed and not yet joined (probe)
       above 8; counters reconciled (copies dropped for lack of descriptors), no cell leaked
   * - ``shaper``
     - queue 0 of port 1 shaped to 10,240 rate units (2.5 bytes per cycle), port 2 shaped to
       8,192 (2 bytes per cycle), burst 256; two ports each send 64- to 128-byte frames at
       line rate to each shaped port; a window of 60,000 core cycles after 100 frames
     - ``MEASURE shaper_queue_rate_error`` and ``shaper_port_rate_error`` (basis points of the
       programmed rate, counted at the MAC output) asserted at most 100 (the specification's
       1 %); the chapter's bound for the window printed
   * - ``mc_target`` (Edge-switch)
     - a group of the eight MAC ports without exclusion; port 0 sends 2,000 256-byte frames
       with the 25GbE spacing to it; tready 100%
     - ``MEASURE mc_target_ingress_drops`` (every drop counter) and ``mc_target_copies_lost``
       asserted 0; 16,000 copies, each in frame order per port, byte for byte
   * - ``incast``
     - Edge-switch: ports 1-7 send 120 1,500-byte frames each to port 0 with the 25GbE
       spacing, port 0 sends 120 to ports 1-7; port 0's queues limited to 4,096 cells
       (admission port limit). Lab-min: ports 1-3 send 120 1,500-byte frames each to port 0 at
       3/5 of line rate (125 idle beats after each frame's 25GbE spacing), port 0 sends 200 to
       ports 1-3 at line rate; port 0's queues limited to 48 cells (see `Lab-min load of the
       scheduler targets`_)
     - ``MEASURE incast_port0_idle_cycles`` (transmit cycles of port 0 without a beat while its
       queues hold a packet, from its first beat to the end of the ingress traffic) asserted
       0; ``MEASURE incast_lost_to_other_ports`` asserted 0; frames to port 0 reconciled with
       the admission drops
   * - ``slow_port``
     - admission at its reset state (read back against the model first: every queue alpha 1
       and a reserve of one cell, no port limit, the reserve sum); bridging, every frame in
       queue 0. Port 2's MAC takes 20 % of the beats and pauses often, half the pauses 3,000
       cycles long; every other MAC port sends 160 frames, every second one (1,500 bytes) to
       port 2 and the others (64 to 1,500 bytes) to random other ports that are not port 2;
       port 2 sends 160 to the others. Edge-switch: every port at line rate with the 25GbE
       spacing; Lab-min: every port at about 3/5 of line rate (within what its core
       carries). About two thirds of a source's bytes go to port 2, so it is offered about 4.6
       (Lab-min 1.2) ports' worth of line rate and takes less than a fifth of one. Then port 2
       takes every beat and the switch drains
     - frames not to port 2 never lost (``MEASURE slow_port_lost_to_other_ports`` asserted 0),
       in order, byte for byte; frames to port 2 lost only to admission: no
       ``DROP_BUF_EXHAUSTED``, ``DROP_ING_OVERFLOW`` or ``DROP_NO_DESCRIPTOR`` counted, at
       least one ``DROP_ADMISSION`` (``MEASURE slow_port_admission_drops``) and exactly as many
       as frames lost, port 2's queue 0 drop counter equal to them and every other queue's 0;
       every counter against the model, ``check_losses``; no cell leaked. The lowest free and
       shared free cell counts read while the traffic runs printed for information
   * - ``early_drops``
     - phase 1: every reset released in one core cycle; every MAC port sends frames of 60 to
       300 bytes back to back (tvalid held high) from the first receive cycle after the
       release for ``+window`` core cycles (Lab-min 700, Edge-switch 2,400: longer than the
       counter sweep of total queues x 8 cycles, shorter than the prefix-match engine's init
       sweep of 1,280 and 39,424 cycles); the first frame of each port has its first beat in
       that first receive cycle, while the port's synchronized reset is still low, so by the
       ingress chapter's rule (a frame taken only after a cycle without tvalid or a last beat
       since the reset) it is no frame and is neither counted nor offered to the model.
       Phase 2: receive disabled on every port, frames back to back, the core reset asserted
       under them and held 60 core cycles or more while they go on; the frames end, the reset
       is released in the idle gap, and 16 core cycles later the frames start again for the
       same window (every one of them counted: no frame straddles the release)
     - each phase: a STATUS read after the last frame must show INIT_DONE 0 (else the run
       fails: it could not tell which frames came before init done); after init done every
       counter table (ports, queues, drop reasons, replicator and exact-match tables) equal
       to the model's (strict), which counts every frame once as ``DROP_RX_DISABLED`` with its
       bytes and nothing else; IRQ_STATUS equal to the model's (INIT_DONE and ING_DROP);
       ``evt_lost`` of TBL_ING_PORT 0 on every MAC port; at least one counted frame per port
       that ended within the counter sweep
   * - ``inject_runt``
     - after the init sweep, IRQ_STATUS cleared; phase A: eight inject frames of 9 to 16
       bytes (each length once): beat 1 a valid inject header (pipeline mode with port 0, or
       directed mode with a port up to the CPU port and a queue below the configuration's),
       beat 2 the last with 1 to 8 bytes of tkeep; phase B, the controls: eight frames of 1 to
       8 bytes (the header's first beat only) and eight with a valid header and a payload of 1
       to 59 bytes
     - after each phase: every counter table equal to the model's (strict): phase A
       ``DROP_RUNT`` 8 packets and 0 bytes and nothing else; phase B also
       ``DROP_INJECT_HEADER`` 8 packets and 0 bytes and ``DROP_RUNT`` 8 more with the
       payloads' bytes; IRQ_STATUS equal to the model's (ING_DROP only), cleared after each
       phase
   * - ``dwrr``
     - Edge-switch: port 1's eight queues in the DWRR group, weights 1, 2, 3, 5, 7, 9, 11, 13
       (quantum weight x 256 bytes), each queue limited to 400 cells by admission. Lab-min:
       port 1's four queues, weights 2, 5, 9, 13 (quantum weight x 128 bytes), each queue
       limited to 40 cells. Both: two ports send tagged 64- to 200-byte frames at line rate,
       queue by PCP, in proportion to the weights (twice the port's rate); a window of 20,000
       frames after the first 1,000
     - ``MEASURE dwrr_share_error_q<i>`` and ``dwrr_max_share_error`` (basis points, relative
       to the weight share) asserted at most 200 (2 %); the cycles in the window with a queue
       of the group empty printed
   * - ``flood_order``
     - bridging without floods, one host per port, every frame in queue 0, admission
       thresholds off; the untagged VLAN's flood group lists ports 2 to NPORTS - 1 twice and
       then port 1 (Edge-switch 13 entries, Lab-min 5); station S on port 1. Phase 1: port 0
       sends 120 frames of 64 to 192 bytes with tvalid held high, unknown destinations
       (flooded) and S in turn. Phase 2a: 120 64-byte frames to station D, unknown at first;
       after 20 have been sent D is written as a static entry to port 1. Phase 2b: station M
       on port 1 with the mirror flag (mirror port 2, queue 0); 120 64-byte frames to M; after
       30, 60 and 90 the entry is written again without, with and without the mirror flag.
       Phase 3: phase 1's traffic again. In phases 2b and 3 port 2 sends 120 64-byte
       frames (0 to 8 idle beats apart) to a group of 16 entries all for port 2 with the
       ingress port excluded: no copy, one ``DROP_EMPTY_GROUP`` each, 16 replicator cycles
       each. Tready always, no pause (seed 137)
     - arrival order per egress port, queue and ingress port over every received copy, unicast
       frames and copies of the replicator alike (the architecture chapter, "Ordering and flow
       control"): no copy of a later frame leaves before a copy of an earlier frame of its
       list, checked by the test from the frames each port had delivered before each copy
       (the scoreboard checks the same order in its order lists); every inversion counted
       per phase (``MEASURE flood_order_inversions``, asserted 0), those within one flow
       apart; every copy byte for byte, none lost (not lossy); D's frames decided both flooded
       and unicast, M's both mirrored and not (else the write did not land while frames
       flowed); every announced write seen on the request bus; counters strict, the
       replicator's included; no cell leaked
   * - ``queue_cells`` (Edge-switch)
     - two groups of 16 replication-list entries, all for port 1 (group A) or all for port 2
       (group B), both ports paused (held); port 0 sends one 9,000-byte frame (141 cells) at a
       time. Round A: ALPHA 0 and RESERVE 0 on every queue, 16 frames to group A (256 copies,
       36,096 cells in one queue); probe A: alpha 2 on that queue and one more frame. Round B:
       alpha 8 on every queue, 16 frames to group B; probe B: a reserve on an idle queue that
       leaves a shared pool of 2,000 cells, one more frame. Then both pauses released (seed
       139)
     - after every frame and probe, against the test's own count of the occupancy and the
       buffer manager chapter's admission rule: TBL_QM_QUEUE packets, and cells equal to the
       occupancy up to the field's maximum (the field width of the queue manager's table
       layout); TBL_OBS_WM CUR and MAX of the queue equal to the occupancy (16-bit fields),
       the buffer's CUR the cells held; rounds A and B admit every copy; each probe's threshold
       lies between the occupancy and the occupancy less 32,768, so all 16 probe copies are
       dropped for admission (TBL_OBS_MC_CNT and TBL_OBS_MC_DROP_CNT); every decision at least
       two frames' cells from its threshold; no assertion fires (the queue manager's cell count
       range among them). After the drain every admitted copy delivered byte for byte and in
       order, no probe copy, both queues 0 packets and 0 cells, the watermarks' CUR 0 and MAX
       the highest occupancy, counters against the model, no cell leaked
       (``MEASURE queue_cells_highest_occupancy``). Not run on Lab-min: a queue holds at most
       one copy per packet descriptor (256) of at most 32 cells, 8,192 cells, below the
       count's range

Lab-min load of the scheduler targets
-------------------------------------

The incast and DWRR targets are stated for the Edge-switch (architecture, "Measurement points
for the customer's targets"); Lab-min runs them with the same pass criteria (port 0 never
idle while its queues hold data, no frame to the other ports lost; every share within 2 % of
its weight share over 20,000 frames) and an offered load chosen from its configuration:
4 MAC ports, 4 queues per port, a 128-bit core that carries 80 Gb/s (less than its four
ports at line rate) and a buffer of 256 cells of 64 bytes.

* ``incast``: four ports at line rate would offer about 99 Gb/s of frame bytes to a core
  that carries 80 Gb/s, so ingress overflow would take frames whatever their destination,
  also frames to ports 1-3, which the target forbids; the overflow would then be the core's
  limit, not the scheduler's. Ports 1-3 therefore send at 3/5 of line rate and port 0 at line
  rate: 2.8 ports' worth of line rate (about 69 Gb/s) into the core, and 1.8 times port 0's
  rate towards port 0, which stays congested. Port 0 sends 200 frames against the 120 of
  each other port, so that it sends for as long as they do. Port 0's admission limit is 48
  cells, two 1,500-byte frames of 24 cells: with a frame in writing at each of the four
  ports, one frame of each other port queued or in transmission and port 0's frame in
  transmission the buffer holds at most 240 of its 256 cells, so the excess towards port 0
  is dropped by admission at port 0 and never by buffer exhaustion.
* ``dwrr``: the four queues of port 1 with distinct weights 2, 5, 9, 13 and quantum_shift 1
  (quanta of 256 to 1,664 bytes, each at least the largest frame sent, 200 bytes); each
  queue admits up to 40 cells (2,560 bytes, more than the largest quantum, so a queue in its
  turn does not run dry), 160 of the 256 cells reserved, the rest left for the frames in
  writing and in transmission. Two ports at line rate offer about 50 Gb/s, within what the
  core carries, twice port 1's rate.

Drop reasons, trap reasons and resolver rows reached
----------------------------------------------------

``random_unicast`` fails unless each of the following was reached by at least one frame whose
fate the run confirmed: a drop counts where both the model's count and the switch's drop
counter have it; a trap counts for frames received at the CPU port; a precedence row of the
action resolver chapter counts for frames received or dropped as predicted (the model
records the row that decided each frame).

* Drop reasons: receive disabled, runt, oversize, MAC error, malformed, unknown VLAN, VLAN
  filter, same port, discard entry, source discard, no route (routed frames; no route is
  written in this run and the no-route trap bit is clear), empty group (the flood groups and
  the group of ``MAC_GROUP`` are left empty in this run), transmit disabled, invalid inject
  header.
* Trap reasons at the CPU port: reserved multicast, MAC entry with the trap action, router
  MAC without MPLS or IP, directed inject to the CPU port, and a known-unicast frame to a
  port entry of the CPU port (trap reason none, trap header present).
* Resolver rows: 1 (malformed), 3 (directed inject), 4 (unknown VLAN; on Lab-min the traffic
  also holds VIDs beyond the VLAN table, not counted apart), 5, 6, 7, 8 (no route), 14
  (router MAC without MPLS or IP), 15, 16, 17, 18 (to a MAC port, with a mirror request from
  the mirror port, and to the CPU port, each counted apart), 19 (empty group entry), 21
  (empty flood group).
* Not reachable from the ports, so not required: row 2 of the precedence (inject header out
  of range): the aggregator refuses every such header first and counts
  ``DROP_INJECT_HEADER`` itself, which is required above. Rows 9 to 13, 20, 22 and the route,
  TTL and IP-exception reasons are required by ``routed`` and ``mc_random`` (their own
  "reached" lines); ``DROP_ADMISSION`` and the other untimed drops are reconciled, not
  required.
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
       bytes), bridged and routed with edits
     - ``make test TB=top CFG=edge`` and ``CFG=lab`` (``idle_latency``: ``idle_latency_64B``,
       ``_1500B``, ``idle_latency_routed_64B``, ``_routed_1500B``)
     - asserted (the routed frames: MAC rewrite, tag push, TTL decrement, IPv4 checksum)
   * - full-stack parse latency at most 10 cycles
     - not measured at the top level (the parser testbench measures it)
     -
   * - line-rate 1-to-8 multicast of 256-byte frames from one port, no ingress drop
     - ``make test TB=top CFG=edge`` (``mc_target``)
     - asserted: every drop counter 0, every copy delivered in frame order (the group returns
       a copy to port 0 itself, as the specification's measurement point has it)
   * - 7-to-1 incast of 1,500-byte frames: the congested port never idle while its queues
       hold data, no other port loses a frame
     - ``make test TB=top CFG=edge`` and ``CFG=lab`` (``incast``)
     - asserted: idle transmit cycles of port 0 with a packet queued, counted from its first
       beat to the end of the ingress traffic, equal 0; no frame to the other ports lost. The
       run sets an admission port limit on port 0 (Edge-switch 4,096 cells, Lab-min 48), so
       that the incast's excess is dropped there and not by buffer exhaustion; Lab-min with
       the load of `Lab-min load of the scheduler targets`_
   * - DWRR shares within 2 % of the weights over 20,000 mixed-size frames
     - ``make test TB=top CFG=edge`` and ``CFG=lab`` (``dwrr``)
     - asserted per queue (relative error of the byte share against the weight share);
       Lab-min over its four queues
   * - shapers within the specification's tolerance (1 % of the programmed rate)
     - ``make test TB=top CFG=edge`` and ``CFG=lab`` (``shaper``)
     - asserted for one queue shaper and one port shaper over a window for which the
       scheduler chapter's bound, counted at the MAC output, is below 1 %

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

Read from the data files of the ``make test TB=top BUILD=... JOBS=2`` of the previous
release (both configurations; 12 Edge-switch runs, 8 Lab-min runs); the coverage of the runs
added for the units of this release has not been read yet (``cov_report.sh`` was not run on
them):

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
       scoreboard errors, while the rule as written passed. Learn writes: ``learning`` makes
       them under traffic, but the exact-match chapter gives the learn engine's write no
       fixed cycle, so a lookup near one is predicted either way and the same-cycle case is
       not forced at the top level (the exact-match testbench is the place for it)
   * - tuser error on the last beat after cells were allocated
     - ``random_unicast`` (unicast) and ``mc_random`` (3% of its frames carry the error, among
       them floods and group frames, which the buffer manager aborts before the replicator:
       no copy, counted once); counted by the model, not by a cover point
   * - enqueue and dequeue on a single-cell queue in one cycle while its shaper runs out of
       tokens
     - ``shaper`` sends 64- to 128-byte frames (one or two cells) to a shaped queue that its
       shaper keeps short; the situation is likely there but is not detected or counted at the
       top level (the scheduler testbench is the place that forces it)
   * - buffer exhaustion in the middle of a packet
     - ``buffer_exhaust`` (both configurations) and ``interrupts`` (Lab-min), forced and
       asserted; it also occurs now and then in ``random_unicast`` on Lab-min and is reconciled
       there

Not covered
-----------

Counter snapshot is checked (``counters``), the capture buffer (``capture``, ``cap_join``)
and the trace records (``trace``, ``trace_copies``, and one traced frame through the driver in
``driver``) against the model; watermarks and latency histograms against the model's own cycle
counts by ``obs_exact`` (``driver`` checks sums and bounds through the C driver). Not checked
at the top level: the buffer-wide watermark exactly outside ``obs_exact``'s phase with every
frame held (elsewhere its bounds), a histogram edge written under traffic, a live bin read
under traffic exactly (bounds; exact at quiescence and through the snapshot); the capture
buffer's interrupt pulse on STOPPED apart from the first match's; the Edge-switch's largest
traced frame (4,098 copies; ``trace_copies`` takes 98); the timestamps of trace and capture
records (consistency only, and the tracer's slot order). The inner-tag operation (``vlan1_op``) is
never set by the resolver or the replicator, so no top-level run reaches it. Learn-notify mode,
the learn rate limit and a full learn queue are not exercised at the top level (the
exact-match testbench's). Table writes under traffic cover the exact-match entries and route
commits only (the other tables are written before traffic; their chapters order no packet
against a configuration write). The no-descriptor interrupt (bit 3) is exercised through
IRQ_SET only: the shipped configurations have as many packet descriptors as cells, so the
cells run out first. The buffer-exhausted interrupt on the Edge-switch is checked in
``buffer_exhaust`` (``interrupts`` runs its exhaustion phase on Lab-min only, ``+exhaust=1``
runs it on the Edge-switch too). Counters over a reset window are not compared
(``reset_domains`` compares the phase after the resets against a baseline); a reset shorter
than the integration chapter's minimum is not applied. The older runs (``random_unicast``,
``reset_traffic``, ``table_writes``, ``interrupts``, ``reset_domains``, ``buffer_exhaust``)
do not read the replicator's and the exact-match engine's counter tables.
Admission at its reset state (alpha 1, a reserve of one cell) is run with one congested queue
of one port (``slow_port``, ``route_change``, ``incast``'s port 0 with its port limit); several
congested queues of one port without a port limit (which together may hold up to
``k/(k+1)`` of the shared pool) are not run at the top level. ``check_losses`` (losses per
queue and per source port against the counters) runs in ``route_change`` and ``slow_port``
only; the other lossy runs reconcile the totals.
The scoreboard takes a frame's dequeue note only for a frame it checks: an aborted frame that
it tolerates in a reset window leaves its note, so a later copy of the same frame to the same
port (two queues) would be given that note's queue (found by reasoning, not met in a run).

Results of the last run
-----------------------

One ``make test TB=top CFG=lab`` and one ``make test TB=top CFG=edge`` (``JOBS=4`` each, both
at once) on the tree of 07:34 UTC, with every unit of this release in it, on a shared machine
under a load of 15 to 22 on 8 cores. The Edge-switch's ``dwrr`` was started from the same
build beside ``make`` (same plusargs, run script time limit 1,700 s) so that it could end in
time. Wall times are from the start of each run's log to its result, under that load; a run
marked *not finished* had no verdict when this section was written, and is no pass.

.. list-table::
   :header-rows: 1

   * - run
     - Lab-min
     - Edge-switch
   * - ``model_parse``
     - pass (45 s)
     - pass (60 s)
   * - ``random_unicast``
     - pass (285 s)
     - pass (537 s)
   * - ``reset_traffic``
     - pass (276 s)
     - pass (571 s)
   * - ``buffer_exhaust``
     - pass, ``MEASURE buffer_exhaust_drops = 8 frames`` (90 s)
     - pass, ``MEASURE buffer_exhaust_drops = 65 frames`` (500 s)
   * - ``idle_latency``
     - pass: ``MEASURE idle_latency_64B = 35``, ``_1500B = 19``, ``_routed_64B = 36``,
       ``_routed_1500B = 20`` cycles (target at most 40; 97 s)
     - pass: 36, 19, 36, 19 cycles (405 s); the prefix-match engine's RAM assertion at 800 ps
       of the earlier builds did not fire in any Edge-switch run of this build
   * - ``table_writes``, ``interrupts``
     - pass (79 s, 85 s)
     - pass (108 s, 77 s)
   * - ``reset_domains``, ``driver``
     - pass (138 s, 249 s)
     - pass (169 s, 439 s)
   * - ``routed``, ``edits``, ``learning``, ``counters``
     - pass (225 s, 89 s, 55 s, 86 s)
     - ``routed`` pass (221 s), ``edits`` pass (126 s), ``learning`` pass (150 s: the model's
       aging window with the period taken as at least 2), ``counters`` stopped unfinished at 08:06
       UTC (no verdict)
   * - ``shaper``
     - pass: ``MEASURE shaper_queue_rate_error = 5 basis_points``, ``shaper_port_rate_error
       = 1 basis_points`` (target at most 100; 43 s)
     - stopped unfinished at 08:06 UTC (no verdict)
   * - ``route_change``
     - fail (271 s): untimed drops counted 5,147 (ingress overflow 978, buffer exhausted
       4,169), frames lost whole counted 4,169. The scoreboard's fault: a frame that an
       ingress overflow takes never reaches the lookups, so with ``defer_all`` it stayed
       undecided and its copies pending, and ``finish()`` did not count it as lost. Fixed in
       the scoreboard (such a frame and its copies are lost at ``finish()``); the rerun (same
       seed, a Lab-min build of the tree with the fix, 72 s): pass, 12 commits, 691 of 13,731
       deferred decisions changed by a commit, 5,049 frames lost whole against 5,147 untimed
       drops less 98 predicted drops they took, every counter equal, every cell free
     - fail (277 s): at ``finish()`` 20 frames (the error limit; ids from 10,727, ports 0
       and 2) whose lookups were never seen at the resolver, in a strict run (no ingress
       overflow allowed on the Edge-switch); the counter check did not run (the error limit
       ended the run). Not decided: an ingress overflow the Edge-switch must not have, or
       frames the core-bus monitor missed
   * - ``mc_random``
     - fail (238 s), 11 scoreboard errors: on frames with a group entry for the CPU port, the
       mirror copy to the CPU port (queue 3) and the copy to the CPU (queue 0), a copy leaves
       the CPU port with trap reason 0 where only the copy to the CPU (trap reason
       ``TRAP_COPY``) is still pending (frames 215, 495, 921), and copies leave after a later
       copy of their list (frames 112, 162, 215, 387, 495, 921). The model and the scoreboard
       follow the multicast replicator chapter ("Candidates and copy order": list entries,
       then the mirror copy, then the copy to the CPU, which carries the descriptor's
       ``TRAP_COPY``); the resolver's own assertion (copy to the CPU if and only if
       ``TRAP_COPY``) did not fire, so the reason is lost after the resolver: a design fault,
       not located to one unit here. Located since, in the scoreboard, not the design (the
       multicast replicator chapter, "Verification status"): the switch sent every copy as
       the model predicts, and the scoreboard took the mirror copy's frame (queue 3) for the
       list entry's (same bytes, queue 0); fixed, the run passes
     - pass (195 s)
   * - ``line_rate``, ``line_rate_25g``, ``parser_burst``
     - (Edge-switch only)
     - ``line_rate`` and ``line_rate_25g`` stopped unfinished at 08:06 UTC, ``parser_burst``
       not started: no verdict
   * - ``mc_target``, ``incast``
     - (Edge-switch only)
     - not started: no verdict
   * - ``dwrr``
     - (Edge-switch only)
     - pass: ``MEASURE dwrr_max_share_error = 17 basis_points`` (per queue 5, 8, 12, 15, 10, 12,
       17, 10; target at most 200) over 20,000 frames, 538,206 core cycles, no cycle of the
       window with a queue of the group empty; 804 s (started beside ``make``)

Wall time: the ten-minute aim of the CI suite (``make -j8``) was not met and not measured as
one suite: the Edge-switch runs alone took the times above under a load of about 20, and the
earlier ``dwrr`` took 2,134 s under a load of about 25, this one 804 s. ``dwrr`` simulates
about 1 ms of Edge-switch time (20,000 frames of 64 to 200 bytes on one 25 Gb/s port after
1,000 warm-up frames, plus the fill and the drain); the frame count is the requirements' and
stays. No run was shortened in this release (warm-up, idle phases and the coverage data of
every run are as before); ``dwrr`` does not fit a ten-minute suite.

Admission at its reset state, egress queues from the dequeues, ``route_change`` (this revision)
-----------------------------------------------------------------------------------------------

This revision turns the buffer manager's dynamic per-queue thresholds on out of reset (alpha
1, a reserve of one cell per queue; the buffer manager chapter, "Enqueue stage and admission"),
makes the scoreboard take the queue of every received frame from its dequeue, and reconciles
``route_change``'s drops. Single runs (``dv/run_test.sh`` with the plusargs of
``dv/tb/top/tb.mk``) from builds of the tree of 18:53 UTC (Lab-min) and 19:00 UTC
(Edge-switch), on a shared machine under a load of 18 to 50 on 8 cores:

* ``slow_port``, Lab-min: pass. 640 frames offered, 208 frames to port 2 lost, each a
  ``DROP_ADMISSION`` charged to port 2's queue 0 (``MEASURE slow_port_admission_drops = 208
  frames``), ``MEASURE slow_port_lost_to_other_ports = 0 frames``, no exhaustion, ingress
  overflow or descriptor drop; port 2 transmitted 32 frames while congested and after; the
  lowest free-cell count read was 66 and the lowest shared pool 47 of 256 cells (28 reads);
  every cell free at quiescence.
* ``slow_port``, Edge-switch: pass. 1,280 frames, 207 admission drops, all on port 2's queue
  0 (``MEASURE slow_port_admission_drops = 207 frames``, ``slow_port_lost_to_other_ports = 0
  frames``); lowest free cells 8,142 and lowest shared pool 8,070 of 16,384 (17 reads): the
  congested queue stopped at about half of the shared pool, as alpha 1 sets it; 214 s of CPU.
* ``route_change``, Lab-min (seed 47): pass. 12 commits, 806 of 14,702 deferred decisions
  changed by a commit; 604 ``DROP_ADMISSION`` (queue 0 of port 0: 84, the CPU port's queue 0:
  520), no ingress overflow (the earlier revision's run, thresholds off: 978 ingress overflows
  and 4,169 exhaustion drops); 615 frames lost whole (604 unicast, each one of those drops;
  11 replicated) and 737 copies lost, matching the replicator's queue drop counts of their
  queues (16 and 743); every counter equal, every cell free.
* ``route_change``, Edge-switch (seed 47): pass (it was a known failure with 9,298
  ``DROP_BUF_EXHAUSTED`` drops). 12 commits, 2,093 of 38,654 deferred decisions changed by a
  commit, drained within the bound after every commit; 6,359 ``DROP_ADMISSION``, no other
  untimed drop; 6,359 unicast frames lost, each charged to its queue (port 3 queue 0: 1,647,
  port 4 queue 3: 3,251, the CPU port's queue 0: 1,461); 1,209 replicated frames lost whole
  and 2,508 copies lost, each copy a replicator queue drop of its queue (port 2 queue 0:
  1,279 = 1,209 + 70, the CPU port's queue 0: 3,647 = 1,209 + 2,438); every receive counter
  equal; 16,384 of 16,384 cells free at quiescence; 641 s of CPU.
* The scoreboard took every received frame by the queue of its dequeue: 432 (Lab-min
  ``slow_port``), 13,463 (Lab-min ``route_change``), 1,073 and 30,336 (Edge-switch) frames,
  none without a noted dequeue.
* ``mc_random_mircpu``, Lab-min, on the build of 18:53: fail, two counter mismatches (the
  switch's ``DROP_TX_DISABLED`` count one above the model's, the enqueue count of port 1's
  queue 3 one above it): a replicated frame whose copies were all lost to admission at the
  replicator (possible only with the thresholds on) had its copy to port 1, whose transmit
  was disabled, enqueued and dropped at the dispatcher, which the model did not count for a
  frame lost whole. The model now allows such copies (``enq_plus``, ``txd_plus`` in its
  counters); the rerun is in the suite below.
* ``make test TB=bmqm`` (both configurations): 19 passed, 13 failed: ``adm``, ``exhaust``,
  ``exhaust_mc``, ``random``, ``reserve`` on both, ``errors_mc``, ``mcast``, ``reset_mc`` on
  Lab-min. Every failure reports an enqueue-stage outcome ``DROP_ADMISSION`` where the
  bench's model predicts admission (``adm``: ``TBL_BM_ADM`` differs from its model): the
  bench's model and its ``adm`` test take the earlier reset state (thresholds off). That bench
  (its own test plan) needs its model to start from the new reset state, or its setup to turn
  the thresholds off; not done in this revision, so those 13 runs fail.

The whole top-level suite, ``make test TB=top JOBS=3`` (both configurations, one make), on
the tree of 19:46 UTC (the builds of 19:44, Lab-min, and 20:24, Edge-switch), under a load of
40 to 60 on 8 cores; started at 19:47 UTC:

* Lab-min: all 28 runs passed (``model_parse`` to ``cap_join``, ``slow_port``, ``incast``,
  ``dwrr``). Among them ``mc_random_mircpu`` (the Lab-min failure above, now with the model's
  allowance), ``route_change`` and ``slow_port`` with the figures above, ``interrupts`` (its
  exhaustion phase with the thresholds off: 13 ``DROP_BUF_EXHAUSTED``), ``buffer_exhaust``
  (``MEASURE buffer_exhaust_drops = 8 frames``), ``incast`` (``MEASURE
  incast_port0_idle_cycles = 0 tx_cycles``, ``incast_lost_to_other_ports = 0 frames``, 153
  admission drops at port 0, no ingress overflow), ``dwrr`` (``MEASURE dwrr_max_share_error =
  10 basis_points``; target at most 200).
* Edge-switch: its runs started after the Lab-min runs (the order of ``make -j``, the build
  ending at 20:24); when the first form of this section was written (21:10 UTC) none had a verdict in the suite.
  From the same build, run beside the suite with the same plusargs (``dv/run_test.sh``, no
  coverage file): ``line_rate`` pass (``MEASURE line_rate_zero_drops = 0 frames``, 20,000
  frames), ``mc_target`` pass (``mc_target_ingress_drops = 0 frames``, ``mc_target_copies_lost
  = 0 copies``, 16,000 copies delivered), ``buffer_exhaust`` pass (``buffer_exhaust_drops =
  65 frames``, 113 frames delivered after the release). ``slow_port`` and ``route_change``
  passed on the build of 19:00 (figures above); ``incast`` passed beside the suite on the
  build of 20:24 (``incast_port0_idle_cycles = 0 tx_cycles``, ``incast_lost_to_other_ports =
  0 frames``, 547 admission drops at port 0 under its port limit). Edge-switch runs of the
  suite with a verdict by 21:35 UTC, 8 of 32, all passed: ``line_rate``, ``line_rate_25g``
  (``MEASURE line_rate_25g_drops = 0 frames``), ``random_unicast``, ``reset_traffic``,
  ``buffer_exhaust``, ``dwrr`` (``MEASURE dwrr_max_share_error = 16 basis_points``; per queue
  2, 2, 7, 6, 2, 16, 4, 2), ``model_parse``, ``idle_latency`` (36, 19, 36, 19 cycles). The other
  24 Edge-switch runs of the suite had no verdict then: not finished, no pass.
  ``make test TB=sch`` (both configurations): 22 passed, 0 failed.

Watermarks, histograms, tracer copies and capture joins (earlier revision)
--------------------------------------------------------------------------

Runs of ``obs_exact``, ``trace_copies`` and ``cap_join`` (single runs, ``make
BUILD=... build/.../test/top_<cfg>/<run>.result``) on the tree of 16:08 UTC (this
revision's buffer manager, tracer and capture buffer in it), Edge-switch builds of 16:14 and
16:24; earlier runs on builds of 14:41 to 15:35 UTC with this revision's tracer and capture
buffer but the buffer manager before its change; a machine under a load of 10 to 32:

* ``obs_exact``: pass in both configurations. Lab-min: 351 queue and 34 buffer watermark
  reads, 404 live and 793 snapshot bin reads, 33 snapshots, 518 clear-reads; 2,324
  dequeues, latencies 5 to 19,128 cycles, every bin reached; 149 s wall. Edge-switch (300
  frames per phase, 100 held, 60 per port in the incast): 851 queue and 27 buffer watermark
  reads, 982 live and 1,032 snapshot bin reads, 1,532 dequeues, latencies 5 to 25,784 cycles,
  every bin reached; 514 s wall. An earlier form of the run (all 72 queues' bins read three
  times at the end of every phase, 800 frames per phase) did not end within the run script's
  3,600 s on the Edge-switch; the run was shortened for it (``tb.mk``).
* Deliberate test faults in a copy of the watermark and histogram model (outside the
  project; each run Lab-min, seed 109): the dequeue's cell count subtracted one cycle late:
  found (watermark MAX 10 read, 14 expected). The bin event one cycle early (the snapshot's
  cut) and the enqueue counted one cycle late: not found, both runs pass. The cycle offsets
  of the snapshot cut and of an enqueue's count therefore rest on the chapters' text, not
  on this run: a read falls within one cycle of an enqueue or a dequeue of its queue too
  rarely (one of the Lab-min run's 793 snapshot bin reads was of a bin with an event within
  four cycles of the snapshot cycle). Before the reads were focused on queues that hold cells and
  the incast phase was added, the first fault was not found either.
* ``cap_join``: pass in both configurations: 32 frames parsed and not yet joined at once (the
  parser's descriptor credits), NOREC_SLOT 0 in every round, every entry the model's (Lab-min
  48, Edge-switch 768 entries checked), MATCHED and WRITTEN as predicted, also with the
  trigger changed in flight.
* ``trace_copies``: no record lost, LOST_BUSY 0 in every batch; the paused port's copy
  waited about 3,000 cycles while the next traced frame's ING record came. On the
  Edge-switch its builds before the last change of ``ita_mdl_trace::compare`` failed: batch 1
  (8 frames of 11 copies, 480 records) and the longest-list frame (98 copies, 495 records)
  passed record for record; batches 2 and 3 each reported one copy whose EDIT record's TS lay
  one cycle before its DEQ record's: the copies to one port in two queues (a list copy and the
  mirror copy) have editor and transmit records without a queue, so the model paired them by
  copy order while the scheduler had dequeued the other queue first (a fault of the test's
  matching, not of the design). ``compare()`` now leaves such ambiguous records out of the
  per-copy checks. A first form of that rule (a record with more than one equal read record)
  mended batch 3 but not batch 2, where stop mode had lost the other copy's record; the rule
  now finds ambiguous records among the model's records. With it ``trace_copies`` passes in
  both configurations and Lab-min ``trace`` passes (builds of 16:24 and 16:28).
* With the model and scoreboard of this revision (the tracer model's first form of the
  ambiguity rule): ``random_unicast``, ``mc_random``, ``counters``, ``trace``, ``capture``
  and ``driver`` pass on Lab-min on the tree of 16:08; on the Edge-switch they pass on the
  builds of 15:19 (buffer manager before its change, model before the exact-match index
  change and the ambiguity rule).

Scheduler targets, ``route_change`` and the suite's duration (earlier revision)
-------------------------------------------------------------------------------

Single runs, started one by one from builds of the tree of 09:18 to 10:44 UTC (``make
BUILD=... build/.../test/top_<cfg>/Vita_tb_top``, then ``dv/run_test.sh`` with the plusargs of
``dv/tb/top/tb.mk``), on the shared machine under a load of 10 to 36 on 8 cores. CPU times
are the simulator's own report; wall times depend on the load and are given only where they
are the point.

.. list-table::
   :header-rows: 1

   * - run
     - Lab-min
     - Edge-switch
   * - ``incast``
     - fail: ``MEASURE incast_port0_idle_cycles = 0 tx_cycles``, ``MEASURE
       incast_lost_to_other_ports = 38 frames`` (target 0): 38 of port 0's 200 frames to
       ports 1-3 lost to ingress overflow; in the window (60,801 core cycles) the parser
       input took a word in 48,646 cycles and was held back in 11,526, in all of them without
       the buffer manager's ready. The offered 69 Gb/s is within the 80 Gb/s of the core bus
       but not within what the buffer manager took in this run (why it held the parser input
       back was not located); the load was chosen before the run (`Lab-min load of the
       scheduler targets`_) and stays. Listed in
       ``dv/known_failures.txt``
     - pass (build of 10:44): ``MEASURE incast_port0_idle_cycles = 0 tx_cycles``,
       ``incast_lost_to_other_ports = 0 frames``, 547 admission drops at port 0, no ingress
       overflow; 104 s CPU. The runs of the builds of 09:19 and 10:18 met the same figures but
       failed on an assertion of the observability unit's capture store (``a_raddr_range``,
       at 800 ps, during reset) of the tree as it stood then
   * - ``dwrr``
     - pass: ``MEASURE dwrr_max_share_error = 1 basis_points`` (per queue 0, 0, 1, 0; target
       at most 200) over 20,000 frames, 531,387 core cycles in the window, no cycle of it with
       a queue of the group empty; 117 s CPU; of the run's 617,124 core cycles, 12,574 setup,
       26,976 warm-up, 22,904 drain, 23,283 counter read-back. A run of the build of 09:18 (the
       tree had changed since in other units) measured 12 basis points (per queue 12, 5, 7, 5)
     - pass (build of 10:44): ``MEASURE dwrr_max_share_error = 16 basis_points`` (per queue
       2, 2, 7, 6, 2, 16, 4, 2; target at most 200) over 20,000 frames, no cycle of the window
       with a queue of the group empty; 344 s CPU, 707 s wall; of the run's 734,862 core
       cycles, 55,443 setup, 27,093 warm-up, 538,625 the window, 53,199 drain, 60,502 counter
       read-back. The build of 09:19 measured 17 basis points with the same frames and shares
       as the run of the previous revision (its verdict failed on the capture store's
       assertion, as for ``incast``)
   * - ``shaper``
     - pass: ``MEASURE shaper_queue_rate_error = 5 basis_points``, ``shaper_port_rate_error =
       1 basis_points`` (target at most 100)
     - pass (build of 10:44): ``MEASURE shaper_queue_rate_error = 1 basis_points``,
       ``shaper_port_rate_error = 1 basis_points``; the earlier builds as for ``incast``
   * - ``route_change``
     - pass (12 commits, 739 of 14,071 deferred decisions changed by a commit)
     - fail: see below

``route_change`` on the Edge-switch (seed 47). With the error limit raised, the run ends with
21,902 scoreboard errors, the first 20 printed all frames "whose lookups were never seen",
and the switch's own ``DROP_ING_OVERFLOW`` counter reads 21,900 frames of the 38,628 sent.
The frames were dropped by the ingress FIFOs, not missed by the core-bus monitor, and none of
them left the switch
(a frame that leaves before its lookups are seen is an error of its own, and none was
reported). The parser input figures (``+profile``) show why: until about core cycle 140,000
the parser input takes a word in about 60 % of the cycles and is held back in about 2.5 %;
from then to the end of the traffic it takes a word in about 10 % and is held back in about
90 % of the cycles, while the buffer manager's ready is low in only about 2 %. Over the whole
traffic: 146,379 cycles, 32,355 with a word taken, 101,660 with a word held back, 4,020
without the buffer manager's ready; 100,044 of the held cycles held a frame's first word. So
the parser's own ready is low, and from the collapse on about 99 % of the held cycles hold a
frame's first word (8,644 of 8,758 in the window to
core cycle 157,733; before it 79 of 233) while the other words of a frame pass. Of the terms
of the parser's ready (its header: a collision, a full word interface to the buffer manager,
a result waiting on the resolver's hold, a starting frame without a result credit) only the
result credit holds first words alone; collisions were 590 cycles in the whole run. The
parser therefore runs out of result credits: after the collapse a frame starts about every
23 cycles, as if about one credit were left of the 32 (``ita_pkg::DESC_CREDITS``). The
scoreboard counts 21,902 errors against the switch's 21,900 ingress overflow drops (it prints
the first 20, all frames never seen), so no sign was found of frames lost after the parser
while the credits stop coming back. Where they go (the buffer manager's credit return, the
resolver, the parser's count) was not located in this revision; the design's credit
assertion (``a_credit_bounds``) bounds the count from above only. Lab-min passes because it
reconciles ingress overflow drops with the counters. ``route_change`` now also fails when a
source's ingress FIFO holds a row or a frame at quiescence (it did not in this run).

Duration of the suite. ``.ci/run`` was measured at 22 minutes before this revision; the
whole suite was not run again here. What was measured:

* Builds (``make BUILD=... build/.../test/top_<cfg>/Vita_tb_top``): the Edge-switch top-level
  testbench 3 min 20 s wall at a load of about 10 (4 min 33 s of CPU), Lab-min 5 min 32 s
  wall at a load of about 20 (4 min 21 s of CPU). ``make lint``: 43 s of CPU, ``make elab``
  67 s, ``make formal`` 54 s (16 proofs pass).
* Runs: the Edge-switch ``dwrr`` 364 s of CPU (622 s wall at a load of 10 to 25) for about
  1.2 ms of simulated time, of which the 20,000-frame window is 73 % (538,625 of 734,862
  core cycles), the register setup 7.5 %, the 1,000 warm-up frames 3.7 %, the drain 7.2 %
  and the counter read-back 8.2 % (849 AXI4-Lite writes, 2,270 reads over the whole run).
  Edge-switch ``incast`` and ``shaper``: 115 s and 106 s of CPU for about 350 µs of simulated
  time each, of which the traffic is about 100 µs or less: most of a short Edge-switch run
  is its register setup and counter read-back. Lab-min ``dwrr`` 117 to 123 s of CPU. Per
  CPU second Lab-min runs simulate about 8 µs, Edge-switch runs about 3 µs.
* Where an Edge-switch run spends its time (``perf`` on a 3,000-frame ``dwrr`` run, not a
  measurement of the target): the design's evaluation about 25 %; work done in every
  simulator time step about 35 % (the sampled values of the concurrent assertions 18 %,
  memory copies 8 %, trigger evaluation 9 %); the agents' per-cycle class code about 20 % (MAC
  monitors and drivers of every port, idle ones included, mailbox waits 5 %). The port
  clocks of the testbench have sixteen different phases, so a 12.8 ns period has about 180
  time steps where aligned port clocks would have about 40.

Changes of this revision:

* ``make -j`` order: the Makefile lists the builds of the runs in ``top_FIRST`` first and the
  listed runs, longest first (the Edge-switch ``dwrr`` first), just before the other runs of
  their builds. With the order before, ``make -j`` started the top-level builds after the
  unit testbenches' builds and runs and the Edge-switch ``dwrr`` as the last of its build's
  runs. A model of the schedule (the real ``make -j8 test-run`` with a stand-in simulator
  and stand-in build that only wait: 200 s for the Edge-switch top-level build, 150 s for
  Lab-min, 60 s for a unit build, 364 s for the Edge-switch ``dwrr``, 100 s for another
  Edge-switch run, 40 s for a Lab-min run, 5 s for a unit run; figures assumed from the
  measurements above, not measured as one suite) starts the Edge-switch ``dwrr`` at 1,129 s
  with the order before and at 214 s with the new order, and ends the last run at 1,498 s
  and 1,246 s.
* ``.ci/run`` runs ``make lint sw elab formal`` beside ``make test`` (about 3 minutes of
  CPU that ran after the tests before), and fails when either fails.

Tried and not kept: the generated code at ``-O2`` (``OPT_FAST=-O2``) instead of ``-CFLAGS
-O1``: the file of the environment's classes alone compiled for over 25 minutes at a load of
about 35 (the whole ``-O1`` build takes about 5 minutes of CPU), so the build on the longest
chain grows by minutes; the build was stopped and its run time was not measured.
Proposed, not made: the port clocks on fewer phases (fewer time steps; a change of the
stimulus of every top-level run, for the testbench's owner to decide); shorter register
setup and counter read-back of the Edge-switch runs (the AXI4-Lite master's random delays,
the number of data words read per counter); idle MAC drivers that do not drive their idle
values again in every cycle.

Drops before init done, inject frames that end in their header, order and queue cell counts
--------------------------------------------------------------------------------------------

``early_drops`` and ``inject_runt`` are written from the integration chapter ("Resets"), the
ingress chapter (frame checks, "CPU inject header"), the observability chapter's counters and
the register chapter (IRQ_STATUS); the model drops MAC frames before init done
(``ita_mdl_switch::init_done``) and sends inject frames cut inside their header
(``ita_frame::inj_cut``). ``flood_order`` and ``queue_cells`` are written from the
architecture chapter ("Ordering and flow control"), the buffer manager chapter ("Order",
admission), the queue manager and register chapters (TBL_QM_QUEUE) and the observability
chapter (TBL_OBS_WM). Each of these runs fails on the RTL without the mend it was written
for and passes with it:

* ``early_drops`` (both configurations): without the counter banks' init while counting, the
  drops of frames whose last beat comes before the banks' init ends are not counted (Lab-min
  phase 1 ``DROP_RX_DISABLED`` 69 of 76 frames, phase 2 67 of 82; Edge-switch 438 of 549 and
  419 of 535); with it every frame is counted once and every counter equals the model's.
* ``inject_runt`` (both): without the aggregator's end of a frame on a header beat,
  ``DROP_RUNT`` stays 0 where the model has 8 packets and 0 bytes and IRQ_STATUS.ING_DROP
  stays 0; with it both equal the model's.
* ``flood_order`` (both): without the join's wait for the replicator, unicast frames leave
  before the copies of earlier frames of their ingress port (Edge-switch 76 inversions over
  the four phases, 5 of them within one flow; Lab-min 9, only in the phases where another
  port keeps the replicator busy: phase 1 alone gave none in seven seeds on Lab-min); with
  it 0.
* ``queue_cells`` (Edge-switch): without exact counts the queue manager's range assertions
  fire at frame 14, TBL_QM_QUEUE and the watermarks read the wrapped count and the probe
  copies are admitted; with exact counts and a 15-bit watermark path the watermark read
  32,767 for 36,096 cells; with the watermarks taking the admission occupancy every check
  passes.

Results on this revision (``make test TB=top`` within ``.ci/run`` on a clean clone, with line
and branch coverage on, beside the layout runs): every one of these runs passes in every
configuration it runs in; ``flood_order`` 0 inversions (Edge-switch and Lab-min),
``queue_cells`` a highest occupancy of 36,096 cells read exactly from TBL_QM_QUEUE (saturated
at 32,767) and TBL_OBS_WM (36,096); wall time ``queue_cells`` 1,207 s, ``flood_order`` 292 s
and 38 s, ``early_drops`` 385 s and 45 s, ``inject_runt`` 315 s and 46 s (Edge-switch and
Lab-min). In the same run every other top-level run passed, the scoreboard checking one
order list per egress queue and ingress port for unicast frames and copies.
