# Itasca-ESW

An eight-port, 200 Gb/s shared-buffer Ethernet switch pipeline in hand-written
SystemVerilog. This release forwards bridged unicast end to end: ingress aggregation, a
line-rate L2-L4 header parser, exact-match MAC/VLAN lookup, the action resolver's bridging
part, a shared cell buffer, per-port queues, the scheduler's port level with strict-priority
queues, and the dispatcher into the MAC clock domains, with 64-bit counters, indirect access
to every table and interrupts through AXI4-Lite.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Block diagram

```
 rx[p] -> ING ---core bus---> PRS ---words--------------------------> BM ---> QM <--> SCH
 inject ->  |                  |                                      ^  |      |       |
            |                  +--parse result--> RSV <-> EM          |  |      v    dequeue
            |                                      +---descriptor-----+  |   dequeue     |
 tx[p]  <- PED (read contexts, egress FIFOs, core-to-64 gearbox, CDC) <--cells--+ response
 trap   <-/      OBS counter engine <-- event bus         CTL: AXI4-Lite, registers, table access, irq
```

ING ingress aggregator, PRS header parser, EM exact-match engine, RSV action resolver, BM
buffer manager, QM queue manager, SCH egress scheduler, PED packet editor and dispatcher
(dispatcher path), OBS observability (counter engine), CTL control unit.

## Configurations

| | Edge-switch (`ita_esw_edge`) | Lab-min (`ita_esw_lab`) |
|---|---|---|
| MAC ports | 8 x 25G | 4 |
| core word | 512 bit at 625 MHz | 128 bit at 625 MHz |
| queues per port | 8 | 4 |
| buffer | 1 MiB (16,384 cells of 64 B) | 16 KiB (256 cells) |
| MAC table / CAM | 16K / 32 | 64 / 4 |
| VLAN table | 4K | 64 |
| largest frame | 9,216 B | 2,048 B |

Lab-min's 128-bit core bus carries 80 Gb/s, less than its four ports at line rate; the
performance targets are the Edge-switch's.

## Using it

```
make lint test elab      # the CI targets: lint both configurations, all tests, Yosys checks
make test TB=prs CFG=lab # one testbench in one configuration
make formal              # SymbiYosys proofs of the arbiter, credit counter, FIFO, skid buffer
make corpus              # regenerate the scapy corpus in tests/cases/
make synth-lab           # OpenROAD flow synthesis of Lab-min on ASAP7
```

Tools: Verilator 5, slang, Yosys with read_slang, Verible, SymbiYosys with yices, Python 3
with scapy (`dv/corpus/requirements.txt`). `.ci/run` installs the Python packages, checks
that the corpus equals its generator's output, and runs the command above and `make formal`.

## Features that work

Each item is exercised by a test of `make test`; the top-level tests (`TB=top`)
run the whole switch against the reference model.

- Per-port ingress: dual-clock packet FIFOs written through a 64-to-core gearbox, runt drop,
  overflow drop with write-pointer rewind, truncation at the per-port maximum length, MAC
  error marks, receive enable; each drop counted with its reason.
- CPU inject with the 16-byte inject header (through the pipeline as a given port, or
  directed to a port and queue); CPU trap stream with the 16-byte trap header.
- Packet-level round robin and a packer that starts frames on any 8-byte lane and shares
  words between frames, one word per core cycle.
- Header parser: Ethernet, two VLAN tags, two MPLS labels, IPv4 or IPv6 with up to two
  extension headers (hop-by-hop, routing, fragment, destination options, AH), TCP or UDP;
  presence vector, offsets, 5-tuple with full IPv6 addresses, malformed causes including the
  IPv4 header checksum, fragmented flag, 256-byte parse window; same-type collision hold;
  one packet per cycle. Checked against the scapy corpus at every start lane.
- Exact match: two 4-way hash tables (two copies each for the destination and source
  lookups) and the overflow CAM, one lookup pair per cycle, table-access writes with
  read-after-write forwarding in every cycle of a lookup's flight.
- Resolver (bridging): ingress VLAN, VLAN membership filter, port table, traffic class from
  port default, PCP or DSCP, discard and trap entries, reserved multicast to the CPU, same-port
  drop, malformed drop, with drop-reason and trap-reason codes.
- Buffer manager: realignment to cell boundaries, two single-port banks with per-bank free
  lists and the bank rule, aborts on MAC error, truncation, buffer exhaustion mid-frame and no
  free descriptor, cells freed as they are read.
- Queue manager: descriptor pool, per-queue lists for every port's queues including the CPU
  port, one enqueue and one dequeue per cycle with same-queue forwarding, enqueue timestamps.
- Scheduler: round robin over ports with dispatcher credits, pause at frame boundaries,
  strict priority over a port's queues, one decision per cycle.
- Dispatcher: per-port read contexts at no less than line rate (no underrun, asserted),
  egress FIFOs, core-to-64 gearbox, crossing into tx_clk, tready back-pressure, tuser abort,
  transmit enable.
