Architecture
============

This chapter gives the structure of the block: configurations, clock domains, units and the
path of a packet. The interfaces between units are in :doc:`interfaces`; each unit has a
microarchitecture chapter of its own.

Configurations
--------------

One RTL serves every configuration. Each module takes one parameter, ``CFG`` of the record
type ``ita_cfg_pkg::cfg_t``, and derives its widths and depths from it through the functions
of ``ita_cfg_pkg``. ``cfg_check()`` rejects a configuration outside the limits of the
interface types at elaboration. Two wrapper tops elaborate the shipped configurations.

.. list-table::
   :header-rows: 1

   * - parameter
     - Edge-switch (``ita_esw_edge``, main)
     - Lab-min (``ita_esw_lab``, smallest)
   * - MAC ports / CPU port
     - 8 / 1
     - 4 / 1
   * - core word
     - 512 bit, 8 lanes of 8 bytes
     - 128 bit, 2 lanes
   * - queues per port (CPU port included)
     - 8
     - 4
   * - buffer
     - 1 MiB, 16,384 cells of 64 bytes in 2 banks
     - 16 KiB, 256 cells in 2 banks
   * - MAC table / overflow CAM
     - 2 hashes x 2,048 buckets x 4 ways / 32
     - 2 x 8 x 4 / 4
   * - IPv4 / IPv6 prefixes
     - 4K / 1K
     - 32 / 8
   * - next hops / multicast groups
     - 4K / 1K
     - 16 / 8
   * - capture buffer
     - 256 entries
     - 16 entries
   * - VLAN table
     - 4K
     - 64 (other VIDs are unknown VLANs)
   * - largest frame
     - 9,216 bytes
     - 2,048 bytes
   * - ingress packet FIFO per port
     - 512 rows of 64 bytes
     - 256 rows of 16 bytes

The interface types in ``ita_pkg`` are sized for the largest value a configuration may take
(the ``MAX_*`` constants of ``ita_cfg_pkg``); RAMs store only the configured width.

Clock domains
-------------

.. list-table::
   :header-rows: 1

   * - clock
     - frequency
     - logic
   * - ``i_core_clk``
     - 625 MHz
     - everything from the read side of the ingress FIFOs to the write side of the egress
       FIFOs, the register file and the table-access engine
   * - ``i_rx_clk[p]``, ``i_tx_clk[p]``
     - 390.625 MHz, mutually asynchronous
     - the MAC side of the ingress and egress FIFOs
   * - ``i_ctrl_clk``
     - 200 MHz
     - the AXI4-Lite slave, the CPU inject and trap streams, the interrupt output

Each domain has one active-low reset input, synchronized by ``ita_reset_sync`` (asynchronous
assertion, synchronous release) and used synchronously by every other register. The resets
may be asserted and released in any order: every crossing cell resets both of its sides when
either side is reset, so a crossing comes out of reset empty. After reset each unit sweeps its
RAMs (tables, free lists, counters, valid bits) and reports done; the control unit shows the
AND of these as the init-done status bit, and the ingress aggregator accepts frames only
after it.

Every crossing goes through a common cell: ``ita_async_fifo`` (gray pointers, with packet
commit and rewind) for data, ``ita_cdc_handshake`` for requests, responses and quasi-static
configuration, ``ita_sync_2ff`` for levels (pause, interrupt, enables). No other signal
crosses a domain.

Common cells
------------

