Test plan: packet editor
========================

This chapter is the test plan of the editor part of the packet editor and dispatcher bench
(``dv/tb/ped``, top ``ita_tb_ped``, ``make test TB=ped``, both configurations). The
dispatcher part of the same bench (runs ``smoke``, ``random``, ``ratio``, ``linerate``,
``txdis``, ``trap``, ``reset``, ``reset_min``) is described in the test plan of the buffer
manager, queue manager and dispatcher; this chapter lists what the editor, the transmit
records and the trace taps added to it, and the two editor runs, ``edit`` and ``corpus``.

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
* ``o_evt_tx`` comes from the transmit side (chapter, "Transmit records"): once the MAC
  model has taken a frame's last beat, the frame's event (port, edited stream bytes, the trap
  header included on the CPU port) is due in order per port, no earlier than 1.5 port cycles
  + 3 core cycles and no later than 1.5 port cycles (rounded up) + 5 + (``all_ports`` - 1) + 1
  core cycles after the model's step that took the beat (the latency table's row "last beat
  of a frame taken by the MAC to ``o_evt_tx``": 1 port cycle + 4 to 5 core cycles + the
  merge's round robin + register, with one core cycle of sampling phase on each side; the
  handshake itself comes half a port cycle after the model's step). A frame received while an
  earlier known-bad frame of its port waits for the drop event queue, or within 400 core
  cycles of a reset of its port, is checked for order and the lower bound only (its records
  wait behind the aborts and owed frames, which wait for the queue's room). The summary
  prints the measured range of the frames checked against both bounds.
* Aborted frames (chapter, "Transmit records", "Events"): a frame with a wrong cell count is
  received with ``tuser`` and is never in ``o_evt_tx``; it is due as ``DROP_TX_ABORT_BAD``
  with its stream bytes, matched per frame (a frame received before the event with the same
  bytes, from its lower bound on). Each ``DROP_TX_ABORT_RESET`` event must have 0 bytes and
  come while a port is in reset or within 400 core cycles of a release; at the end of the
  run their number must equal the frames the bench found lost to port resets (drop events
  carry no port, so only the traced frames' records below match them frame by frame).
  ``DROP_TX_DISABLED`` keeps its exact first cycle (its final read, or the cycle after the
  previous drop event of any reason was taken) and the hold while busy.
* ``i_ts`` is driven with a random base plus the core cycle; ``o_trc_edit`` and ``o_trc_tx``
  are checked record by record for every frame whose descriptor has ``trace`` set (about
  half of the random descriptors):

  - ``o_trc_edit`` (``last`` 0), in final-read order per port, for every frame that is not
    discarded (CPU-port and known-bad frames included): port, trace id, ``routed``, the VLAN
    and MPLS operations *applied* and ``ttl_out`` and ``vid_out`` from the bench's editor
    model (a frame that leaves as stored: no operation, ``ttl_out`` 0, ``vid_out`` the VID
    of its outer tag where it has one), ``trap_hdr`` on the CPU port, ``delta`` and
    ``len_out`` (the edited length without the trap header); the bits above the record 0.
    Its cycle: exactly ``BM_RD_LAT`` + 2 after the final read of a frame without bubbles
    (the latency table's editor stages 1 to 3 work in the data cycle and the two after it;
    the record is registered one cycle after stage B has the word, beside stage C: the
    chapter names the stages by number in one row and by letter in the other, and this
    mapping is the bench's reading), from ``BM_RD_LAT`` + 2 + *B* on with *B* bubbles, and
    always before the MAC takes the frame.
  - ``o_trc_tx`` (``last`` 1): for a frame sent whole, in the cycle of its ``o_evt_tx``,
    ``aborted`` 0, ``len`` = the event's bytes; for a known-bad frame ``aborted`` 1,
    ``cause`` 0, its stream bytes; for a frame lost to a port reset ``aborted`` 1, ``cause``
    1, ``len`` 0 (matched to a frame of that port read before the reset's release, which
    must then not arrive); ``ts`` = ``i_ts`` of the cycle before the record (the merge's
    cycle; the record is registered) for all of these; for a discarded frame exactly one
    cycle after its final read is on ``o_rd_req`` (two after its grant), ``aborted`` 1,
    ``cause`` 2, ``len`` = its length.
  - Transmit trace table (chapter, Trace records): every traced frame that is not discarded
    must have its transmit record; a missing one is an error of the run (the summary prints
    the records required and present and the missing ones).

* Table access: ``TBL_PED_NHOP`` writes are answered 1 cycle after the request with ``err``
  0; reads 3 to 20 cycles after with ``err`` 0 and the entry's half as the bench holds it
  (bits not listed read as 0); an index at or above 2 x ``NHOPS`` with ``err`` 1 (the chapter
  gives no figure for its timing; 1 to 20 cycles are accepted); other tables get no response.
  A write goes only to an entry that no frame in flight uses (``MEASURE
  ped_ta_read_latency_min`` / ``_max``).
* The smoke run's "final read to the next frame's first read" is checked against 1 to 5
  cycles plus one cycle per bubble of the first frame (chapter: the wait for the plan, then
  the bubbles, then load and request); after a discarded frame against exactly 1 (chapter,
  "Read contexts": a discarded frame has no plan and no bubbles; the latency table's row).
* The ``linerate`` run opens its window (4,000 tx_clk cycles on port 0) 600 core cycles
  after ``o_init_done`` has risen and the bench's next-hop preload is written (no dequeue is
  made before both), so the window measures traffic, not the start-up.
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
checked against both bounds and their range, aborts of both kinds, trace records of each
kind, required and missing transmit records, next-hop writes under traffic, reads,
out-of-range indexes, other tables.

What is not covered
-------------------

* The start alignment of a frame in the core word does not vary: BM stores every frame from
  byte 0 of its first cell (chapter, Editor, Conventions). Header offsets and lengths vary
  as the corpus and the random shapes give them.
* The latest cycle of ``o_evt_tx`` of a frame behind a known-bad frame of its port or shortly
  after a reset of its port, and of every abort's drop event, is not checked (they wait for
  the drop event queue, which drains only while the merge is not busy); a missing event
  fails the drain and the end of the run.
* The cycle of a port-reset abort, and of an abort's ``o_trc_tx`` record, is not checked
  against a bound; ``DROP_TX_ABORT_RESET`` events are counted against the frames lost, not
  matched per frame (the event has no port); traced lost frames are matched per frame by
  their ``o_trc_tx`` record.
* ``ts`` of a discarded frame's ``o_trc_tx`` record is not checked (the chapter gives the
  timestamp rule for merged transmit events only); ``cause`` of a record that is not aborted
  is not checked (the chapter defines it for aborted records).
* The missing ``o_trc_tx`` records that the two-slot limitation allows are counted, not
  failed (see above).
* The known limitations of the transmit records (a frame taken by the MAC just before a
  reset of its port counted as aborted; a record waiting through a whole core reset in the
  output slice) are not provoked on purpose; where a run hits one, the scoreboard fails it
  (an ``o_evt_tx`` that does not come, an extra ``DROP_TX_ABORT_RESET``).
* The edit of a frame between the two writes of one entry's halves is not checked: the bench
  writes only entries that no frame in flight uses.
* IPv4 frames with TTL 0 occur only in random frames (the corpus draws TTL 1 to 255).
* A frame with a wrong cell count is expected unedited, as stored, with the abort (the
  chapter's "Which frames are edited" excludes a frame known bad).
* The RFC 1624 check of the IPv4 header checksum is done on the corpus frames; random frames
  carry random checksum fields and are compared with the model's incremental update.
* Mirror copies are not generated by this bench (the dispatcher sees them as unicast frames
  with their own descriptor).

How the new checks were shown to fail
-------------------------------------

Each check of the transmit records, aborts and trace taps was run once with a deliberate
test bug: a wrong expectation planted in a copy of this bench (not in the repository, not a
make target), Lab-min, runs ``smoke`` (``+seed=1 +frames=150``) and ``reset`` (``+seed=7``
and the ``reset_min`` arguments), with the CPU-port ``vid_out`` comparison left out of that
copy so that the unchanged copy passes ``smoke`` and ``reset_min``. These are deliberate
test bugs, not defects of the design:

.. list-table::
   :header-rows: 1

   * - planted wrong expectation (copy only)
     - result
   * - ``o_evt_tx`` bytes + 4; its lower bound 30 cycles later; its upper bound 6 cycles
       earlier
     - each fails (bytes or cycle error; "no o_evt_tx from 5 to 7 cycles")
   * - ``DROP_TX_ABORT_BAD`` bytes + 1
     - fails ("without a known-bad frame received before it")
   * - ``DROP_TX_ABORT_RESET``: one frame more expected lost; no release window
     - each fails (count at the end; "outside a port reset and its release window")
   * - ``o_trc_edit``: ``len_out`` + 1; ``ttl_out`` bit 0 flipped; ``vid_out`` bit 0
       flipped; ``mpls_op`` of every frame with an MPLS operation rejected; its cycle one
       later
     - each fails on that field or the cycle
   * - ``o_trc_tx``: ``len`` + 1; ``ts`` of the record's own cycle; a discarded frame's
       record one cycle later; every transmit record required (the two-slot limitation
       ignored)
     - each fails (the last with "no o_trc_tx record", which shows that the limitation
       occurs in the run)
   * - a discarded frame given the bubbles of its edit (the bench before this change)
     - ``smoke`` fails on the next frame's first read

Runs that fail against the chapter
----------------------------------

These runs stay in and fail; each disagreement is between the RTL and the chapter as this
bench reads it (``make test TB=ped``, both configurations):

* ``o_trc_edit`` of a CPU-port frame that has an outer tag carries ``vid_out`` 0; the
  chapter's "Trace records" gives the outer tag's VID on egress, and a CPU-port frame leaves
  as stored, tag included. Every other field of every editor record matches. This fails
  every run that has such a traced frame: all of them but ``corpus`` (no CPU-port frames) on
  both configurations.
* ``reset`` on Lab-min: a CPU-port frame whose last beat the trap stream took just as the
  control clock's reset started has no ``o_evt_tx`` and is counted as a
  ``DROP_TX_ABORT_RESET`` (26 events against 25 frames lost): the chapter's known limitation
  (a frame taken less than the record crossing's delay before a reset of its port clock is
  counted as aborted). The check stays in.

Earlier disagreements that the chapter or the bench has since resolved:

* A frame with a wrong cell count (the dispatcher's "frame known bad") leaves unedited; the
  chapter states it, and the bench expects it.
* ``smoke``: the next frame's first read 1 cycle after a frame's final read was seen only
  after discarded frames; the chapter gives a discarded frame no plan and no bubbles, and
  the bench now expects exactly 1 cycle there (it counted the bubbles of the edit the frame
  would have had).
* ``linerate`` on Edge-switch: the window opened before the unit could take a frame (no
  dequeue before ``o_init_done``, 4,096 cycles, and the preload); opened after them, every
  MAC port carries a beat in every tx_clk cycle of the window (``make test TB=ped CFG=edge``,
  run ``linerate``: 4,000 beats in 4,000 cycles or 3,999 in 3,999 on each of the eight
  ports; the run fails on the first item above only).
