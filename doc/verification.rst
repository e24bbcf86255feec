Verification environment
========================

One class-based SystemVerilog environment checks the whole pipeline against one
transaction-level reference model, both written from the specification (the requirements and
the architecture chapters, and the units' own chapters where they fix a layout or a written
rule), not from the RTL. It runs in Verilator (``--binary --timing --assert``) without UVM:
plain classes, mailboxes and a small test base class. This chapter describes the environment
of the top-level tests (``dv/env``, ``dv/model``, ``dv/tb/top``); the test plan is
:doc:`testplan_top`.

Structure
---------

::

   ita_tb_top (dv/tb/top)
     clocks: core 1.6 ns, rx[p] / tx[p] 2.56 ns each with its own phase, ctrl 5 ns;
       the core clock can be stopped by the test (core_hold, parser burst only)
     ita_esw #(CFG = `ITA_CFG)  <-- interfaces --> ita_env (dv/env)
     ita_tb_probe: every hierarchical reference into the design, in one file (read only)
     power-up: every reset input falls at 1 ps (an edge for the reset synchronizers)
     watchdog (+max_cycles), test selection (+test=NAME)

   ita_env
     ita_mac_driver  x NPORTS   ingress MAC model (rx_clk)
     ita_mac_monitor x NPORTS   egress MAC model: tready, pause, frame collection (tx_clk)
     ita_cpu_agent              inject driver and trap monitor (ctrl_clk)
     ita_axil_master            AXI4-Lite master (ctrl_clk)
     ita_reg_layer              registers, indirect table access, MAC placement, counters
     ita_core_monitor           core bus at the parser input, parse results, collisions,
                                egress FIFO writes (probes)
     ita_mdl_switch (dv/model)  reference model of the pipeline
     ita_mdl_irq (dv/model)     reference model of the interrupt registers
     ita_scoreboard             per egress port and queue, in order; drop accounting
     ita_coverage               covergroups

   sequences: ita_hdr_stack (constrained-random header stack), ita_seq_unicast (random
   bridged traffic with errors), ita_seq_fixed (fixed frames for measurements),
   ita_bridge_setup (the bridging configuration of the tests)

A test (``ita_test_*``, one per file) extends ``ita_test_base``: it builds the environment,
drives the resets, waits for the init sweep, programs the tables through the register layer
and the model alike, sends traffic through ``ita_env::send()`` (which predicts each frame with
the model and hands the prediction to the scoreboard), drains, reads the counters back and
prints its verdict (``TEST PASSED`` or ``TEST FAILED``). Measured figures are printed as
``MEASURE <name> = <value> <unit>`` (``ita_test_base::measure()``).

``dv/env/env.f`` lists the environment and the model for ``-F`` (the includer lists the RTL
packages first); ``dv/tb/top/files.f`` is ``rtl/ita_esw.f``, ``env.f`` and the top-level
tests.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - interface
     - clock
     - carries
   * - ``ita_mac_rx_if``
     - rx_clk[p]
     - tvalid, tdata, tkeep, tlast, tuser; asserts no X while valid
   * - ``ita_mac_tx_if``
     - tx_clk[p]
     - tvalid, tready, tdata, tkeep, tlast, tuser, pause; asserts that a beat offered and not
       taken stays unchanged
   * - ``ita_axis_if``
     - ctrl_clk
     - CPU inject and trap streams (valid/ready held, no X)
   * - ``ita_axil_if``
     - ctrl_clk
     - AXI4-Lite, five channels; asserts valid/payload held until ready on every channel;
       the interrupt output ``o_irq``
   * - ``ita_clk_rst_if``
     - core_clk, ctrl_clk
     - the reset of every domain (driven by the test), a core cycle counter, ``core_hold``
       (the testbench top stops the core clock at its low phase while it is set)
   * - ``ita_core_probe_if``
     - core_clk
     - parser input (valid, ready, data, control) and output ready, the parser stages'
       same-type collision outputs, the parse result as the resolver takes it (valid and
       record), exact-match lookup valid, descriptor valid, the table-access request bus,
       egress FIFO writes per port (strobes, start, end, last byte, data), egress
       back-pressure from the MACs (a port offering a beat that its MAC does not take)

The classes reach the interfaces through ``ita_tb_vifs``, a class of static virtual interface
handles that the testbench top's generate blocks fill at time zero.

Agents
------

MAC driver (``ita_mac_driver``)
  Drives 64-bit beats in rx_clk, byte 0 in ``tdata[7:0]``, tkeep contiguous, tuser on the
  last beat for a frame with ``mac_err``. Spacing: ``GAP_ZERO`` (tvalid held high from frame
  to frame), ``GAP_25G`` (the 25GbE spacing: 12 bytes gap and 8 bytes preamble, 20 byte times
  at 8 bytes per beat, with the byte-time remainder carried to the next frame so the average
  is exact: 2 or 3 idle beats after a 64-byte frame, 2.5 on average) and ``GAP_RANDOM``
  (0 to ``idle_max`` idle beats, and with ``mid_gap_pct`` idle beats inside a frame).

