PRS: header parser
==================

Function
--------

The header parser takes the core bus from the ingress aggregator, passes every word on to the
buffer manager unchanged and in order, and issues one parse result (``ita_pkg::parse_result_t``)
per frame to the action resolver and the exact-match engine, in frame order, at most one per
cycle. It follows the modular parser of "Design Methodology of Configurable High Performance
Packet Parser for FPGA" (sections III and IV): a chain of per-protocol stages that share one
stage interface, each with an internal bypass, an optional register at every stage boundary
selected by a parameter mask, field extractors that multiplex only the byte positions a field
can occupy, and a one-cycle hold of the second frame when one word carries the same header type
for two frames.

Supported stack (the reference document's full stack): Ethernet, up to two VLAN tags, up to two
MPLS label stack entries, IPv4 or IPv6, up to two IPv6 extension headers, TCP or UDP. The parse
window is the first 256 bytes of a frame.

Files: ``rtl/prs/`` (list in ``rtl/prs/prs.f``), top module ``ita_prs``. No RAM.

Interfaces
----------

All signals are in ``core_clk``. ``CFG`` is the ``ita_cfg_pkg::cfg_t`` parameter.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type / width
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core clock, synchronous active-low reset
   * - ``i_vld``, ``o_rdy``
     - in / out
     - 1
     - word handshake from ING; a word is taken when both are high
   * - ``i_data``
     - in
     - ``CFG.CORE_W``
     - core word, byte *p* at bits ``8p+7:8p``
   * - ``i_ctl``
     - in
     - ``core_ctl_t``
     - start lane, end byte, error marks, start-of-frame metadata (``meta.len`` is used)
   * - ``o_vld``, ``i_rdy``
     - out / in
     - 1
     - word handshake to BM
   * - ``o_data``, ``o_ctl``
     - out
     - ``CFG.CORE_W``, ``core_ctl_t``
     - the input words, unchanged, one cycle after they are taken (registered slice)
   * - ``o_res_vld``, ``o_res``
     - out
     - 1, ``parse_result_t``
     - parse result, one per frame, in frame order, at most one per cycle; no ready
   * - ``i_res_credit``
     - in
     - 1
     - pulse: BM freed one descriptor slot (one credit back)
   * - ``i_res_hold``
     - in
     - 1
     - the lookup path asks for one cycle without a new parse result so that a table access
       waiting too long gets its RAM slot (the top level feeds the OR of the exact-match
       engine's and the resolver's stall requests)
   * - ``o_irq_malformed``
     - out
     - 1
     - pulse with each result whose ``malformed`` bit is set

Handshake rules:

* ``o_rdy`` is low while the registered slice to BM is full, while a frame would start without
  a result credit, during the first pass of a same-type collision, and while a result waits on
  ``i_res_hold`` (below). It depends combinationally on ``i_ctl`` (start mark, start lane,
  end byte), on ``i_res_hold`` and on registered state; not on ``i_rdy``.
* Credits: the parser starts with ``ita_pkg::DESC_CREDITS`` (32) credits (``ita_credit_cnt``),
  takes one when it takes the first word of a frame and gets one back with each
  ``i_res_credit`` pulse. A frame enters the parser only with a reserved result slot.
* Result hold: in a cycle with ``i_res_hold`` high, ``o_res_vld`` is low. A result that is
  ready in the result register stays there, and the whole parse pipeline waits with it for
  that cycle: every boundary register, every capture register and the input step hold, and
  ``o_rdy`` is low, exactly as if the input had no credit. With the result register empty
  the pipeline goes on and the result register may load; nothing leaves before the hold ends.
  Nothing is lost or issued twice; the order is kept. ``o_res_vld`` depends combinationally
  on ``i_res_hold`` (by definition of the port); the hold reaches every register enable of the
  parser through one AND with the result-valid register.

Stage chain and the stage interface
-----------------------------------

Stages in header order, index *i* = bit *i* of the register mask:

.. list-table::
   :header-rows: 1

   * - i
     - Module
     - Header
     - Bytes read (offset in the header)
     - Next header
   * - 0
     - ``ita_prs_eth``
     - Ethernet
     - 0..13
     - tag (0x8100, 0x88A8), MPLS (0x8847, 0x8848), IPv4 (0x0800), IPv6 (0x86DD), else none
   * - 1
     - ``ita_prs_vlan`` (IDX 0)
     - outer tag
     - 0..3
     - inner tag (0x8100), MPLS, IPv4, IPv6, else none (an inner 0x88A8 is unknown)
   * - 2
     - ``ita_prs_vlan`` (IDX 1)
     - inner tag
     - 0..3
     - MPLS, IPv4, IPv6, else none; a third tag (0x8100 or 0x88A8): ``parse_stop``
   * - 3
     - ``ita_prs_mpls`` (IDX 0)
     - label entry
     - 0..4
     - not bottom of stack: second entry; bottom: IPv4 / IPv6 by the first nibble after it
   * - 4
     - ``ita_prs_mpls`` (IDX 1)
     - label entry
     - 0..4
     - bottom: IPv4 / IPv6 by nibble; not bottom (a third entry): ``parse_stop``
   * - 5
     - ``ita_prs_l3``
     - IPv4 or IPv6
     - 0..39 (IPv4: all ``4*IHL`` bytes pass the checksum)
     - TCP (6), UDP (17), extension header (IPv6 only), else none
   * - 6
     - ``ita_prs_ext`` (IDX 0)
     - IPv6 extension
     - 0..3
     - extension header, TCP, UDP, else none
   * - 7
     - ``ita_prs_ext`` (IDX 1)
     - IPv6 extension
     - 0..3
     - TCP, UDP, else none; a third extension header: ``parse_stop``
   * - 8
     - ``ita_prs_l4``
     - TCP or UDP
     - 0..3, 12, 13 (TCP); 0..3 (UDP)
     - none (payload)

Every stage has the same ports, the stage interface of the reference document (section III.B):
``i_clk``, ``i_rst_n`` (assertions only), ``i_rec`` and ``o_rec`` of type
``ita_prs_pkg::prs_rec_t``, ``i_adv`` (its segment commits this cycle) and ``o_coll``
(same-type collision). The record carries the interface's inputs (the data word, the word's
frame offset ``wofs``, the header offset ``nxt_h``) and outputs (the extracted fields in
``res``, the next header's offset ``nxt_h`` and type ``nxt_type``). A stage whose header is
not the next header of a frame passes that frame's part of the record unchanged: this is the
internal bypass. It is combinational, so every word takes the same number of cycles through
the chain whatever headers are present.

The record ``prs_rec_t`` (one struct type for every boundary):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``vld``
     - a word is in this pass
   * - ``data``
     - the core word (upper bytes zero on a narrow core)
   * - ``t_end``
     - last byte position of the tail frame in this word (core bytes - 1 when it continues)
   * - ``csum``
     - IPv4 header checksum in flight: lane mask, carry-save partial, running sum
   * - ``t``, ``h``
     - the two frames a word can carry, ``prs_slot_t`` each: ``t`` the tail of the frame that
       started in an earlier word, ``h`` the head of the frame that starts in this word

The slot ``prs_slot_t``: ``wofs`` is the word's frame offset (frame offset of byte 0 of the
word; negative, minus 8 times the start lane, in a frame's first word), ``nxt_h`` the offset
of the next header, ``nxt_type`` and ``nxt_proto`` its type, ``nxt_vld`` whether the headers
so far are resolved. ``nxt_r = nxt_h - wofs`` is the next header's position relative to the
word; the stage that produces ``nxt_h`` also produces ``nxt_r`` beside it, so no stage
subtracts the word offset on its decision path. ``pay`` is the first byte after the last header
parsed. ``res`` is the parse result gathered so far (metadata from the first word, then each
stage's fields); ``act`` says the frame is taken in this pass, ``last`` that its last byte is in
this word, ``seq`` numbers the frames for the order assertions.

Gathering header bytes across words
-----------------------------------

A 256-byte window spans up to 5 words on Edge-switch and 17 on Lab-min, and a header can start
in one word and end in the next. Each stage reads its header byte by byte, as the reference
document's getbyte does (section III.B): byte *f* of a header at frame offset *po* is on the bus
when ``po + f`` lies in ``[do, do + dw)``, with *do* the word's frame offset and *dw* the word
width, that is when ``0 <= nxt_r + f < core bytes``; it sits at word position ``nxt_r + f``.
Each extracted byte (``ita_prs_getbyte``) is captured in a register of its stage when it passes
(``ita_prs_hdr_bytes``); in a later word of the same frame the stage takes the bytes whose
position is negative from those registers and the bytes of this word from the bus. Every stage
re-derives its decision and its fields in each word from its captured bytes and the bus, and
writes its fields into the record in every word of the frame, so the record of the word in
which the last stage completes holds the whole result.

A stage hands on the next header (``nxt_vld`` set) only when every byte it reads has passed
(IPv4: the whole header including options, for the checksum). When a stage waits, the next
header has not started in this word either (every stage reads up to the first byte after its
header at most), so a header's first byte always passes in a word in which its own stage
serves the frame, and its capture is filled there.

The word in which the chain resolves is the first word in which the result is complete; the
result is issued from that pass (``ita_prs_res``).

Two frames in one word
----------------------

At most one start and one end per word (frames are at least 60 bytes). The input step
(``ita_prs_in``) forms the slots: ``t`` is the open frame (its word offset, the position of its
byte 0 and its metadata are kept in registers from its first word), ``h`` the frame that starts
at ``sop_lane``; a word with both has the end before the start. Both slots go through every
stage in the same pass; their decisions are independent.

Position sets (reduced multiplexers)
------------------------------------

The reference document reduces each getbyte multiplexer to the positions a field can occupy,
derived from the start alignment, the possible header offsets and the field offset (section
IV). ``ita_prs_pkg`` computes these at elaboration:

* ``hdr_offs(stage)``: the window offsets at which a stage's header can start, as a 256-bit
  set, from the sizes of the headers that can precede it: Ethernet 14, VLAN tag 4, MPLS entry 4,
  IPv4 20..60 in steps of 4, IPv6 40, extension headers ``8*(n+1)`` (fragment header 8) and
  AH ``(n+2)*4``. ``off_add(base, lo, hi, step)`` is the union of ``base`` shifted by every size
  in ``lo..hi``; ``off_ext`` the union for the extension header sizes.
* ``pos_set(cfg, offs, f)``: the word positions byte *f* of such a header can occupy:
  ``(8*s + h + f) mod core bytes`` for every start lane *s* and every ``h`` in ``offs`` with
  ``h + f < 256``.
* ``coll_possible(cfg, offs, hi)``: whether one word can carry bytes 0..\ *hi* of the header
  for two frames (see below).
* ``off_count`` and ``off_first``: a header with one possible offset (Ethernet 0, outer tag 14,
  inner tag 18) is located by the word offset alone (below).

Each ``ita_prs_getbyte`` has one multiplexer input per position in its set; no multiplexer in
the parser has an input for every byte of the word. Set sizes (positions per extracted byte,
out of 64 on Edge-switch and 16 on Lab-min):

.. list-table::
   :header-rows: 1

   * - Stage
     - Header offsets
     - Edge-switch positions
     - Lab-min positions
   * - Ethernet
     - 0
     - 8
     - 2
   * - outer / inner tag
     - 14 / 18
     - 8
     - 2
   * - MPLS first / second
     - 14, 18, 22 / 18, 22, 26
     - 16
     - 4
   * - IPv4 / IPv6
     - 14..30 step 4 (5 values)
     - 16
     - 4
   * - first extension
     - 54..70 step 4 (5 values)
     - 16
     - 4
   * - second extension
     - 62..254 step 4 (49 values)
     - 16
     - 4
   * - TCP / UDP
     - 34..254 step 4 (56 values)
     - 16
     - 4

(Every header after Ethernet starts at an offset of 2 mod 4 and every frame on an 8-byte
lane, so a byte of such a header sits at one of 16 positions of a 64-byte word.) The set sizes
and collision flags of this section were printed from the package functions by a small
elaboration program of the design work (not part of the project); they are also fixed by the
parameters the RTL elaborates.

Serving a stage: which frame the extractors read
------------------------------------------------

Each stage has one set of extractors. In a word with two frames it serves the tail frame when
the tail frame's next header is this stage's and has bytes that the stage reads in the tail's
part of the word (``need_t``: header position between ``-hi`` and ``t_end``), else the head
frame. The byte select is an OR of two compares (tail key, head key) with exclusive enables,
so the serve decision enters the multiplexer at its last gate.

* Variable-offset headers use the position ``nxt_r`` as key (``p - f`` for position *p*).
* Fixed-offset headers (Ethernet, both tags) use the word offset ``wofs`` as key
  (``H0 + f - p``), compare ``wofs`` with constants for their wait and need checks, and hand
  on the next header at the constant offset ``H0 + size`` with position ``H0 + size - wofs``
  (``slot_next_at``). The inner tag therefore does not wait for the outer tag's position add.
* Where no collision is possible (``coll_possible`` false: the inner tag on Edge-switch and
  every tag on Lab-min), the tag stage chooses the served frame by position alone, without the
  type decision of the previous stage; the assertion ``a_coll_impossible`` checks that a head
  frame never needs the stage in such a word.
* IPv4: the tail's last byte read is ``4*IHL - 1`` by the captured byte 0. The compare
  ``nxt_r + hi >= 0`` is done as ``nxt_r[5:0] >= 64 - hi`` (a 16-entry table of the IHL and a
  6-bit compare, asserted equal to the add), so no add precedes the multiplexer.
* Sizes read from a header (IHL, extension length, TCP data offset, IP lengths) are compared
  with room values computed from registered fields while the multiplexer settles
  (``room_frame``, ``room_win``, ``room_word``: frame length, window end, word end minus the
  header offset and the constant part), so no add follows the multiplexer on a decision path;
  only the next offset itself (``nxt_h + size``) is an add after the multiplexer.

Same-type collision
-------------------

When both frames of a word need the same stage (``o_coll``), the head frame is held one cycle,
as in section III.C of the reference document:

* The stages between two registers form a segment; the segments are fixed by the mask
  (``seg_of``, ``seg_same``, ``seg_after``).
* In the collision cycle the segment takes the tail frame only: its output register gets the
  word with the head frame's slot inactive, and the stages' captures and the checksum
  accumulator commit for the tail frame only.
* The segment's input register keeps the word and drops the tail frame (``ita_prs_breg``
  ``i_split``): in the next cycle the segment takes the head frame, with the stages above it
  having waited one cycle (their registers hold; a collision in segment 0 keeps ``o_rdy`` low
  and segment 0 reads the same input word again, the input step knowing the tail frame ended).
* Further down the word passes twice, once per frame; nothing is lost, duplicated or
  reordered. Words to BM are not affected: they leave through their own slice when taken.

``coll_possible`` excludes stages where a collision cannot happen: the tail frame's last word
starts at one of its offsets ``b0`` (a multiple of 8, at least 8) and holds at least
``60 - b0`` of its bytes, the head frame starts at a lane ``sh`` with ``8*sh`` at least that,
so the head frame's bytes ``0 .. core bytes - 1 - 8*sh`` are in the word. On Edge-switch
collisions are possible at Ethernet, the outer tag, both MPLS entries, IPv4/IPv6, the first
extension header and TCP/UDP, and not at the inner tag or the second extension header; on
Lab-min no collision is possible (a head frame has at most 8 bytes in a 16-byte word). Each
stage asserts that it never sees a collision that ``coll_possible`` excludes. With the shipped
mask every stage that can collide reads a register output (or the input word for Ethernet),
which keeps the hold signal early in the cycle.

Two results in one pass (the tail frame completes and the head frame completes in its first
word without using the same stage) are not a header collision: the second result waits one
cycle in a pending register of ``ita_prs_res``. A pending result exists only after a pass that
issued its head frame, and that frame is then the next pass's tail with its result already
out, so one pending entry suffices (asserted); the result multiplexers are steered by these
registered facts, not by the late completion decisions.

Back-pressure composition
-------------------------

* BM back-pressure (``i_rdy`` low) fills the registered slice to BM and lowers ``o_rdy``; the
  parse pipeline drains on, since its results have reserved credits.
* No credit: a word with a start mark is not taken (``o_rdy`` low); a collision first pass
  in segment 0 still runs (it serves the tail frame, which holds its credit), the second pass
  waits for the credit.
* ``i_res_hold`` with a result ready: every segment, the input step and the result step wait
  one cycle; ``o_rdy`` is low.
* A collision lowers ``o_rdy`` for one cycle and holds the registers above the colliding
  segment.

Each word is taken once, goes to BM once and through the parse pipeline once per frame it
carries; every frame gets one result. The parser testbench checks this with collisions under
output back-pressure, withheld credits and random result holds (runs ``collide``,
``backpressure``, ``random``).

Parse window and stop rules
---------------------------

The parser reads only the first 256 bytes of a frame. Each header is checked against the frame
end first, then against the window:

* A header whose fixed part (Ethernet 14, tag 4, label 4, IPv4 20 then ``4*IHL``, IPv6 40,
  extension header 8 then its full size, TCP 20 then ``4*data offset``, UDP 8) lies past the
  frame length ``meta.len`` is truncated: malformed (``MAL_TRUNCATED``), not reported, the
  chain ends.
* Else a header that crosses the window end (ends past byte 256) is not parsed and not
  reported (no presence bit, no offset, no fields; ``ip_proto`` stays the next-header value of
  the last header parsed); ``parse_stop`` is set, without a malformed mark.
* A header that ends exactly at byte 256 is reported and the parse stops after it
  (``parse_stop``): what would follow starts past the window, and the payload offset 256 does
  not fit the 8-bit offset field.
* A header can therefore never start at or past byte 256: every header reached starts where
  the previous one ended inside the window (the network header starts at 30 at most).
* Stack limits: a third extension header (the second one's next header is an extension
  header), a third MPLS entry (the second one has no bottom-of-stack bit) and a third tag
  (the inner tag's EtherType is 0x8100 or 0x88A8) set ``parse_stop`` without a malformed mark;
  the headers parsed so far are reported. The third tag is an extension of the stated rules
  for MPLS and extension headers.
* Payload: ``off.payload`` is the first byte after the last header parsed; ``HDR_PAYLOAD`` is
  set when the chain ended without ``parse_stop`` and without a malformed mark (it may equal
  the frame length).

Header rules and malformed causes
---------------------------------

* IPv4, in this order: version not 4 (``MAL_VERSION``, chain ends), IHL below 5 (``MAL_IHL``,
  chain ends), header past the frame (``MAL_TRUNCATED``, chain ends), total length below
  ``4*IHL`` or past the frame (``MAL_LENGTH``, parsing goes on), header checksum
  (``MAL_CHECKSUM``, parsing goes on). Fragmented: MF set or fragment offset not zero; a
  non-first fragment has no transport header. An extension-header protocol number after IPv4
  ends the chain (payload).
* IPv6, in this order: version not 6 (``MAL_VERSION``), header past the frame
  (``MAL_TRUNCATED``), ``40 + payload length`` past the frame (``MAL_LENGTH``, parsing goes
  on). DSCP and ECN from the traffic class.
* Extension headers: hop-by-hop (0), routing (43), fragment (44, 8 bytes, marks the frame
  fragmented; a non-first fragment has no transport header), destination options (60), AH
  (51, ``(length + 2) * 4`` bytes), others ``8 * (length + 1)`` bytes. ``ip_proto`` is the
  next-header value of the last IPv6 header or extension header parsed.
* MPLS: up to two entries. Below the bottom-of-stack entry, a first nibble of 4 means IPv4 and
  6 means IPv6; any other value, or a frame that ends right after the entry, ends the chain
  (payload, no malformed mark).
* VLAN: the outer tag has TPID 0x8100 or 0x88A8, the inner tag 0x8100. ``ethertype`` is the
  EtherType after the tags (for an MPLS frame 0x8847 or 0x8848).
* TCP: size ``4 * data offset`` (a data offset below 5 counts as 5, without a malformed mark:
  not one of the specified causes); UDP: 8.
* Precedence: ``mal_cause`` is the first cause in header order, and within a header in the
  order above. The checksum is an IPv4 cause: it takes precedence over a later header's
  truncation, not over an IPv4 length error. A frame whose last byte passes before its headers
  resolved (frame length field and end mark disagree; ING guarantees they agree) gets its
  result in its last word, marked ``MAL_TRUNCATED`` unless a cause was found before.
* The end-of-frame error marks of ``core_ctl_t`` are not read (BM acts on them).

IPv4 header checksum
--------------------

The sum of 20..60 header bytes is pipelined over the stages after the network header:

#. ``ita_prs_l3`` marks the word's 16-bit lanes inside the header (``csum.mask``, from the
   header position and IHL), with first/last-word flags. At most one frame per word has IPv4
   header lanes (a second one is a collision), so one mask suffices.
#. ``ita_prs_csum_csa``, beside the first extension stage: a carry-save tree of full adders
   reduces the masked lanes (32 on Edge-switch, 8 on Lab-min) to two 21-bit vectors
   (8 levels on Edge-switch, 4 on Lab-min), no carry propagation.
#. ``ita_prs_csum_acc``, beside the second extension stage: one 3:2 level with the running sum
   of the header's earlier words and one 21-bit carry-propagate add; the running sum is kept
   for a header that continues in the next word.
#. ``ita_prs_res``: fold (one 17-bit add of the high 5 bits into the low 16) and compare with
   ``0x0FFFF`` or ``0x1FFFE`` (all ones after the end-around carry).

The steps are attached to stages, not to cycles, so they stay aligned with the word for any
mask; with the shipped mask each step has a cycle of its own.

Pipeline, register mask and latency
-----------------------------------

``CFG.PRS_REG_MASK`` bit *i* puts a register (``ita_prs_breg``) after stage *i*; bit 8 is the
result register and must be set, bits above 8 clear (checked at elaboration by ``mask_ok``).
Shipped mask ``0x1FD`` in both configurations::

   input word (from ING registers)
     |  ita_prs_in + Ethernet ................................ cycle 0
   [b0]
     |  outer tag + inner tag (no register between: bit 1 clear) cycle 1
   [b2]
     |  MPLS first entry ..................................... cycle 2
   [b3]
     |  MPLS second entry .................................... cycle 3
   [b4]
     |  IPv4 / IPv6, checksum lane mask ...................... cycle 4
   [b5]
     |  first extension header  | checksum carry-save tree ... cycle 5
   [b6]
     |  second extension header | checksum running sum ...... cycle 6
   [b7]
     |  TCP / UDP, checksum fold, result selection ........... cycle 7
   [result register] ......................................... o_res_vld

How the latency follows from the mask: a word taken in cycle *c* reaches the result register
at the end of cycle ``c + pipe_regs(mask) - 1`` and the result is valid in cycle
``c + pipe_regs(mask)``, where ``pipe_regs`` counts the mask bits 0..7 plus the result register.
The result is complete in the word that holds the last byte read. Full stack (Ethernet, two
tags, two labels, IPv6, two 8-byte extension headers, TCP): the last byte read is the TCP flags
byte at frame offset 99, in word ``(8*lane + 99) div core bytes``; with words back to back and
the first word taken in cycle 0 the latency is that word index plus ``pipe_regs``
(``full_stack_latency`` in the package, worst start lane). Latency target (requirements):
at most 10 cycles on Edge-switch, first word at the parser input to its parse result, every
start lane.

.. list-table::
   :header-rows: 1

   * - Mask
     - Registers
     - Edge-switch, lanes 0..3 / 4..7
     - Lab-min, lanes 0 / 1
   * - 0x1FD (shipped)
     - 8
     - 9 / 10
     - 14 / 14
   * - 0x1FF (every boundary)
     - 9
     - 10 / 11
     - 15 / 15
   * - 0x1B5 (bits 1, 3, 6 clear)
     - 6
     - 7 / 8
     - 12 / 12

The 0x1FD row is measured: ``make test TB=prs CFG=edge`` and ``CFG=lab``, run ``latency``
(full-stack frames at every start lane on an idle parser, result cycle minus the cycle the
first word was taken), printed 9 cycles for lanes 0..3 and 10 for lanes 4..7 on Edge-switch
and 14 for both lanes on Lab-min. The other rows are computed with ``full_stack_latency`` and
were not simulated. Collisions, input stalls and result holds add cycles to the frames they
hold. Throughput: the ``rate`` run of the same target takes 1,200 back-to-back 64-byte frames
on Edge-switch in 1,200 cycles with 1,200 results in 1,200 cycles.

How the Edge-switch mask was chosen
-----------------------------------

The budget is one 32-bit add, or a RAM read and a small multiplexer, per cycle at 625 MHz
(ASAP7, slow corner: a 32-bit add takes about 1.1 ns of the 1.6 ns cycle), with the
reference document's advice to spread the registers evenly (section IV). The full-stack frame
reaches into word 2 for start lanes 4..7, so 10 cycles leave at most 8 registers for 9 stages
and the result: one boundary must be a wire. Requirements on that boundary:

* The stage after it must not be able to collide, or its collision flag (which holds every
  register above and drives ``o_rdy``) would come late in the cycle. Only the inner tag and the
  second extension header cannot collide on Edge-switch (``coll_possible``).
* The two stages together must stay within the budget. The inner tag is the lightest stage:
  fixed offset 18, 8-position multiplexers located by the word offset, served by position,
  a constant size; its multiplexers do not wait for the outer tag.

Bit 1 (between the outer and inner tag) is therefore clear; every other boundary has a
register. Lab-min uses the same mask (no latency target; its multiplexers have 2 or 4 inputs).

Logic depth per cycle with this mask (reasoned from the structure, not measured):

* Input + Ethernet: start/end compares, the tail's serve compare, 8-input multiplexers, a
  16-bit EtherType compare, a 12-bit subtract of the word offset from a constant (the tag
  position); beside it the collision flag to ``o_rdy`` and the register enables.
* Outer + inner tag: each an 8-input multiplexer selected from the registered word offset, a
  16-bit compare and a type select; the inner tag's select and bytes are ready after one
  compare level, its decision after the outer tag's type; positions are subtracts from the
  registered word offset, not chained adds.
* MPLS entries: 16-input multiplexer, nibble and bottom-of-stack decode, a 12-bit constant add
  beside it.
* IPv4 / IPv6: the tail's need (table and 6-bit compare), 16-input multiplexer, then compares
  of ``4*IHL`` and the IP lengths with precomputed room values and the priority select; the
  next offset ``nxt_h + 4*IHL`` and the checksum lane mask (an add and compares with
  constants into the register) after the multiplexer.
* Extension headers: need compare, 16-input multiplexer, compares of the size with precomputed
  room values, priority select; the next offset ``nxt_h + 8 + 8*length`` (the constant added
  first) after the multiplexer; beside them the carry-save tree (8 full-adder levels) or the
  21-bit running sum.
* TCP / UDP: 16-input multiplexer, compares of ``4 * data offset`` with precomputed room
  values, then the result step: malformed precedence, payload flag, a result multiplexer
  steered from registers; beside it the 17-bit checksum fold.
* Collision and hold control: registered positions compared with constants, an OR of at most
  9 flags and the result hold, the fan-out to the register enables.

A placement run of the parser alone (Edge-switch, shipped mask, ASAP7 slow corner, before
timing repair) was reported for an earlier version of this RTL: worst slack -23 ps, on the
tail slot of the second extension stage (serve select in front of the multiplexer, then the
size add and the length compare in series). That path was restructured as described above
(OR-select, room compares); the new RTL has not been synthesized or placed.

Storage
-------

No RAM: the parser holds only pipeline registers and per-stage capture registers (the record
at 8 boundaries, about 2,100 bits each before constant fields are removed; about 80 capture
bytes; the checksum running sum; the result and pending registers).

Assertions
----------

Every concurrent assertion is disabled in reset.

* ``ita_prs``: input word stable while not taken; output word stable while not taken; a result
  only for a frame taken; credits plus frames in flight never exceed ``DESC_CREDITS``; a
  collision in segment 0 only with two frames in the word.
* ``ita_prs_in``: every word belongs to a frame; a start inside an open frame comes after its
  end; start lane and end byte inside the word; the kept byte-0 position equals minus the
  kept word offset.
* ``ita_prs_breg``: load and split exclusive; a split only of a word with two frames.
* ``ita_prs_getbyte``: one-hot position select; tail and head never served at once.
* Stages: no collision where ``coll_possible`` excludes one (``a_coll_impossible``); the fixed
  header offsets of Ethernet and the tags agree with the record's positions; the IPv4 need
  table equals the add it replaces.
* ``ita_prs_res``: at most two results per pass (pending never overflows); no tail result
  behind a pending one; a head result only with the open tail result issued; results in frame
  order (frame numbers consecutive, so also exactly one result per frame); a tail and a head
  result in one pass are consecutive frames; no result while ``i_res_hold`` is high; the last
  stage does not advance while a held result waits; a held result stays unchanged.
* ``ita_credit_cnt``: no take without a credit, no return above the maximum.

Known limitations and open points
---------------------------------

* Timing of the parser: chapter "Implementation: synthesis, timing and layout" (the
  Lab-min layout and the Edge-switch timing after synthesis). ``o_rdy`` to ING is a
  combinational path whose full budget only a whole-design run shows (``make synth-sta``
  reports it as a named crossing).
* The record carries both slots' full result fields at every registered boundary (about
  2,100 bits per boundary); fields that a stage does not yet write are constant and should be
  removed by synthesis; the remaining area has not been measured.
