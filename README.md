# Itasca-ESW

An eight-port, 200 Gb/s shared-buffer Ethernet switch pipeline in hand-written
SystemVerilog: ingress aggregation, a line-rate L2-L4 header parser, exact-match MAC/VLAN
lookup with hardware learning and aging, IPv4/IPv6/MPLS longest-prefix lookup, the action
resolver (bridging, routing, flood, groups, mirror, copy-to-CPU), a shared cell buffer with
dynamic admission and multicast reference counts, the multicast replicator, per-port queues,
a three-level egress scheduler (queue shapers, strict-priority and DWRR groups, port shaper),
the packet editor with its realigning shifter and the dispatcher into the MAC clock domains,
with 64-bit counters and their atomic snapshot, queue watermarks and latency histograms, a
capture buffer and a packet tracer, indirect access to every table and interrupts through
AXI4-Lite, and a C driver.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Block diagram

```
 rx[p] -> ING ---core bus---> PRS ---words--------------------------> BM ---> QM <--> SCH
 inject ->  |                  |                                      ^ ^|     ^|       |
            |                  +--parse result--> RSV <-> EM          | ||     ||    dequeue
            |                                      ^ +--descriptor----+ |+-> MCR      |
            |                                      +-> LPM              +-copies-+    |
 tx[p]  <- PED (read contexts, editor, shifter, egress FIFOs, gearbox, CDC) <--cells--+
 trap   <-/      OBS counters, snapshot, watermarks, histograms <-- event bus
                 CTL: AXI4-Lite, registers, table access, irq
```

ING ingress aggregator, PRS header parser, EM exact-match engine, LPM prefix-match engine,
RSV action resolver, BM buffer manager, MCR multicast replicator, QM queue manager, SCH
egress scheduler, PED packet editor and dispatcher, OBS observability unit, CTL control unit.

## Configurations

| | Edge-switch (`ita_esw_edge`) | Lab-min (`ita_esw_lab`) |
|---|---|---|
| MAC ports | 8 x 25G | 4 |
| core word | 512 bit at 625 MHz | 128 bit at 625 MHz |
| queues per port | 8 | 4 |
| buffer | 1 MiB (16,384 cells of 64 B) | 16 KiB (256 cells) |
| MAC table / CAM | 16K / 32 | 64 / 4 |
| VLAN table | 4K | 64 |
| IPv4 / IPv6 prefixes | 4K / 1K | 32 / 8 |
| next hops / multicast groups / replication entries | 4K / 1K / 4K | 16 / 8 / 32 |
| largest frame | 9,216 B | 2,048 B |

Lab-min's 128-bit core bus carries 80 Gb/s, less than its four ports at line rate; the
performance targets are the Edge-switch's.

## Using it

```
make lint sw test elab   # the CI targets: lint, the C driver, all tests, Yosys checks
make test TB=prs CFG=lab # one testbench in one configuration
make formal              # SymbiYosys proofs of the arbiter, credit counter, FIFO, skid buffer
make mutants             # the deliberate test bugs of dv/mutants/mutants.tsv (after make test)
make test COV=1 BUILD=build-cov && make coverage BUILD=build-cov  # line and branch coverage
make corpus              # regenerate the scapy corpus in tests/cases/
make synth               # OpenROAD flow synthesis of the Edge-switch on ASAP7, per-unit table
make synth-lab           # the same for Lab-min, with the per-unit cell limit of its layout
make synth-unit UNIT=prs UNIT_STEP=place  # one unit alone through a flow step
make pnr                 # unit-by-unit layout of Lab-min with its sign-off checks
make sw                  # the C driver compiled as C99 and C++ with warnings as errors
```

Tools: Verilator 5, slang, Yosys with read_slang, Verible, SymbiYosys with yices, Python 3
with scapy (`dv/corpus/requirements.txt`). `.ci/run` installs the Python packages, checks
that the corpus equals its generator's output, and runs the command above and `make formal`.

## Features that work

Each item is exercised by a test of `make test`; the top-level tests (`TB=top`) run the
whole switch against the reference model, the unit testbenches (`TB=prs ing em lpm bmqm sch
ped obs ctl` and the common cells) each unit against an independent model.