``rtl/common`` holds the cells that every unit shares; they import no switch package and
take their widths by parameter. Beside the crossings above and the RAM wrappers
(``ita_ram_1p``, ``ita_ram_1r1w``, ``ita_ram_2c``): ``ita_sync_fifo`` (flop FIFO),
``ita_ram_fifo`` (FIFO on a one-read one-write RAM, with a fill sweep for free lists; its
head a two-entry output buffer of flops, or with ``HEAD_RAM`` = 1 the RAM's read register),
``ita_skid_buf``, ``ita_rr_arb``, ``ita_credit_cnt``, ``ita_ta_front`` and ``ita_tap_reg``.

``ita_ta_front`` is the table-access front end of a unit: it captures a request the unit
owns with the unit's decoded fields, holds it pending until the unit serves it (a new request
replaces one still pending), counts its wait and claims a slot after ``TA_CLAIM_WAIT``
cycles (``CLAIM_PULSE``: one cycle, again every ``TA_CLAIM_WAIT`` cycles of waiting, as the
prefix engine and the resolver stall their input; ``CLAIM_LEVEL``: held from the claim time
after the capture until served, as the buffer manager, the replicator and the dispatcher's
next-hop table use it), and answers two cycles after the serve cycle with the read data of
the cycle after it, or at once for a request the unit answers directly (the aggregator's
status, the dispatcher's next-hop writes). The prefix engine, the resolver, the buffer
manager's cell, link and status tables, the replicator, the dispatcher and the aggregator use
it; the exact-match engine, the queue manager, the scheduler, the observability unit and the
buffer manager's admission tables keep front ends of their own. ``ita_tap_reg`` registers a
one-cycle record tap (a packet-trace tap) from one or more sources in priority order, valid
bit with reset and record with an enable; the buffer manager, the resolver and the aggregator
register their trace taps with it.

SymbiYosys proves ``ita_rr_arb``, ``ita_credit_cnt``, ``ita_sync_fifo``, ``ita_skid_buf``,
``ita_ram_fifo`` (depth 4, both heads, with and without the fill sweep), ``ita_ta_front``
(each claim mode) and, in multiclock mode with both clocks free, ``ita_async_fifo``: every
property, ordering included, for two entries with and without packet commit; occupancy, full
and empty for four entries, whose ordering is checked to a bounded depth only (``make
formal``, ``dv/formal``; the same properties run as concurrent SVA in the Verilator bench
``common_fv``).

Units and the path of a packet
------------------------------

::

   rx[p] -> ING ---core bus---> PRS ---words---------------------------> BM ---> QM <--> SCH
   inject ->  |                  |                                       ^  |      |       |
              |                  +--parse result--> RSV <-> EM          |  |      |    dequeue
              |                                      |                  |  |      v       |
              |                                      +---descriptor-----+  |   dequeue     |
   tx[p]  <- PED (read contexts, egress FIFOs, core-to-64 gearbox, CDC) <--cells--+ response
   trap   <-/      OBS counter engine <-- event bus from every unit
                   CTL (AXI4-Lite, registers, table access, interrupts) --table-access bus--> all

* ING, ingress aggregator (:doc:`ing`): per-port dual-clock packet FIFOs with frame checks,
  the CPU inject source, packet-level round robin and the packer that places each frame on
  the next 8-byte lane of the core word.
* PRS, header parser (:doc:`prs`): the chain of per-protocol stages of the paper "Design
  Methodology of Configurable High Performance Packet Parser for FPGA" (sections III and IV),
  one parse result per packet.
* EM, exact-match engine (:doc:`em`), and RSV, action resolver (:doc:`rsv`): MAC/VLAN
  lookups and the forwarding decision, fixed latency, one packet per cycle.
* BM, buffer manager (:doc:`bm`): joins descriptors with words, writes 64-byte cells into two
  single-port banks, aborts and drops.
* QM, queue manager (:doc:`qm`): packet descriptors, per-queue linked lists.
* SCH, egress scheduler (:doc:`sch`): port selection by credits and pause, queue selection.
* PED, packet editor and dispatcher (:doc:`ped`): per-port read contexts, egress FIFOs, the
  gearbox to 64 bits and the crossing into the port clock; the CPU trap port.
* OBS, observability (:doc:`obs`): 64-bit counters in SRAM fed by the event bus.
* CTL, control unit (:doc:`ctl`, :doc:`registers`): AXI4-Lite, register file, table access,
  interrupts.

Ordering and flow control
-------------------------

Frames from one ingress port to one egress queue leave in arrival order. Back-pressure exists
only from BM back to ING (valid/ready on the core bus, and the descriptor credits that the
parser holds) and from the MACs' tready into PED; everything between the parse result and BM
has a fixed latency. Every stall chain ends at a FIFO that can drop (the ingress FIFOs) or at
a MAC. Every discarded frame carries exactly one drop-reason code (``ita_pkg::drop_reason_e``)
and is counted once.

Latency budget at 625 MHz
-------------------------

From the last word at the parser input to the first word into the egress FIFO, 40 cycles in
all (architecture decision): parser 10; lookups and resolver 12; join, cell write and
admission 3; enqueue and scheduler 5; descriptor and first cell read 4; editor and shifter 5;
dispatcher 1. The figures each unit reaches are in its chapter; the measured total is in the
README with the make target that measured it.
