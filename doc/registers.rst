Registers
=========

This chapter is the register map of the Itasca-ESW AXI4-Lite control slave. The RTL package
``ita_regs_pkg`` (``rtl/ctl/ita_regs_pkg.sv``) and the C header ``sw/ita_esw_regs.h`` carry the
same addresses, fields and reset values; both are written by hand and kept in step with this
chapter. The control unit that implements the map is described in the chapter "Control unit".

General rules
-------------

* 16-bit byte address space, 32-bit registers, little-endian bit numbering (bit 0 is the
  least significant bit of ``WDATA``/``RDATA``).
* Address bits 1:0 are ignored: every access is to the 32-bit word at ``address & ~3``.
* ``AWPROT`` and ``ARPROT`` are ignored.
* ``WSTRB`` applies to every writable register: a byte whose strobe is low keeps its value
  (for write-one-to-clear and write-one-to-set registers, a byte whose strobe is low clears or
  sets nothing). A write of ``TA_CTRL`` starts a table access whatever the strobes are, with
  ``TA_CTRL`` as it stands after the strobed bytes have been written.
* Unmapped address: a read returns ``RDATA = 0`` with ``RRESP = SLVERR`` (2'b10); a write
  changes nothing and returns ``BRESP = SLVERR``. Every address not listed below is unmapped,
  and so is the per-port block of every port at or above ``CONFIG0.PORTS``, and every
  per-unit interrupt register of a unit number at or above 10.
* Read-only register: a write changes nothing and returns ``OKAY``.
* Write-only register (``IRQ_SET``): a read returns 0 with ``OKAY``.
* Reserved bits (not listed in a register's field table) read as 0; writes to them are
  ignored.
* Access types: ``RO`` read only; ``RW`` read and write; ``W1C`` write 1 to clear;
  ``WO`` write only (write 1 to set).
* ``CFG`` below is the configuration the block was built with (Edge-switch or Lab-min).
* While the core clock domain is in reset, every access is answered with ``SLVERR``
  (read data 0); an access in flight when the core domain enters reset is answered with
  ``SLVERR``. All registers return to their reset values with the core domain reset.

Register summary
----------------

=========== ==================== ====== ===================================================
Address     Name                 Access Function
=========== ==================== ====== ===================================================
0x0000      ID                   RO     identification, reads 0x4954_4553 ("ITES")
0x0004      VERSION              RO     major and minor version
0x0008      CONFIG0              RO     ports, lanes, queues, CPU port id
0x000C      CONFIG1              RO     buffer cells, largest frame
0x0010      CONFIG2              RO     packet descriptors, total queues
0x0014      STATUS               RO     init done
0x0018      SCRATCH              RW     no function (software test)
0x0020      TS_LO                RO     timestamp bits 31:0; a read captures bits 63:32
0x0024      TS_HI                RO     timestamp bits 63:32 captured by the last TS_LO read
0x0030      ROUTER_MAC_LO        RW     router MAC address bits 31:0
0x0034      ROUTER_MAC_HI        RW     router MAC address bits 47:32; a write commits both
0x0100      TA_CTRL              RW     table access: table id, write, clear; a write starts
0x0104      TA_INDEX             RW     table access: entry index
0x0108      TA_TIMEOUT           RW     table access: timeout in core cycles
0x010C      TA_STATUS            RO     table access: outcome of the last access
0x0110      TA_WDATA0            RW     table access: write data bits 31:0
0x0114      TA_WDATA1            RW     table access: write data bits 63:32
0x0118      TA_WDATA2            RW     table access: write data bits 95:64
0x011C      TA_WDATA3            RW     table access: write data bits 127:96
0x0120      TA_RDATA0            RO     table access: read data bits 31:0
0x0124      TA_RDATA1            RO     table access: read data bits 63:32
0x0128      TA_RDATA2            RO     table access: read data bits 95:64
0x012C      TA_RDATA3            RO     table access: read data bits 127:96
0x0200      IRQ_SUMMARY          RO     one bit per unit with a pending interrupt; bit 31 any
0x0204      IRQ_STATUS           W1C    sticky interrupt event bits, all units
0x0208      IRQ_MASK             RW     interrupt mask, all units (1 = masked)
0x020C      IRQ_PENDING          RO     IRQ_STATUS and not IRQ_MASK
0x0210      IRQ_SET              WO     write 1 to set an IRQ_STATUS bit (software test)
0x0280+8u   IRQ_UNIT_STATUS(u)   W1C    IRQ_STATUS restricted to the event bits of unit u
0x0284+8u   IRQ_UNIT_MASK(u)     RW     IRQ_MASK restricted to the event bits of unit u
0x1000+16p  PORT_CTRL(p)         RW     MAC port p: receive and transmit enable
0x1004+16p  PORT_MAX_LEN(p)      RW     MAC port p: largest accepted frame, bytes
=========== ==================== ====== ===================================================

``u`` is an interrupt unit number 0 to 9 (table "Interrupt units"); ``p`` is a MAC port
0 to ``CFG.NPORTS - 1``.

Global registers
----------------

ID (0x0000, RO)
  ===== ====== ============ ================================================================
  Bits  Name   Reset        Description
  ===== ====== ============ ================================================================
  31:0  ID     0x4954_4553  constant, ASCII "ITES"
  ===== ====== ============ ================================================================

VERSION (0x0004, RO)
  ===== ====== ======= =====================================================================
  Bits  Name   Reset   Description
  ===== ====== ======= =====================================================================
  15:0  MINOR  0       minor version
  31:16 MAJOR  1       major version
  ===== ====== ======= =====================================================================

CONFIG0 (0x0008, RO)
  ===== ======== ============================ ==============================================
  Bits  Name     Value                        Description
  ===== ======== ============================ ==============================================
  7:0   PORTS    CFG.NPORTS (8 / 4)           MAC ports
  15:8  LANES    CFG.CORE_W / 64 (8 / 2)      8-byte lanes of the core word
  23:16 QUEUES   CFG.NQUEUES (8 / 4)          queues per port, CPU port included
  31:24 CPU_PORT CFG.NPORTS (8 / 4)           port id of the CPU port
  ===== ======== ============================ ==============================================

  Values in parentheses: Edge-switch / Lab-min.

CONFIG1 (0x000C, RO)
  ===== ========= ============================ =============================================
  Bits  Name      Value                        Description
  ===== ========= ============================ =============================================
  15:0  CELLS     CFG.NCELLS (16384 / 256)     64-byte buffer cells
  31:16 MAX_FRAME CFG.MAX_FRAME_B (9216 / 2048) largest frame in bytes
  ===== ========= ============================ =============================================

CONFIG2 (0x0010, RO)
  ===== ============ ========================================== ============================
  Bits  Name         Value                                      Description
  ===== ============ ========================================== ============================
  15:0  PDS          CFG.NPDS (16384 / 256)                     packet descriptors
  31:16 TOTAL_QUEUES (CFG.NPORTS + 1) * CFG.NQUEUES (72 / 20)   queues over all ports
  ===== ============ ========================================== ============================

STATUS (0x0014, RO)
  ===== ========= ====== ===================================================================
  Bits  Name      Reset  Description
  ===== ========= ====== ===================================================================
  0     INIT_DONE 0      every unit has finished its hardware init sweep (the AND of the
                         units' init-done outputs, registered once in the core domain)
  ===== ========= ====== ===================================================================

SCRATCH (0x0018, RW)
  ===== ======= ====== ====================================================================
  Bits  Name    Reset  Description
  ===== ======= ====== ====================================================================
  31:0  SCRATCH 0      read back as written; no function
  ===== ======= ====== ====================================================================

TS_LO (0x0020, RO) and TS_HI (0x0024, RO)
  The timestamp is a 64-bit count of core cycles since the core domain left reset (reset
  value 0, incremented every core cycle). Its bits 31:0 are the timestamp ``ts_t`` that every
  unit receives. A read of TS_LO returns bits 31:0 and, in the same core cycle, captures bits
  63:32 into TS_HI; a read of TS_HI returns the captured value (0 after reset, and unchanged
  by the counter). Read TS_LO first, then TS_HI, for a consistent 64-bit value.

  ======== ===== ====== ==================================================================
  Register Bits  Reset  Description
  ======== ===== ====== ==================================================================
  TS_LO    31:0  0      timestamp bits 31:0 (counts)
  TS_HI    31:0  0      timestamp bits 63:32 as captured by the last read of TS_LO
  ======== ===== ====== ==================================================================

ROUTER_MAC_LO (0x0030, RW) and ROUTER_MAC_HI (0x0034, RW)
  The router MAC address used by the action resolver is ``{ROUTER_MAC_HI[15:0],
  ROUTER_MAC_LO[31:0]}``. Both registers read back as written, but the address that the
  pipeline uses changes only when ROUTER_MAC_HI is written: it then takes the new
  ROUTER_MAC_HI value and the current ROUTER_MAC_LO value together. Write LO, then HI.

  ============= ===== ====== ================================================================
  Register      Bits  Reset  Description
  ============= ===== ====== ================================================================
  ROUTER_MAC_LO 31:0  0      MAC address bits 31:0 (bit 0 is the last bit of the last byte)
  ROUTER_MAC_HI 15:0  0      MAC address bits 47:32; a write commits the 48-bit address
  ============= ===== ====== ================================================================

  Bit order: the register pair holds the address as a 48-bit ``mac_t`` value of the
  interface package, the form in which the action resolver compares it with the parsed
  destination address. With the network order used on the wire (first byte in bits 47:40),
  the address 00-11-22-33-44-55 is written as ROUTER_MAC_HI = 0x0000_0011 and
  ROUTER_MAC_LO = 0x2233_4455.

Table-access window
-------------------

A table access reads or writes one entry of one table of one unit through the table-access
bus. Software writes TA_INDEX (and TA_WDATA0..3 for a write), then TA_CTRL. The AXI write of
TA_CTRL starts the access and completes (BVALID) only when the access has ended:

* ``BRESP = OKAY`` when the owning unit answered without error; TA_RDATA0..3 hold its answer
  data (for a read, the entry; for a write, what the unit returns, see the unit's chapter).
* ``BRESP = SLVERR`` when the unit answered with its error flag (index out of range, write to
  a read-only table, or another unit-specific refusal); TA_RDATA0..3 hold the answer data.
* ``BRESP = SLVERR`` when no answer arrived in time (see TA_TIMEOUT); TA_RDATA0..3 read 0.
  A table id that no unit owns always ends this way.

An AXI read issued while a TA_CTRL write is waiting is answered after the access ends. Each
access carries a new 16-bit tag (incremented by one per access, first access tag 1); an
answer with another tag (a late answer to an access that timed out) is ignored. A late
answer cannot end a later access: two accesses with the same tag are 65,536 accesses apart,
and every access takes at least the register round trip (more than 7 core cycles), so they
are more than 450,000 core cycles apart, while every unit answers within the bound its
chapter states (all of them far below that).

TA_CTRL (0x0100, RW)
  ===== ====== ====== ===================================================================
  Bits  Name   Reset  Description
  ===== ====== ====== ===================================================================
  7:0   TABLE  0      table id (ita_pkg ``table_id_e``; C header ``ITA_TBL_*``)
  8     WR     0      1 = write the entry from TA_WDATA0..3, 0 = read it
  9     CLR    0      read and clear (counter tables; other tables ignore it)
  ===== ====== ====== ===================================================================

  Every write starts an access with the written value; a read returns the last value
  written (bits 9:0).

TA_INDEX (0x0104, RW)
  ===== ====== ====== ===================================================================
  Bits  Name   Reset  Description
  ===== ====== ====== ===================================================================
  19:0  INDEX  0      entry index; its layout is defined by the owning unit
  ===== ====== ====== ===================================================================

TA_TIMEOUT (0x0108, RW)
  ===== ======= ====== ==================================================================
  Bits  Name    Reset  Description
  ===== ======= ====== ==================================================================
  23:0  CYCLES  4096   timeout in core cycles
  ===== ======= ====== ==================================================================

  The request pulse leaves in core cycle 0 of the access; an answer is accepted in cycles 0
  to CYCLES; without one the access ends with a timeout in cycle CYCLES (CYCLES = 0: at
  once). A timeout also sets interrupt event bit 4 (TA_TIMEOUT).

TA_STATUS (0x010C, RO)
  ===== ======= ====== ==================================================================
  Bits  Name    Reset  Description
  ===== ======= ====== ==================================================================
  0     DONE    0      the last access was answered by its unit
  1     ERR     0      ... and the answer carried the error flag
  2     TIMEOUT 0      the last access timed out
  23:8  TAG     0      tag of the last access
  ===== ======= ====== ==================================================================

  DONE, ERR and TIMEOUT are cleared when an access starts and set when it ends.

TA_WDATA0..3 (0x0110 to 0x011C, RW)
  Write data of a table access, reset 0. TA_WDATA0 holds bits 31:0 of the 128-bit entry,
  TA_WDATA3 bits 127:96. The values stay until written again (they are sent with every
  access, reads included).

TA_RDATA0..3 (0x0120 to 0x012C, RO)
  Answer data of the last access, reset 0; TA_RDATA0 holds bits 31:0. Set when the unit
  answers (also with its error flag), set to 0 when an access times out.

Tables and their data layouts are defined by the owning units in their chapters.
TBL_QM_QUEUE (0x60, chapter "Queue manager", "Tables"): its cells field, bits 71:57, reads the
queue's cell count saturated at 32,767; the count itself is exact, and copies of a multicast
frame can take it far above the buffer's cells. The tables of the observability unit
(chapter "Observability unit"); SNAP is index bit 16 and selects the snapshot copy of a counter
entry:

==================== ==== ================================= ================================
Table                Id   Index                             Data
==================== ==== ================================= ================================
TBL_OBS_PORT_CNT     0x90 ``{snap[16], dir[4], port[3:0]}``; bits 63:0 packets,
                          dir 0 rx, 1 tx; port 0 to         bits 127:64 bytes
                          CFG.NPORTS (the CPU port); tx:
                          frames sent whole (aborted ones
                          in TBL_OBS_DROP_CNT, reasons
                          DROP_TX_ABORT_RESET, _BAD)
TBL_OBS_Q_CNT        0x91 ``{snap[16], kind[8:7],           as above
                          qid[6:0]}``; kind 0 enqueue, 1
                          dequeue, 2 drop; qid = port *
                          CFG.NQUEUES + queue
TBL_OBS_DROP_CNT     0x92 ``{snap[16], reason[4:0]}``       as above
                          (ita_pkg ``drop_reason_e``)
TBL_OBS_MC_CNT       0x93 ``{snap[16], kind[8:7],           as above
                          qid[6:0]}``; kind 0 copy
                          enqueued, 1 copy dropped
TBL_OBS_MC_DROP      0x94 ``{snap[16], reason[4:0]}``       as above
TBL_OBS_EM_CNT       0x95 ``{snap[16], event[2:0]}``        bits 63:0 events
                          (ita_pkg ``em_evt_e``)
TBL_OBS_HIST         0x96 ``{snap[16], qid[9:3],            bits 63:0 dequeues in the bin
                          bin[2:0]}``
TBL_OBS_WM           0x97 ``{buf[7], qid[6:0]}``; buf 1:    bits 15:0 highest occupancy
                          whole buffer (qid 0)              (cells), bits 31:16 occupancy
                                                            now
TBL_OBS_CTRL         0x98 ``entry[2:0]``; 0 snapshot        entry 0: bit 0 COPY_BUSY, bits
                          (a write requests one), 1 to 7    15:8 COUNT, bits 63:32 TS;
                          histogram edges E0 to E6          entries 1 to 7: bits 31:0 edge
TBL_OBS_CAP_CFG      0x99 ``entry[5:0]``; 0 control, 1      entry 0: bit 0 EN, bit 1 WRAP,
                          status, 2 capacities, 16 + 8w +   bit 2 FREEZE, bits 7:4 WORD_EN,
                          p trigger word w part p           bit 8 CLEAR (write); entry 1:
                                                            WPTR, WRAPPED, STOPPED,
                                                            TRIGGERED, ARMED, WRITTEN,
                                                            MATCHED, NOREC_FULL, NOREC_SLOT
                                                            (chapter "Observability unit",
                                                            capture buffer)
TBL_OBS_CAP_META     0x9A entry, below ``CFG.CAPTURE``      record metadata: TS, TRACE_ID,
                                                            SEQ, SRC_PORT, LEN, CAP_LEN,
                                                            decision, WORDS, VALID; read only
TBL_OBS_CAP_BYTES    0x9B ``{entry, chunk[2:0]}``           bytes 16 chunk to 16 chunk + 15
                                                            of the record; read only
TBL_OBS_TRC_CTRL     0x9C ``entry[1:0]``; 0 control, 1      entry 0: bit 0 EN, bit 1 WRAP,
                          status, 2 count                   bit 8 CLR (write); entry 1:
                                                            WPTR, WRAPPED, FULL, WRITTEN,
                                                            LOST_FULL, LOST_BUSY; entry 2:
                                                            COMPLETE (chapter "Packet
                                                            tracer")
TBL_OBS_TRC_REC      0x9D slot, below                       one trace record: DATA, ID,
                          ``CFG.TRACE_RECORDS``             STAGE, LAST, VALID, TS (chapter
                                                            "Packet tracer"); read only
==================== ==== ================================= ================================

The counter tables (0x90 to 0x96) are read only (a write is answered with the error flag, so
``SLVERR``), an index outside the layout or range is answered with the error flag, and CLR
reads and clears the entry atomically (refused on a snapshot read). TBL_OBS_WM takes CLR as
"set the highest occupancy to the occupancy now". Table ids 0x99 to 0x9B are the capture
buffer's, 0x9C and 0x9D the packet tracer's; 0x9E and 0x9F are reserved for the same unit.

The buffer manager's admission tables (chapter "Buffer manager", "Tables"; layouts there) hold
configuration with these reset values, taken again with every reset of the core domain:

==================== ==== ============================= ====================================
Table                Id   Index                         Reset value
==================== ==== ============================= ====================================
TBL_BM_QADM          0x53 global queue id               ``ALPHA`` = 7 (alpha 1: a queue is
                                                        admitted while it holds fewer cells
                                                        than the shared free buffer),
                                                        ``RESERVE`` = 1 cell, on every queue
TBL_BM_PADM          0x54 port, the CPU port last       ``PLIM`` = 0, ``PLIM_EN`` = 0 (no
                                                        port limit)
TBL_BM_ADM           0x55 0                             read only; ``RESERVE_SUM`` reads the
                                                        number of queues after reset
                                                        (Edge-switch 72, Lab-min 20)
==================== ==== ============================= ====================================

The dynamic per-queue thresholds are therefore on out of reset: one congested queue cannot
take the whole buffer. Software that wants every frame admitted while cells last writes
``ALPHA`` = 0 and ``RESERVE`` = 0 to every queue.

Interrupts
----------

Every interrupt register holds the 32 event bits at the positions of ita_pkg ``irq_bit_e``:

===== ================= ====== =========================================================
Bit   Event             Unit   Source
===== ================= ====== =========================================================
0     ING_DROP          ING    any ingress drop
1     PRS_MALFORMED     PRS    the parser marked a frame malformed
2     BM_EXHAUSTED      BM     buffer exhausted in the middle of a frame
3     BM_NO_PD          BM     no free packet descriptor
4     TA_TIMEOUT        CTL    a table access timed out (set by CTL itself)
5     INIT_DONE         CTL    STATUS.INIT_DONE rose (set by CTL itself)
6     PED_UNDERRUN      PED    egress underrun (never expected)
7     RSV_TRAP          RSV    set with each descriptor that delivers a frame to the CPU
                               port with a trap reason (resolver chapter), also when the
                               buffer manager then drops the frame for its error mark
8     EM_LEARN_FAIL     EM     the learn engine found no free entry for a new address
9     EM_LEARN_NTF      EM     the learn-notify queue reached its programmed fill level
10    EM_AGE_OUT        EM     the aging sweeper removed an entry (notify enabled)
11    LPM_DRAINED       LPM    every lookup that could see a replaced trie pointer has left
12    OBS_CAPTURE       OBS    capture buffer triggered (or filled, one-shot)
13    OBS_TRACE         OBS    a traced frame's last trace record was written
14    MCR_DROP          MCR    the replicator dropped a copy
31:15 reserved          none   set only by IRQ_SET
===== ================= ====== =========================================================

Interrupt units (``u`` of the per-unit registers and the IRQ_SUMMARY bit):

= ====== ===========================
u Unit   Event bits
= ====== ===========================
0 CTL    4, 5 (0x0000_0030)
1 ING    0 (0x0000_0001)
2 PRS    1 (0x0000_0002)
3 RSV    7 (0x0000_0080)
4 BM     2, 3 (0x0000_000C)
5 PED    6 (0x0000_0040)
6 EM     8, 9, 10 (0x0000_0700)
7 LPM    11 (0x0000_0800)
8 OBS    12, 13 (0x0000_3000)
9 MCR    14 (0x0000_4000)
= ====== ===========================

An event pulse sets its IRQ_STATUS bit the next core cycle; an event in the same cycle as a
W1C write of its bit leaves the bit set. The interrupt output ``o_irq`` (level, active high,
in the control clock domain) is high while IRQ_PENDING is not zero, delayed by one core cycle
and a two-flop synchronizer.

IRQ_SUMMARY (0x0200, RO)
  ===== ===== ====== ===================================================================
  Bits  Name  Reset  Description
  ===== ===== ====== ===================================================================
  9:0   UNIT  0      bit u: IRQ_PENDING has a bit of unit u
  31    ANY   0      IRQ_PENDING is not zero (the state that drives o_irq)
  ===== ===== ====== ===================================================================

IRQ_STATUS (0x0204, W1C)
  ===== ====== ====== ==================================================================
  Bits  Name   Reset  Description
  ===== ====== ====== ==================================================================
  31:0  STATUS 0      sticky event bits; writing 1 clears a bit, 0 leaves it
  ===== ====== ====== ==================================================================

  INIT_DONE (bit 5) is set once after reset when the init sweeps finish, so it reads 1 from
  then until cleared.

IRQ_MASK (0x0208, RW)
  ===== ===== =========== ==============================================================
  Bits  Name  Reset       Description
  ===== ===== =========== ==============================================================
  31:0  MASK  0xFFFF_FFFF 1 = the status bit does not drive the interrupt (all masked
                          after reset)
  ===== ===== =========== ==============================================================

IRQ_PENDING (0x020C, RO)
  ``IRQ_STATUS & ~IRQ_MASK``, reset 0.

IRQ_SET (0x0210, WO)
  Writing 1 to a bit sets that IRQ_STATUS bit (as an event would); 0 leaves it. Reads 0.

IRQ_UNIT_STATUS(u) (0x0280 + 8u, W1C)
  Reads ``IRQ_STATUS & BITS(u)``, where BITS(u) is the unit's event bits (table above). A
  write clears ``WDATA & BITS(u)``: bits of other units are never changed. Reset 0.

IRQ_UNIT_MASK(u) (0x0284 + 8u, RW)
  Reads ``IRQ_MASK & BITS(u)``. A write sets ``IRQ_MASK`` bits in ``BITS(u)`` to the written
  values and leaves the others. Reset ``BITS(u)``.

Per-port registers
------------------

One block of 16 bytes per MAC port p, 0 to CFG.NPORTS - 1, at 0x1000 + 16p (ports 0 to 7 on
Edge-switch, 0 to 3 on Lab-min). The CPU port has no block. Offsets 0x8 and 0xC of a block
are unmapped.

PORT_CTRL(p) (0x1000 + 16p, RW)
  ===== ===== ====== ===================================================================
  Bits  Name  Reset  Description
  ===== ===== ====== ===================================================================
  0     RX_EN 1      receive enable (to the ingress aggregator, ``o_rx_enable[p]``)
  1     TX_EN 1      transmit enable (to the packet dispatcher, ``o_tx_enable[p]``)
  ===== ===== ====== ===================================================================

PORT_MAX_LEN(p) (0x1004 + 16p, RW)
  ===== ======= ================ ==========================================================
  Bits  Name    Reset            Description
  ===== ======= ================ ==========================================================
  13:0  MAX_LEN CFG.MAX_FRAME_B  largest accepted frame in bytes, FCS excluded (to the
                (9216 / 2048)    ingress aggregator, ``o_max_len[p]``)
  ===== ======= ================ ==========================================================

  A written value above CFG.MAX_FRAME_B is stored as CFG.MAX_FRAME_B (and reads back so).
  A value below 60 acts as 60 at the aggregator (it reads back as written).
  Bits 31:14 of the write data are ignored (after the strobes are applied, only bits 13:0
  are taken; for example writing 0xFFFF_FFFF stores CFG.MAX_FRAME_B).

What was checked
----------------

The C header ``sw/ita_esw_regs.h`` is checked against the RTL packages by the top-level test
``driver`` (``make test TB=top``, run ``driver``): every register address and constant of
``ita_regs_pkg`` that the test lists, every member of ``table_id_e``, ``drop_reason_e``,
``trap_reason_e``, ``irq_bit_e`` and ``em_evt_e`` by its own name, and the observability
unit's snapshot index bit and histogram sizes (156 names) are compared with the header's
value of the same name through DPI-C; a missing name or a different value fails the run.
The same run drives the C driver of ``sw/`` (bring-up, port enables, a MAC entry, every
port, queue and drop counter, the snapshot, the histogram bins and edges) through DPI-C on
the whole switch; it passes on Lab-min. ``make sw`` compiles the driver and the header
with warnings as errors (C99 and C++). Register fields other than those listed in the test
are not compared.

The register map of this chapter was exercised on the RTL with a development bench of the
control unit (not part of the project's test suite) in both configurations: reset values of
ID, VERSION, CONFIG0..2, STATUS, SCRATCH, TA_TIMEOUT, PORT_CTRL, PORT_MAX_LEN, IRQ_MASK;
write strobes; unmapped reads and writes; PORT_MAX_LEN saturation; router MAC commit;
timestamp capture; table access with an answer, with an error answer, with a stale tag, with
a timeout; interrupt set, mask, W1C, per-unit views, summary and the level output; the core
domain reset. The project's own register test is written from this chapter by another
engineer.