* ``o_rdy`` to ING is combinational from the collision flags and from ``i_res_hold``; ING's
  use of it adds to those paths.
* A mask that clears the boundary before a stage that can collide works, but that stage's
  collision flag then arrives late in the cycle (timing, not function); only the shipped mask
  is simulated.
* A third VLAN tag sets ``parse_stop``; an inner tag with TPID 0x88A8 ends the chain as an
  unknown EtherType. TCP with a data offset below 5 is parsed as a 20-byte header without a
  malformed mark.
* Where a header is both past the frame end and past the window, the frame end wins
  (malformed, truncated); the requirements do not order the two.

Verification status
-------------------

Run on the RTL as it stands:

* Lint: ``verilator --lint-only -Wall`` and ``slang`` of both tops (``ita_esw_edge``,
  ``ita_esw_lab``) clean; ``verible-verilog-format --verify`` clean on every file of
  ``rtl/prs``.
* ``make test TB=prs CFG=edge`` and ``CFG=lab``: 14 of 14 runs pass (corpus, random, collide,
  backpressure, reset, latency, rate); the front-end test plan lists the runs added since
  (``coll_stage``), which CI runs; the parser testbench and its corpus are written from
  this specification by the front-end verification work, independently of the RTL.

Not run while the RTL was written: the Yosys structural check (``make elab``), coverage, formal, mutants,
synthesis and placement of the present RTL, and the top-level tests.
