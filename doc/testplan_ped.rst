Test plan: packet editor
========================

This chapter is the test plan of the editor part of the packet editor and dispatcher bench
(``dv/tb/ped``, top ``ita_tb_ped``, ``make test TB=ped``, both configurations). The
dispatcher part of the same bench (runs ``smoke``, ``random``, ``ratio``, ``linerate``,
``txdis``, ``trap``, ``reset``, ``reset_min``) is described in the test plan of the buffer
manager, queue manager and dispatcher; this chapter lists what the editor added to it and
the two editor runs, ``edit`` and ``corpus``.

The expected edited frames come from two sources written from the chapter "Packet editor and
dispatcher" (sections "Editor" and "Next-hop rewrite half"), never from the RTL:

* the scapy corpus ``tests/cases/ped_corpus.txt``, written by ``dv/corpus/gen_corpus.py``
  (``make corpus``; ``make corpus-check`` fails unless the committed file equals the
  generator's output). The generator builds each input frame with scapy from a header list,
  applies the chapter's edit rules to that list in Python, and has scapy build the expected
  output frame from the edited list; scapy computes the IPv4 header checksum of the edited
  header in full, and the generator stops unless that value equals the incremental update of
  RFC 1624 ("Computation of the Internet Checksum via Incremental Update", equation 3) on the
  input's checksum. The record format is in the generator's header.
* the bench's own editor model (``ita_ped_edit_model.svh``, SystemVerilog), used for the
  random frames. The ``corpus`` run compares it with every corpus frame and every swept frame
  and fails on any difference, so the model is checked against scapy's frames on the corpus.

What every run of the bench now does
------------------------------------

* The unit's ``i_router_mac`` is driven with a random constant (the corpus run: the corpus's
  router MAC), ``o_init_done`` is connected. After every core reset ``o_init_done`` must be
  low during the reset, rise ``NHOPS`` cycles after the release (up to 3 cycles more are
  accepted for registers around the sweep), and stay high (``MEASURE
  ped_init_done_after_reset_max``). No dequeue response and no table access is sent before
  it, and after it the table-access model loads the next-hop entries the frames use
  (Edge-switch 64 of 4,096, Lab-min all 16) with random contents before the first dequeue
  response.
* Every frame has a header shape (0 to 2 tags with TPID 0x8100 or 0x88A8, 0 to 2 MPLS labels
  with the S bit on the bottom one, IPv4, IPv6 or another EtherType) written into its bytes,
  and its descriptor carries the matching presence bits and offsets; the rest of the
  descriptor is random, including the rewrite instruction, except the next hop, drawn among
  the loaded entries. The expected frame is the model's edit, taken when the frame is
  dequeued from the bench's copy of its next hop; the CPU port's frames are expected unedited
  behind the trap header.
* ``o_evt_tx`` carries the edited length and comes ``BM_RD_LAT`` + 4 cycles after the frame's
  last slot (read to data 3, editor 3, dispatcher register 1; chapter, Pipeline and latency).
  For a frame without bubbles the last slot is its final read and the cycle is checked
  exactly; a bubble sends no read and needs an egress FIFO credit, so for a frame with *B*
  bubbles only the earliest cycle (final read + 7 + *B*) and the order per port are checked.
* Table access: ``TBL_PED_NHOP`` writes are answered 1 cycle after the request with ``err``
  0; reads 3 to 20 cycles after with ``err`` 0 and the entry's half as the bench holds it
  (bits not listed read as 0); an index at or above 2 x ``NHOPS`` with ``err`` 1 (the chapter
  gives no figure for its timing; 1 to 20 cycles are accepted); other tables get no response.
  A write goes only to an entry that no frame in flight uses (``MEASURE
  ped_ta_read_latency_min`` / ``_max``).
* The smoke run's "final read to the next frame's first read" is checked against 1 to 5
  cycles plus one cycle per bubble of the first frame (chapter: the wait for the plan, then
  the bubbles, then load and request).
* The delay *d* and the bubble count *B* (chapter, Realigning shifter) use the bench's
  reading of "edited frame": routed, or a tag operation that applies (a push; a pop or
  rewrite of a tag the frame has). A bridged frame whose only operations are a pop or rewrite
  of a missing tag leaves unchanged and is taken as not edited.