- Per-port ingress: dual-clock packet FIFOs written through a 64-to-core gearbox, runt drop,
  overflow drop with write-pointer rewind, truncation at the per-port maximum length, MAC
  error marks, receive enable; every drop counted with its reason, at any drop rate.
- CPU inject with the 16-byte inject header (through the pipeline as a given port, or
  directed to a port and queue); CPU trap stream with the 16-byte trap header.
- Packet-level round robin and a packer that starts frames on any 8-byte lane and shares
  words between frames, one word per core cycle.
- Header parser: Ethernet, two VLAN tags, two MPLS labels, IPv4 or IPv6 with up to two
  extension headers, TCP or UDP; presence vector, offsets, 5-tuple with full IPv6 addresses,
  malformed causes including the IPv4 header checksum, fragmented flag, 256-byte parse window;
  same-type collision hold; one packet per cycle. Checked against the scapy corpus at every
  start lane.
- Exact match: two 4-way hash tables and the overflow CAM, one lookup pair per cycle,
  read-after-write forwarding of table-access, learn and aging writes in every cycle of a
  lookup's flight; hardware learning through a rate-limited learn queue (hash 0, hash 1, CAM,
  learn failure with an interrupt), station moves of dynamic entries, learn-notify mode with
  a fill-level interrupt, aging sweeper; mirror and copy-to-CPU flags per entry.
- Prefix match: an eight-level stride-8 trie for IPv4, IPv6 (upper 64 bits) and MPLS labels,
  one RAM per level, one lookup per cycle at a fixed 9 cycles, route updates committed by
  pointer swap with a drain status and interrupt.
- Resolver: ingress VLAN, membership filter, traffic class, router MAC per VLAN with routing
  enable, next-hop forwarding half, TTL and hop-limit expiry, IPv4 options and fragments,
  no-route handling (each drop or trap as configured), multicast group table, flood of
  unknown unicast, broadcast and unknown multicast with the ingress port excluded, mirroring
  per ingress port, per egress port and per MAC entry, copy-to-CPU, one written precedence of
  every combination (resolver chapter).
- Buffer manager: realignment to cell boundaries, two single-port banks with per-bank free
  lists, each cell written in one bank access (one cell write and one cell read per cycle in
  both configurations), a release queue of one entry per cell so that the join never waits
  on it, multicast frames written once with a reference count released in idle link-RAM
  slots, aborts that release every cell and reference, dynamic per-queue admission
  thresholds (power-of-two fraction of the free buffer) with reserves and per-port limits for
  frames and every copy, fixed wait bounds of held writes and of the walker (asserted).
- Multicast replicator: replication lists walked one candidate per cycle in frame arrival
  order, per-copy tag operation and egress VID, mirror and CPU copies, per-copy admission,
  its counters.
- Queue manager: per-queue lists for every port's queues, one enqueue and one dequeue per
  cycle with same-queue forwarding, enqueue timestamps, occupancy in packets and cells,
  bounded descriptor reads under a dequeue every cycle.
- Scheduler: token-bucket shapers per queue and per port, strict-priority group over a DWRR
  group, pause at frame boundaries, dispatcher credits, round robin over ready ports, one
  decision per cycle, configuration and state by table access.
- Editor and dispatcher: MAC rewrite, VLAN push, pop and rewrite of two tags, MPLS push, pop
  and swap, TTL and hop-limit decrement with the incremental IPv4 checksum, next-hop rewrite
  half by table access, realigning shifter (-12 to +16 bytes), per-port read contexts,
  egress FIFOs, core-to-64 gearbox, crossing into tx_clk, tready, tuser abort, transmit
  enable; every frame counted at the transmit side from a record crossing back from the port
  clock (sent, or aborted: known bad or cut by a port-clock reset, counted as drops).