Egress monitor (``ita_mac_monitor``)
  Drives tready (``ready_pct`` per cent of the cycles) and pause (random short episodes and,
  with ``pause_long_pct``, long ones; or held high with ``pause_hold``), collects frames with
  their abort flag. Checks: tkeep
  full on every beat but the last, contiguous on the last; no frame starts after pause has
  been high for ``pause_settle`` (1,024) tx cycles.

CPU agent (``ita_cpu_agent``)
  Injects frames behind the 16-byte inject header (or a raw header for invalid-header cases)
  with random tvalid gaps; takes the trap stream with random tready. A reset of the control
  or the core domain (both reset the inject port) ends the frame being injected (tvalid
  falls; the inject port takes the first beat after its reset as a frame's start, so the rest
  is not sent); a frame taken from the mailbox during such a reset is not driven and is
  handed back (``skipped``) for the test to withdraw.

AXI4-Lite master and register layer (``ita_axil_master``, ``ita_reg_layer``)
  The master raises AWVALID and WVALID after independent random delays and BREADY / RREADY after
  random delays (0 to ``delay_max``, 3; the tests ``table_writes``, ``interrupts`` and
  ``reset_domains`` use 1); every wait is bounded. ``hold()`` keeps other callers off the bus (a
  control reset is applied with no transaction in flight). The register layer reads and writes
  registers by the names of the register map package, checks each response (OKAY, or SLVERR where
  the test expects it), performs indirect table accesses (TA_INDEX, TA_WDATA0..3, TA_CTRL, then
  TA_STATUS and TA_RDATA0..3; the TA_CTRL write answers SLVERR exactly on a unit error or a timeout;
  TA_WDATA registers that already hold the value are not written again, as the register map keeps
  them until written; counter reads take the response alone and skip TA_STATUS), installs MAC
  entries where the exact-match chapter says a lookup finds them (the bucket of hash 0, else of hash
  1, else the next CAM slot, ``alloc_mac()``; the CRC-16 hashes are computed in the register layer
  from the chapter's definition, not taken from the design's package), writes the resolver tables in
  the resolver package's layouts, and reads the counters (packets in bits 63:0, bytes in bits
  127:64; index layouts of the observability package).

Core-bus monitor (``ita_core_monitor``)
  Rebuilds every frame at the parser input from the words (start lane, end byte, a word
  shared by a tail and a head), stamps its first and last word, records its start lane for
  coverage and, while measuring, the longest runs of consecutive cycles with a new packet
  accepted at the parser input, with a parse result and with a descriptor, and the cycles
  with a start offered and not taken; counts parse results and descriptors; records the
  first egress FIFO write per port for the latency measurement. With ``track_res`` (set by
  ``table_writes`` only) it pairs the n-th parse result with the n-th frame started at the
  parser input (results leave in frame order, one per frame) and checks that the result's
  metadata equals the frame's start-word metadata and that every lookup pair enters the
  exact-match engine two cycles after a parse result; the result cycle of each frame is
  ``res_of[tag]``. It rebuilds the
  tag of every frame written into an egress FIFO (``ef_start_of``, ``ef_log``: port, tag,
  first and last word) and counts the cycles of every stage's collision output, also with
  egress back-pressure and with back-pressure from the buffer manager (``cg_coll``).

Sequences
---------