- Counters: 64-bit packet and byte counters per port and direction, per queue (enqueue,
  dequeue, drop) and per drop reason, read and read-and-clear through table access, with a
  bounded wait under a full-rate event burst.
- Control: AXI4-Lite slave with SLVERR on unmapped addresses and on table-access timeout,
  register file, indirect read and write of the units' tables, interrupt status, mask and
  W1C per unit with one level output, init sweep with an init-done bit.

## Measured results

Each figure names the make target and run that printed it (Edge-switch unless stated).

| target | figure | measured | make target, run |
|---|---|---|---|
| full-stack parse latency at most 10 cycles | first word to parse result, every start lane | 9 (lanes 0-3), 10 (lanes 4-7) cycles; Lab-min 14 | `make test TB=prs`, run `latency` |
| parser one packet per cycle | back-to-back 64-byte frames | 1,200 frames in 1,200 cycles | `make test TB=prs`, run `rate` |
| line rate, 64-byte frames, zero drops over 20,000 | 8 ports, tvalid held high, uniform unicast | 20,000 frames, 0 drops | `make test TB=top CFG=edge`, run `line_rate` |
| the same with 25GbE spacing | | 20,000 frames, 0 drops | `make test TB=top CFG=edge`, run `line_rate_25g` |
| parser and lookups one packet per cycle over at least 1,000 cycles | ingress FIFOs filled, then released | 3,200 consecutive cycles | `make test TB=top CFG=edge`, run `parser_burst` |
| parser at 625 MHz, ASAP7 slow corner | setup slack of the parser alone with the shipped mask | +118.8 ps after placement, +42.1 ps after global routing | `make synth-unit UNIT=prs UNIT_STEP=place` (and `grt`) |
| idle latency at most 40 cycles | last word at the parser input to first word into the egress FIFO | 64 B: 29 cycles; 1,500 B: 15 cycles (Lab-min 28 and 15) | `make test TB=top`, run `idle_latency` |

## Known issues

Features of the specification not built in this release:

- Prefix-match engine: routed frames (router MAC) are dropped with `DROP_ROUTING`; the
  next-hop table does not exist yet (`TBL_RSV_NHOP` answers with an error).
- Multicast replicator: flood, group destinations and mirror copies are dropped with
  `DROP_REPLICATION`; no copy-to-CPU source; `TBL_RSV_GROUP` answers with an error.
- Hardware learning and aging (the exact-match engine's maintenance ports are tied off).
- Admission thresholds and multicast reference counts in the buffer manager.
- Queue shapers, DWRR group and port shaper (strict priority only); the DWRR, incast and
  multicast targets are not measured.
- Header editing and the realigning shifter (frames leave unchanged); `TBL_PED_NHOP` answers
  with an error.
- Counter snapshot, watermarks, latency histograms, capture buffer and packet tracer.
- Coverage and mutant targets of the CI. Synthesis of the whole Edge-switch (`make synth`)
  has not been run; `make pnr` fails on purpose: the unit-by-unit layout flow that Lab-min
  needs is not built.

Limitations and weaknesses:

- Every reset input must be held low for at least two cycles of the slowest clock
  (`ctrl_clk`, 10 ns); a shorter pulse can leave a crossing FIFO with stale pointers.
- Lab-min synthesizes to about 420,000 cells (`make synth-lab`), mostly small arrays below the
  4,096-bit macro threshold that the RAM wrapper maps to flops; layout, which the requirements
  allow unit by unit past 40,000 cells, has not been run.
- Timing at 625 MHz is measured unit by unit only (`make synth-unit UNIT=<unit>`, Edge-switch,
  ASAP7 slow corner; the implementation chapter of the specification has the table). The
  parser meets it after placement (+118.8 ps, `UNIT_STEP=place`) and global routing
  (+42.1 ps, `UNIT_STEP=grt`), the resolver after placement (+330.4 ps); the scheduler,
  aggregator and dispatcher show positive slack (+239 to +739 ps) only at the floorplan step,
  which has no wire delay. The exact-match engine, queue manager and
  buffer manager were not timed: placement of their 516 to 768 RAM macros did not finish, and
  their floorplan figures show unbuffered address nets to the macros. The exact-match
  engine's hit-bit RAM (1 bit wide) occupies 128 macros on the Edge-switch. These figures are
  of the RTL before the buffer manager's read hold; they have not been rerun since.
- The buffer manager's held writes have no fixed wait bound, and a long unbroken stream of cell
  reads can delay the walker and then admission (Lab-min).
- A sustained storm of short dropped frames on several ports can exceed the event bus; the
  lost drop events are flagged per port.
- `TBL_QM_PD` waits for a cycle without a dequeue request and can time out under a dequeue
  on every cycle.
- A frame cut by a port-clock reset is counted as transmitted; a frame aborted by a source
  reset at ingress is counted as a MAC error.
- The table-access tag is 4 bits: a late answer of an access 16 accesses back would end the
  current one.

Failing runs kept in the suite are listed, each with its reason, in `dv/known_failures.txt`.