Editor runs
-----------

.. list-table::
   :header-rows: 1

   * - run
     - drives
     - checks and goals
   * - ``edit`` (``+frames=600``)
     - Random shapes and rewrite instructions on every port with the MACs always ready and
       the scheduler model answering every cycle (cells of all ports interleave, frames back
       to back), then a phase with back-pressure, pause and a busy event merge; multicast
       copies (20 %), each copy with its own instruction; frames to the CPU port (8 %);
       next-hop writes and reads at 10 % of idle cycles under traffic; directed frames of the
       length-change extremes: -12 (two tags, two labels, both tag pops, a next hop that pops)
       and +16 (untagged, both pushes, a next hop that pushes two labels), at lengths 60 and
       the largest frame among them.
     - Every frame byte for byte against the model. Goals: more than a quarter edited, length
       changes -12 and +16 received, trap stream and multicast copies, next-hop writes while
       frames wait and reads.
   * - ``corpus``
     - Every corpus record (220: every tag, label and IP shape, bridged with every pair of
       tag operations over the shapes, routed with each MPLS operation, random next-hop
       fields, the four length-change extreme records) on MAC port index mod ports, back to
       back, the next-hop entries loaded in batches. Then the length sweep: every frame length
       from 60 to the configuration's largest frame, each with the header part of record
       (length - 60) mod records and a generated payload. ``+len_step=N`` keeps every
       length up to 60 + 4 core words and every *N*-th above it, and the largest: the
       registered Lab-min run sweeps every length (1,989 frames); the Edge-switch run uses
       ``+len_step=7`` to stay short (every length to 316 bytes, then every 7th, and 9,216;
       a full sweep with ``+len_step=1`` takes about four minutes of simulation).
     - Every frame byte for byte against the corpus's expected frame (for a swept frame: the
       record's expected header part, then the payload moved by the length change) and
       against the bench's model. Goals: every frame received, -12 and +16 seen.

Cover points (counted, printed in the summary lines; the goals above fail a run that misses
them): edited frames received, length changes seen (the set of values), transmit events
checked at their exact cycle, next-hop writes under traffic, reads, out-of-range indexes,
other tables.

What is not covered
-------------------

* The start alignment of a frame in the core word does not vary: BM stores every frame from
  byte 0 of its first cell (chapter, Editor, Conventions). Header offsets and lengths vary
  as the corpus and the random shapes give them.
* The latest cycle of ``o_evt_tx`` of a frame with bubbles is not checked (it depends on the
  egress FIFO credits, which the bench does not model); a missing event fails the drain.
* The edit of a frame between the two writes of one entry's halves is not checked: the bench
  writes only entries that no frame in flight uses.
* IPv4 frames with TTL 0 occur only in random frames (the corpus draws TTL 1 to 255).
* A frame with a wrong cell count is expected unedited, as stored, with the abort (the
  chapter's "Which frames are edited" excludes a frame known bad).
* The RFC 1624 check of the IPv4 header checksum is done on the corpus frames; random frames
  carry random checksum fields and are compared with the model's incremental update.
* Mirror copies are not generated by this bench (the dispatcher sees them as unicast frames
  with their own descriptor).

Runs that fail against the chapter
----------------------------------

These runs stay in and fail; each disagreement is between the RTL and the chapter as this
bench reads it:

* A frame with a wrong cell count (the dispatcher's "frame known bad") leaves unedited; the
  first version of this bench expected it edited, since the chapter did not say. The
  chapter now states that a frame known bad is not edited, and the bench expects that:
  ``random``, ``ratio``, ``txdis``, ``trap``, ``reset`` and ``reset_min`` pass in both
  configurations.
* ``smoke``: after the final read of a frame with bubbles the next frame's first read comes
  1 cycle later; the chapter has the context issue its bubbles first, then load (1 to 5
  cycles plus one per bubble).
* ``linerate`` on Edge-switch: 64-byte frames on every port keep each MAC busy in about 43 %
  of the window against the line rate the rate rule promises; the same with ``+no_edit``
  (descriptors that ask for no edit), so the edits are not the cause.