- Observability: 64-bit counters per port and direction, per queue, per drop reason, per
  replicator and exact-match event, atomic snapshot read by table access while counting
  goes on, per-queue and buffer-wide watermarks (read and read-and-clear), eight-bin latency
  histograms per queue with programmable edges; capture buffer (match and mask over parsed
  fields and the decision, the first 128 bytes and the metadata of each matching frame,
  one-shot or wrap, counter freeze through the snapshot, interrupt; 256 / 16 entries);
  packet tracer (a traced inject frame leaves one record per stage from the aggregator to the
  transmit side, with the stage's decision and where it was dropped; every multicast copy its
  own; every record of a cycle written in the next cycle, so none is lost for lack of room;
  stop or wrap, records past the last slot counted in stop mode, interrupt when a trace
  completes).
- Control: AXI4-Lite slave with SLVERR on unmapped addresses and on table-access timeout,
  register file, indirect read and write of the units' tables with a 16-bit tag, interrupt
  status, mask and W1C with per-unit views of every unit with events and one level output,
  init sweep with an init-done bit; a C driver (`sw/`, compiled with warnings as errors by
  `make sw`, with packet-tracer functions) exercised through DPI-C by the top-level run
  `driver`, which reads a traced frame back and checks the register header against the RTL
  packages.

## Measured results

Each figure names the make target and run that printed it (Edge-switch unless stated). The
targets are the requirements' figures.

