Interfaces between units
========================

All types named here are in ``rtl/pkg/ita_pkg.sv``; widths come from ``ita_cfg_pkg``. A
cycle is a ``core_clk`` cycle unless stated.

Core bus (ING to PRS to BM)
---------------------------

A core word of ``CFG.CORE_W`` bits travels beside a control record ``core_ctl_t`` under
valid/ready. Byte *i* of the word is bits ``8*i+7 : 8*i``; lane *l* is bytes ``8*l`` to
``8*l+7``. The packet-convey rules follow section III.A of "Design Methodology of Configurable
High Performance Packet Parser for FPGA": a frame starts on any 8-byte lane, and one word may
carry the tail of one frame and the head of the next.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``sop``, ``sop_lane``
     - a frame starts in this word, at this lane
   * - ``eop``, ``eop_byte``
     - a frame ends in this word, with this byte as its last
   * - ``err``, ``err_trunc``
     - the frame ending here is in error: truncated at the port maximum (``err_trunc``) or a
       MAC error (tuser on its last beat)
   * - ``meta`` (``sop_meta_t``)
     - metadata of the frame starting here: source port, length, inject mode, port, queue,
       trace flag and id, ingress timestamp

Since no frame is shorter than 60 bytes, a word holds at most one start and one end. A start
and an end in one word belong to the same frame when ``eop_byte >= 8*sop_lane``, otherwise the
end closes the previous frame (a shared word). Bytes of a word outside every frame are don't
care.

Parse result (PRS to RSV and EM)
--------------------------------

``parse_result_t``, one per frame, in frame order, at most one per cycle, with
``o_res_vld``. It carries the frame's ``sop_meta_t``, the presence vector (``hdr_bit_e``
positions: ETH 0, VLAN0 1, VLAN1 2, MPLS0 3, MPLS1 4, IPV4 5, IPV6 6, EXT0 7, EXT1 8, TCP 9,
UDP 10, PAYLOAD 11), header offsets from frame byte 0 (``hdr_offsets_t``), the parse-stop flag (a third
IPv6 extension header, an MPLS stack deeper than two labels, or headers past the 256-byte
parse window: parsing stops there without a malformed mark), MAC addresses, EtherType, VLAN
TCIs, MPLS label stack entries, IP addresses (IPv4 in bits 31:0), protocol or final next
header, TTL or hop limit, DSCP and ECN, L4 ports, TCP flags, the malformed flag and its first
cause (``malformed_e``), and the fragmented flag.

The parser issues a result only while it holds a descriptor credit: it starts with
``DESC_CREDITS`` credits and BM returns one (``i_res_credit``) each time it takes a descriptor
from its descriptor FIFO. So the fixed-latency lookup path never overflows BM.

Lookups
-------

``em_key_t`` (VID, MAC) goes to the exact-match engine twice per packet (destination and
source); ``em_result_t`` returns hit, destination (``em_dest_t``: port, group, discard or
trap), static flag, the entry's mirror and copy-to-CPU flags and location; with each lookup
pair the resolver gives the ingress port and the learn enable, for learning. ``em_entry_t``
is the stored entry, as table access reads and writes it. ``lpm_key_t`` (family, 64-bit key)
goes to the prefix-match engine once per packet and ``lpm_result_t`` (hit, next hop) returns a
fixed latency later (prefix-match engine chapter).

Packet descriptor (RSV to BM)
-----------------------------

``pkt_desc_t``, one per parse result, in order, a fixed latency after it: action
(``action_e``: forward, group, drop), destination port and queue, group with its
replication-list base, length and the exclude-ingress flag, copy-to-CPU and mirror flags with
the mirror port and queue, drop and trap reasons, rewrite instruction (``rewrite_t``), ingress VLAN, traffic
class, the presence vector and header offsets for the editor, source port, length, trace flag
and id, ingress timestamp, and whether the outer ingress tag is a priority tag (VID 0), which
the replicator needs for the tag operation of each copy.

Queueing
--------

``qm_pkt_t`` is what the queue manager stores per packet and returns at dequeue: head cell,
cell count, length, multicast flag, rewrite instruction, header offsets, source port, reasons,
trace fields, ingress and enqueue timestamps. ``enq_req_t`` (BM to QM), ``deq_req_t`` (SCH to
QM) and ``deq_rsp_t`` (QM to PED and SCH, which charges the frame length to its shapers and
deficits) carry it with the port and queue. At most one enqueue and one dequeue per cycle.
A frame with copies (a group, a mirror or a copy to the CPU port) goes from BM to the
multicast replicator (``mc_frame_t``); the replicator's copy requests (``mc_copy_req_t``) go
back through BM's enqueue stage, which applies admission to unicast frames and copies alike,
one decision per cycle, and answers each copy (``mc_copy_res_t``) (multicast replicator
chapter). QM exports per-queue occupancy in packets (to SCH) and in cells (to BM admission
and OBS watermarks); BM exports the buffer's used cells (to OBS).

Cell read (PED to BM)
---------------------

``cell_rd_req_t``: requesting port context, cell, word within the cell (Lab-min has four
words per cell), free-after-read and last flags, and on the final read of a copy of a
multicast frame the dereference flag with the frame's head cell (BM decrements the frame's
reference count, held with its head). ``cell_rd_rsp_t`` returns the port, the next
cell of the frame and the last flag beside the data word, a fixed latency after the request.
BM's ``o_rd_hold`` (a one-cycle pulse, at least ``BM_HOLD_GAP`` cycles apart) asks PED to
issue no cell read in the next cycle, so that a table access or a held cell write that has
waited its claim time gets the bank (buffer manager chapter, "Read hold").

Table-access bus (CTL to every unit)
------------------------------------

One access is outstanding at a time. ``ta_req_t`` is a one-cycle pulse broadcast to every
unit: tag, write or read, read-and-clear, table id (``table_id_e``), index and 128-bit write
data. The unit that owns the table id captures it, serves it in an idle slot of the RAM (or,
after a bounded wait, claims one) and answers with exactly one ``ta_rsp_t`` pulse: the same
tag, an error flag (index out of range, table not writable) and 128-bit read data. The top
ORs the responses of all units; a unit that does not own the id drives zeros. The control
unit ignores a response whose tag is not the one it waits for, which is how an access that
timed out is retired. The 128-bit layout of each table is given in the owning unit's chapter.

Event bus (every unit to OBS)
-----------------------------

``evt_bus_t`` has one ``cnt_evt_t`` (valid, counter index, bytes) per counter class, each at
most one event per cycle: ``rx`` (ING), ``tx`` (PED), ``enq`` and ``deq`` (QM), ``qdrop`` (BM),
``drop_core`` (BM, which also carries PED's transmit-disabled drops), ``mc_copy``,
``mc_qdrop`` and ``mc_drop`` (MCR), ``em`` (EM, index ``em_evt_e``); ``drop_ing`` (ING) is a
``cnt_bulk_evt_t`` (valid, drop reason, packets, bytes) that carries the ingress drops of one
source and reason gathered in a counting slot, so that any ingress drop rate is counted
(observability unit chapter).

Interrupt events
----------------

One-cycle pulses from the units, gathered into a 32-bit vector of the control unit at the
positions of ``irq_bit_e``.