``ita_hdr_stack`` is the constrained-random header stack over the parser's full chain:
Ethernet, 0-2 VLAN tags (outer TPID 0x8100 or 0x88A8), 0-2 MPLS labels, IPv4 (0-2 option
words, first fragments) or IPv6 with 0-2 extension headers (hop-by-hop, routing, fragment,
destination options, authentication, 8 to 24 bytes), TCP or UDP, or no L3 (a non-IP
EtherType); with its knobs also every header size and fragment kind (``full_range``) and
stacks beyond the parser's limits (``beyond_pct``: a third tag or label, a third extension
header). Verilator's solver mishandles array sizes and fixes a ``dist`` bucket before it
solves, so: the stack's shape (counts and kinds) is drawn with weights in
``pre_randomize()``, the solver chooses the header fields under the constraints (VID ranges,
extension types and lengths, TTL, the EtherType of a non-IP frame, the test's knobs), and
``post_randomize()`` chooses the size (size classes: the smallest the stack allows, up to
128, up to 1,518, up to the largest frame, exactly the largest frame) and fills the bytes.
The solver is an external process and took 0.05 to 0.2 s of wall time per call on the
shared machine these runs were made on, so ``fill_urandom()`` draws the same fields under the
same constraints with ``$urandom``; the top-level random runs use the solver for 10% of the
stacks (``+rand_pct``) and ``fill_urandom()`` for the rest, and ``model_parse`` checks stacks
of both kinds against the parse. Every frame keeps at least four payload bytes: its last four
bytes are its tag (the frame id), by which the scoreboard finds it; the IPv4 header checksum
and IP lengths are correct unless a header fault is asked for (checksum, version, IHL,
length).

``ita_seq_unicast`` draws one random bridged frame per call: destination (per mille: 760 a
host on another port, 30 the ingress port, 30 unknown unicast, 25 broadcast, 25 reserved
multicast, 15 discard entry, 30 trap entry, 15 group entry, 15 the CPU port's entry, 55 the
router MAC, three quarters of those in the routed VLAN and half of those without an IP
header), source (2% the source-discard entry), VLAN (50% untagged, then tagged in the tagged
VLAN, the filtered VLAN, an unknown VLAN or, on Lab-min, a VID beyond the VLAN table) and
errors (3% tuser, 2% runts, 3% header faults, 4% oversize on ports with a 1,518-byte
maximum); 20% of its stacks use ``full_range`` and 2% go beyond the parser's limits. Its
``gen_inject()`` draws CPU inject frames: 55% pipeline mode as if received on a MAC port, 30%
directed mode to any port and queue (the CPU port included), 15% an inject header the
aggregator must refuse (port or queue out of range, pipeline mode acting as the CPU port,
mode 0 or 3).

``ita_seq_unicast`` also has ``len_cap`` (largest frame drawn; oversize frames are not
capped) and ``dyn_macs`` / ``dyn_pct`` (that share of the frames to a host goes to one of
the stations whose entries ``table_writes`` writes under traffic).

``ita_bridge_setup`` is the configuration of the tests: four VLANs (untagged default VLAN,
tagged, filtered without port 0, routed with routing enabled), hosts per port, discard, trap,
source-discard, group and CPU-port entries in every VLAN, the router MAC register, the port
tables (default VLAN, random trust mode and default priority, the ingress mirror flag on a
chosen port) and random PCP and DSCP maps.

``ita_seq_fixed`` builds Ethernet / IPv4 / UDP frames of a given length without
``randomize()`` (each line-rate run needs 20,000 frames).

Reference model (``dv/model``)
------------------------------

``ita_mdl_switch::predict()`` takes a frame as offered and returns an ``ita_mdl_expect``:

* aggregator: receive disabled (``DROP_RX_DISABLED``), runt below 60 bytes
  (``DROP_RUNT``), both ingress drops; a frame longer than the port maximum is truncated to
  it and marked; tuser marks a MAC error;
* parse (``ita_mdl_parser``): the parser chapter's rules, as the scapy corpus states them
  (presence, offsets, fields, malformed cause in header order, fragmented, parse_stop);
  checked against the whole corpus by the ``model_parse`` run;
* resolve (``ita_mdl_resolver``): the written precedence of the action resolver chapter
  (malformed, inject header, directed inject, unknown VLAN, ingress filter, source discard,
  reserved multicast trap, router MAC, discard and trap entries, same port, forward, group,
  flood; groups, floods and mirror copies end in ``DROP_REPLICATION`` in this release), the
  ingress VLAN, the traffic class (port default priority, PCP or DSCP map per trust mode) and
  the queue (traffic class clipped to the queues per port); MAC lookups in the table contents
  the test installed; it records the precedence row that decided each frame, which the
  random test counts;
* buffer manager: an error mark aborts the frame first (``DROP_OVERSIZE`` for truncation,
  ``DROP_MAC_ERROR``), then the descriptor's drop;
* dispatcher: transmit disabled (``DROP_TX_DISABLED``), after enqueue and dequeue;
* egress bytes: the frame unchanged (bridged without a VLAN edit), with the 16-byte trap
  header in front for the CPU port (reason, ingress port, length, trace id, overridden drop;
  the timestamp bytes are not compared).

MAC entries written under traffic: ``ita_mdl_tables::log_mac()`` records each write with the
core cycle in which the exact-match engine executes it; ``predict_at(frame, cycle)`` predicts
for the table as it stood after every write executed up to that cycle. The environment
(``track_em``) takes the cycle from the table-access request bus (execution is the cycle
after the request, the exact-match chapter) after checking table, index and data against the
write the test announced (``expect_em_write()``), and marks a frame ``deferred`` when its
destination or source MAC is one of the written stations and no error mark decides its fate
first; once its parse result's cycle R at the resolver is known (eight cycles later, when
every write it can see has been logged), it is predicted again at R + 4: its lookups are
presented at R + 2 (the resolver's stage 2) and see every write executed up to two cycles
later (the exact-match chapter's rule).

``ita_mdl_irq`` models the interrupt registers of the register map chapter (status set by
events and IRQ_SET, write-one-to-clear, mask, pending, the per-unit views, the summary and
the level of ``o_irq``) and ``frame_events()`` the events of one frame: ingress drop for every
drop of the aggregator, malformed for every parse result with the mark, trap for every
descriptor that delivers a frame to the CPU port with a trap reason.

Drops the model cannot time (ingress overflow, admission, buffer exhausted, no descriptor)
make a frame ``may_lose`` in runs with back-pressure; the scoreboard reconciles them with the
switch's counters. ``account()`` adds a frame's counts once its fate is known: receive (port,
bytes as passed by the aggregator), enqueue and dequeue (global queue id), transmit (bytes on
the egress stream), drops by reason.

Scoreboard
----------

Per (egress port, queue, ingress port) an ordered list of predicted frames: a received frame
is found by its tag and checked for port, bytes, abort flag and order; predicted frames ahead
of it in its list are lost (an error unless ``may_lose``), and a lost frame that arrives later
is an order error. A frame predicted dropped that leaves, an unknown tag, a duplicate and an
aborted frame are errors (during a reset window they are counted as tolerated instead). At the
end: every pending frame is lost (same rule); the counters read through AXI4-Lite must match
the model's: deterministic drop reasons equal (less the frames an untimed drop took first),
the sum of the untimed drop reasons equals lost plus taken frames, receive counters below the
model's by exactly the ingress overflow drops, transmit, enqueue and dequeue counters equal,
queue drop counters summing to the admission drops. In strict runs (line rate, parser burst,
idle latency, reset_domains) every untimed count must be zero. ``finish()`` also counts the
confirmed frames by resolver row and the frames received at the CPU port by trap reason.

A deferred prediction waits (``ST_UNDECIDED``) until ``decide()`` gives it the decision for the
table its lookups saw; it then joins its order list at the place of its frame id; a frame
that leaves undecided is an error. For the resets of single domains ``touch()`` marks a frame
that a reset may take: it may be lost (counted apart from the frames the drop counters
reconcile) and, if it leaves, must leave exactly as predicted; a frame taken by a core reset
that leaves after ``recovery()`` is an error; aborted frames are tolerated only while
``abort_ok`` is set (a core reset ends the frame on each egress stream with an abort beat);
``withdraw()`` takes back a frame the test never drove. ``+show_lost`` prints every lost
frame.

Coverage
--------

Covergroups of ``ita_coverage`` (Verilator ``--coverage-user``; the data file of each run is
``$(BUILD)/test/<tb>_<cfg>/<run>.dat``; ``get_coverage()`` returns 0 in Verilator, so figures
are read from the data files with ``dv/tb/top/cov_report.sh DIR...``, which merges a folder's
files with ``verilator_coverage --write`` and prints each coverpoint and cross with its bins
hit and the bins not hit):

* ``cg_stack``: VLAN tags x MPLS labels x start lane; L3 x extension headers x L4; L3 x
  start lane (start lane from the core-bus monitor at the parser input);
* ``cg_drop``: every drop reason, with its class (ingress or pipeline);
* ``cg_queue``: egress port x queue of every delivered frame, and its size class;
* ``cg_coll``: cycles with a parser stage's same-type collision output high, by stage, crossed
  with egress back-pressure from a MAC and with back-pressure from the buffer manager;
* ``cg_tbl``: lookups with a write of their destination entry within 8 cycles, by the offset
  of the write's execution and the kind of write;
* ``cg_reset``: single-domain resets by domain and whether they took a frame;
* ``cg_irq``: interrupt event bits set by their events, masked or not.

The figures of the last run are in :doc:`testplan_top`, "Cover points".

What this environment does not do yet
-------------------------------------

* No VLAN push, pop or rewrite is predicted: the bridging configuration keeps every bridged
  frame unedited (the untagged VLAN is untagged everywhere, the tagged VLANs tagged
  everywhere, no priority tags), and no routed frame is forwarded in this release.
* No learning, aging, routing, multicast or mirroring model (the design drops them in this
  release; the model predicts the placeholder drops).
* CPU inject frames are generated by ``random_unicast`` (3% of phase B), ``interrupts`` and
  ``reset_domains``; the inject header's trace flag and id are sent but no trace record is
  checked (no tracer in this release).
* Table writes under traffic are modelled for the exact-match entries only; the resolver's
  tables are written before traffic.
* Counters across a reset window are not predicted: ``reset_domains`` compares the counters of
  the phase after the resets with a baseline reading.
* The ingress FIFOs are filled for the parser burst by stopping the core clock in the
  testbench, as the register map has no ingress hold control.
* No make target reads the coverage data yet (``dv/tb/top/cov_report.sh`` is run by hand).