| target | figure | measured | make target, run |
|---|---|---|---|
| full-stack parse latency at most 10 cycles | first word to parse result, every start lane | 9 (lanes 0-3), 10 (lanes 4-7) cycles; Lab-min 14 | `make test TB=prs`, run `latency` |
| parser one packet per cycle | back-to-back 64-byte frames | 1,200 frames in 1,200 cycles | `make test TB=prs`, run `rate` |
| line rate, 64-byte frames, zero drops over 20,000 | 8 ports, tvalid held high, uniform unicast | 20,000 frames, 0 drops | `make test TB=top CFG=edge`, run `line_rate` |
| the same with 25GbE spacing | | 20,000 frames, 0 drops | `make test TB=top CFG=edge`, run `line_rate_25g` |
| parser and lookups one packet per cycle over at least 1,000 cycles | ingress FIFOs filled, then released | 3,200 consecutive cycles, 0 drops | `make test TB=top CFG=edge`, run `parser_burst` |
| idle latency at most 40 cycles | last word at the parser input to first word into the egress FIFO, bridged and routed with edits (MAC rewrite, tag push, TTL and checksum) | bridged 64 B 36, 1,500 B 19; routed 64 B 36, 1,500 B 19 cycles (Lab-min 35, 19, 36, 20) | `make test TB=top`, run `idle_latency` |
| 1-to-8 multicast of 256-byte frames at line rate, no ingress drop, every copy in order | port 0 at line rate, group of all eight ports | 2,000 frames: 0 ingress drops, 16,000 copies delivered in order, 0 lost | `make test TB=top CFG=edge`, run `mc_target` |
| 7-to-1 incast of 1,500-byte frames: port 0 never idle while its queues hold data, no other port loses a frame | ports 1-7 to port 0 at line rate, port 0 to ports 1-7 | port 0 idle 0 cycles while its queues held data; 0 frames lost to ports 1-7 (120 frames per source); Lab-min (ports 1-3 at 3/5 of line rate, test plan): port 0 idle 0 cycles, 0 frames lost, parser input never held back | `make test TB=top`, run `incast` |
| DWRR shares within 2 % of the weights over 20,000 mixed-size frames | eight queues of one port, distinct weights, all backlogged | largest relative share error 0.16 % (16 basis points); Lab-min, four queues: 0.01 % | `make test TB=top`, run `dwrr` |
| the same in the scheduler alone | every port of the configuration, at least 20,107 frames per port | 1.70 % (Edge), 0.08 % (Lab-min) | `make test TB=sch`, run `dwrr` |
| queue and port shapers within the scheduler chapter's 1 % tolerance | rates from 1 % to 50 % of 25G | at most 0.13 % | `make test TB=sch`, run `shaper` |
| the same through the whole switch | | queue 0.01 %, port 0.01 % (Lab-min: queue 0.05 %, port 0.01 %) | `make test TB=top`, run `shaper` |
| prefix lookup one per cycle at a fixed latency | every cycle, both families filled to the route mix | 9 cycles, 222,358 lookups checked | `make test TB=lpm CFG=edge`, run `capacity` |
| learning without stealing lookup slots | learn rate idle / with a lookup every cycle | 2.00 / 20.00 cycles per learn (chapter: at most 32) | `make test TB=em`, run `learn` |
| buffer wait bounds under a stream of reads | longest held cell write | 31 cycles (chapter's bound 96) | `make test TB=bmqm`, run `bound` |
| dispatcher at line rate | every MAC port with 64-byte frames, dispatcher bench | 4,000 beats in 4,000 tx_clk cycles on every port (3,999 in 3,999 on some) | `make test TB=ped CFG=edge`, run `linerate` |
| buffer manager: one cell write and one cell read per cycle (architecture budget) | the largest frames written while the egress reads cells of the same bank in 55 % and 70 % of the cycles, 2,000-cycle windows | one core word taken per cycle at the input in every window, both configurations | `make test TB=bmqm`, run `rate` |
| the join never waits on the release queue | half the buffer's cells held by live multicast frames whose unicast copies are not dequeued (Edge-switch 8,192, Lab-min 128), unicast frames behind | every frame handed over, the unicast frames decided (longest wait 294 cycles on Lab-min, 291 on the Edge-switch), every cell back | `make test TB=bmqm`, run `reserve` |
| watermarks and latency histograms exact at the top level | congested random traffic, pause, incast, programmed bin edges, reads, read-and-clear and snapshots under traffic | every queue's watermark and every bin equal to the model's, computed from its own cycle counts of the queue manager's enqueues and dequeues, both configurations | `make test TB=top`, run `obs_exact` |
| packet tracer without lost records | traced frames of the most copies (every port, mirror, CPU) back to back | every record equal to the model's, none lost, both configurations | `make test TB=top`, run `trace_copies` |
| packet tracer and capture buffer against the model | traced frames of every kind; trigger conditions under random traffic | every record and every entry read back equal to the model's (Edge-switch capture: 1,232 entries) | `make test TB=top`, runs `trace`, `capture` |
| deliberate test bugs caught | thirty one-line faults drawn once from the units' RTL | 25 caught by their tests; 5 survive, each equivalent by reasoning, 2 of them waived (the requirements' limit) | `make mutants` (after `make test`) |
| line and branch coverage of the RTL at least 90 % | Lab-min subset: top-level runs, parser and control benches | lines 96.3 %, branches 92.2 % over the RTL; below 90 % in five units (verification chapter) | `make test COV=1` and `make coverage` on the subset |
| parser at 625 MHz, ASAP7 slow corner | setup slack of the parser alone | +107.5 ps after placement | `make synth-unit UNIT=prs UNIT_STEP=place` |
| Lab-min units at most 40,000 cells after synthesis (the size aimed at for the unit-by-unit layout) | each unit alone, the RTL of this release | aggregator 39,478, editor and dispatcher 39,695, buffer manager 37,815 (within the aim); exact match 49,866, observability 196,518 (missed) | `make synth-unit UNIT=<unit> UNIT_STEP=synth ITA_CFG=lab` |
| Lab-min synthesis | 483,813 cells; worst slack +229.2 ps (units as they stood partway through this release's work; not rerun on the final RTL) | `make synth-lab`, `make synth-lab-sta` |
| Lab-min parser layout: every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | the parser alone through detailed routing and the final report, 625 MHz | 0 violations, 32,344 nets routed; setup +231.3 ps (slow), +755.1 ps (fast); hold +89.5 ps (slow), +39.4 ps (fast) | `make pnr PNR_UNITS=prs` |
| the same for the control unit | core clock 625 MHz, control clock 200 MHz | 0 violations, 6,695 nets routed; setup +467.9 ps (slow), +541.0 ps (fast); hold +67.8 ps (slow), +30.4 ps (fast) | `make pnr PNR_UNITS=ctl` |
| the same for the multicast replicator | 625 MHz, one register-file macro | 0 violations, 9,752 nets routed; setup +609.4 ps (slow), +1,016.9 ps (fast); hold +87.8 ps (slow), +19.1 ps (fast) | `make pnr PNR_UNITS=mcr` |

## Known issues

Not met or not built in this release:

- Edge-switch run `route_change`: its routed traffic offers ports 2 to 4 and the CPU port
  more than they transmit for longer than the buffer holds, and it programs no admission
  thresholds, so the buffer is exhausted and the frames written after that are dropped
  (`DROP_BUF_EXHAUSTED`, 9,298 frames), which the model does not time; the frames the
  scoreboard misses equal the exhaustion drops the switch counted, and every cell is free at
  the end. With admission thresholds off (their reset state) live multicast frames are bounded
  only by the buffer, so a slow port can take all of it.
- Layout: of the Lab-min units the parser, the control unit and the multicast replicator are
  laid out (`make pnr PNR_UNITS=prs`, `ctl` and `mcr` pass); `make pnr` of all twelve units does not yet pass, and the gate-level test of the synthesized
  Lab-min netlist (one top-level test, reset from X in Icarus) was not run.
- Edge-switch timing: `make synth` has no timing step (two attempts: the first stopped while
  reading the netlist after 2 hours 42 minutes of synthesis, the second in the ABC mapping of
  the buffer manager). Of the units alone at 625 MHz the parser meets it after placement; the
  action resolver misses it by 58 ps after placement (the write-mask fan-out of its packed
  register-file tiles); the queue manager (704 macros) was stopped in placement (its
  descriptor RAM needs registered fan-out and a pipelined read, which lengthen the dequeue
  latency; not in this revision); the buffer manager and the exact-match engine are
  synthesized only (the exact-match way RAMs use 76 of the 128 bits of their tiles' rows and
  have no registered address fan-out); the other units are not placed.
- Edge-switch dispatcher: its egress FIFOs (18,810 flip-flops) stay in flops, where the RAM map
  finds register-file tiles about 2.7 times larger.
- Lab-min sizes after synthesis (`make synth-unit UNIT=<u> UNIT_STEP=synth ITA_CFG=lab`, RTL
  of this release) against the 40,000 cells per unit that the unit-by-unit layout aims at:
  observability 196,518 (the twelve counter banks with their pipelines, the small counter,
  snapshot and deferred-event arrays in flops, and the packet tracer's record RAM: sixteen
  banks of four words in flops, which the lossless write of every record of a cycle needs),
  exact match 49,866 (the sixteen way-RAM read ports of the two lookups in flops: register-file
  tiles are larger with their placement halo); the aggregator (39,478), the editor and
  dispatcher (39,695) and the buffer manager (37,815) are within it with small margins. The
  implementation chapter lists the contributors. None of these units is timed after its
  changes.
- Coverage: `make coverage` measures the RTL's line and branch coverage but is not in CI: a
  bench built with line coverage takes about 30 minutes to compile (Lab-min top level), and on
  the subset measured (Lab-min top-level runs and the parser and control benches) the
  branches of the prefix engine, observability unit, parser, queue manager and resolver and
  the lines of the queue manager are below the requirements' 90 % (verification chapter); a
  run that ends on an error writes no data, so the target cannot pass while a known failure
  is selected.
- Mutants: `make mutants` (thirty deliberate test bugs, dv/mutants/mutants.tsv) is not in CI
  because it does not pass: 25 of the 30 faults are caught; 5 survive, each equivalent by
  reasoning (m01: a second bound of the resolver's table index that only the cycles before
  reset can reach; m13: a parser input condition that the core-bus rule makes redundant; m03
  and m28: reset values of the counter banks and the snapshot copy that the init sweep after
  every reset overwrites; m18: the next-cell valid of a read context, always 0 at a frame's
  final read); two are waived, the requirements' limit, and the other three are neither
  proved equivalent by eqy nor caught by a new test. The table has not been run as a whole since this
  release's changes to the buffer manager, the editor, the observability unit, the exact-match
  engine and the aggregator: every row still applies to the RTL, and m10, whose statement was
  rewritten, was run on its new statement and is caught by its test.
- A frame aborted at ingress by a reset of its port's receive clock is counted as a MAC error.

Failing runs kept in the suite (`dv/known_failures.txt`, a line and a reason each):

- `top/edge/route_change`: the buffer exhaustion its load causes (above).

Limitations and weaknesses:

- The top-level scoreboard cannot see the queue of a frame on a MAC port: where one frame has
  two copies with the same bytes for one port in different queues (a mirror copy and an
  unedited forwarded or list copy), it infers which copy left by the order lists (fewest
  copies ahead, then a swap when a later frame shows the other), so in runs that lose
  copies a wrong inference can report a false error or let an order fault between those two
  copies pass. On the CPU port it uses the queue of each dequeue (exact); a CPU-port frame
  cut by a reset of its domain after its dequeue leaves a stale note that can misdirect a
  later copy of the same frame.
- CI takes longer than the requirements' half-hour aim: `.ci/run` took 37 minutes on a clean
  clone with an empty HOME on the 8-core machine while layout runs went on beside it (326 test
  runs, one a known failure); the Edge-switch top-level runs `capture`, `dwrr` and `obs_exact`
  (about 9 minutes) are the longest, and the top-level builds take several minutes each.
- Packet tracer: no record is lost for lack of room (LOST_BUSY always 0) and no traced frame is
  held; the prefix-engine record holds no key; the transmit trace table is sized for the
  shortest frames and its bound is asserted in simulation, not counted in the device. The
  top-level checks cannot tell apart the editor and transmit records of two copies of one
  frame to one port (they carry no queue) and leave those out of the per-copy checks.
- Capture buffer: the drop-reason trigger sees only the drops decided at the buffer manager's
  join (admission drops match DROP_NONE).
- Watermarks and histograms at the top level (`obs_exact`): the buffer-wide watermark is
  exact only in the phase with every frame held (bounds elsewhere); deliberate faults of one
  cycle in the model's enqueue count and in the snapshot's cut of the bins were not found by
  the run, so those two cycle offsets rest on the chapter text.
- Lab-min buffer RAMs: the release queue of one entry per cell and the write-collect registers
  add about 3,600 bits and 384 flip-flops to Lab-min's buffer manager.
- Frames lost to a port-clock reset are counted with 0 bytes, and a frame the MAC finished
  less than about five core cycles before such a reset is counted as aborted.
- The counter banks read the snapshot RAM one stage later than before this release; a
  planted fault that moves the read back passed both snapshot runs of the observability
  bench, so that change rests on reasoning.
- The resolver chapter does not say which traffic class a directed inject frame carries (the
  RTL gives the inject queue; the model does not compare it).
- Every reset input must be held low for at least two cycles of the slowest clock
  (`ctrl_clk`, 10 ns); a shorter pulse can leave a crossing FIFO with stale pointers.
- The next-hop rewrite half is written in two halves by two accesses: a frame may see one
  half old and the other new (editor chapter; software changes a next hop by pointer swap).
- The editor takes an extra read slot for a frame that grows past a word boundary (and on
  the Edge-switch for a multi-word frame that shrinks); with all eight Edge-switch ports at
  line rate, frames of 129 to 256 bytes that all need one exceed one slot per cycle.
- Prefix pools hold the specification's route mix, not every prefix set; the Edge-switch
  prefix engine's init sweep takes 39,424 cycles.
- Egress mirroring applies to unicast frames only; an inner-tag operation is never set by the
  resolver or the replicator (the editor supports it).
- The dispatcher's transmit-disabled drops wait up to about 14,100 cycles behind buffer-manager
  drop events on their shared event path (bounded, not lost).
- Learning: hit bits are set only by source lookups with learning enabled; learn events are
  not filtered before the learn queue; age-outs are not queued for the CPU in notify mode.
- The table-access front end (capture of an owned request, wait counter, claim, response) is
  written again in every unit instead of one common cell.
- Module size: `ita_bm.sv` has 819 lines of code (ports, declarations, instances and
  assertions included), past the coding standard's split at about 600 lines of logic; it is
  not split in this release.
