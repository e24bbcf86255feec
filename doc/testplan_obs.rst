Test plan: observability unit
=============================

This chapter is the test plan of the observability unit's own testbench (``dv/tb/obs``, top
``ita_tb_obs``, make target ``make test TB=obs``) for the parts that the counter runs of the
chapter "Test plan: control unit, counter engine, common cells" (section "Counter engine")
do not reach: the atomic snapshot, the watermarks, the latency histograms and the control
table, the packet tracer and the capture buffer. The bench drives ``ita_obs`` alone in both
shipped configurations (Lab-min: 5 ports with the CPU port, 20 queues, 64 trace slots, 16
capture entries; Edge-switch: 9 ports, 72 queues, 512 trace slots, 256 capture entries).
Runs, plusargs and configurations are registered in the folder's ``tb.mk``.

The bench is class based (one class per file). Expected values come from the bench's own
models, written from the chapters "Observability unit" (sections Function, Tables, Snapshot,
Latency histograms and watermarks, Capture buffer, Pipeline and latency) and "Packet
tracer", never from the RTL; the RTL's port list and the package types were read to connect
the unit. Every run starts from random initial state (``+verilator+rand+reset+2``, built with
``--x-assign unique --x-initial unique``) with the RTL's assertions on. A run passes only
when the binary exits 0, prints ``TEST PASSED`` and prints no error line. The cycle watchdog
(``+max_cycles``, 5,000,000 cycles by default) fails a run that does not end; a table access
without an answer within 1,000 cycles (100 in the watermark run) is an error.

What the bench plays
--------------------

All inputs are driven after the falling edge of the clock and the outputs sampled there.

* **Events.** One event per class and cycle at most on the eleven classes of ``evt_bus_t``,
  with a density per class (0 to 100 per cent of the cycles), indices over the class's range
  or two hot entries, byte counts up to 16,383; ingress drops as bulk events of 1 to 127
  frames (a quarter of them 127) with up to 127 x 16,383 bytes; maintenance events with
  random bytes (their table reads bytes as zero). Fields of an event that is not valid are
  random.
* **Timestamp and dequeues.** ``i_ts`` counts one per cycle from a random start (near 2^32 in
  the histogram runs, so that it wraps). A dequeue response per cycle at most, of any global
  queue id or of two hot queues, with a latency on an edge, one below or above it, zero,
  2^32 - 1 or random; every other field of the response is random.
* **Occupancies.** ``i_q_cells`` for every global queue and ``i_buf_used``, each entry on its
  own trace: held, random walk, any value each cycle, one-cycle spikes over a low level,
  ramps, zero; never above the configuration's buffer cells (the unit asserts that bound for
  the buffer).
* **Trace taps.** The eleven taps of ``trc_bus_t``: records with random trace ids, last flags
  and 64-bit data, one at a time or on many taps in the same cycles.
* **Capture inputs.** Synthetic frames in frame order: a parse result (``i_res_vld``), the
  frame's cell words on the capture tap (byte 0 of the frame in bits 7:0 of its first word,
  random bytes past the counted length) and its join (descriptor, counted length, error,
  truncation and exhaustion marks), at most one of each per cycle, the join at least 3 cycles
  after the parse result and after the last word, and no more frames between first word and
  join than the spare slots (32) minus two. A quarter of the parse results are pipeline inject
  frames (ingress port the CPU port, the inject port the port they act as, as in the
  descriptor).
* **Table access.** One access outstanding at a time, a 16-bit tag incremented per request,
  never two request cycles in a row; exactly one answer with the tag is checked.

The models and the checks
-------------------------

``ita_obs_bank_model`` keeps, per bank (all twelve) and entry, the totals of packets and bytes
after every change with its cycle. An event counts in the cycle it is on ``i_evt``; a dequeue
counts in the histogram bank 3 cycles after its response, in bin "edges at or below the
latency" (latency ``i_ts`` minus ``ts_enq`` modulo 2^32) with the edges the test wrote. The
model maps every table index to its banks (the drop-reason table sums two), and keeps what
reads with clear took out per table entry.

* A live read: value plus what clears took out lies between the totals at the request and at
  the answer, packets and bytes of one cycle of that window; bytes zero in TBL_OBS_EM_CNT and
  TBL_OBS_HIST.
* A read with no event in flight: exact.
* A snapshot read (index bit SNAP): exactly the totals at the snapshot cycle less the clears
  before it; zero before the first snapshot after reset. The snapshot cycle is the cycle after
  the request pulse of a TBL_OBS_CTRL entry 0 write, or after an ``i_snap_req`` pulse, or two
  cycles after the join of the capture buffer's trigger frame.
* TBL_OBS_CTRL entry 0: COUNT (modulo 256) and TS (``i_ts`` of the snapshot cycle); the answer
  to the request write shows COPY_BUSY 1 and the previous COUNT and TS; COPY_BUSY 0 once the
  unit has been idle for (total queues x 8) + 50 cycles (the background copy takes one entry
  per idle cycle in each bank: a bound derived from the chapter, not stated by it).
* Watermarks: per entry the highest occupancy driven from the cycle before the last clear (or
  the reset) to the cycle before the request; cur the occupancy of the cycle before the
  request; a clear restarts the maximum at that occupancy; answer in cycle 2, bits 127:32
  zero.
* Tracer: the list of records offered since the last clear (stage, id, last, data, TS = ``i_ts``
  of the cycle the record is on its tap). One record at a time: every slot exactly in offer
  order. Several at once: each slot a record of its stage, each stage's records in their
  order, each at most once (the chapter leaves the merge order open).
* Capture: the model evaluates each joined frame against the trigger words written (match and
  mask per field, drop reason by the join's precedence), and gives each record's metadata and
  bytes, STATUS, and the cycles of IRQ_OBS_CAPTURE (two cycles after the join of the first
  matching frame after CLEAR and of the commit that sets STOPPED) and of the freeze snapshot.

Runs
----

============ ==================================================================================
Run          Checks
============ ==================================================================================
snapshot     12 rounds (``+rounds``): events on every class and dequeues in every cycle in most
             rounds (some with two hot entries per class, one with random densities); live
             reads with clear; a live read under load right before each request, whose
             deferred event (any entry of its bank's events in the cycles around its issue) is
             then read as a snapshot; the request by a TBL_OBS_CTRL write or an ``i_snap_req``
             pulse, alternately; in every third round a second request a few cycles later that
             replaces the first; 40 snapshot and live reads of all seven counter tables under
             the same load; COUNT and TS; a snapshot read with clear and a write with SNAP
             refused in cycle 1. Then, quiet: COPY_BUSY 0, every entry of every counter table
             read as snapshot, live (exact, clear at random) and as snapshot again (unchanged
             by the clears); 260 requests one every other cycle (COUNT modulo 256). Then a
             reset: an ``i_snap_req`` pulse before ``o_init_done`` is ignored, COUNT and TS 0,
             snapshot reads zero; one more loaded round and the quiet check
snapshot2    the same, another seed
wm           20,000 cycles (``+cycles``): reads of every queue's and the buffer's entry, a third
             with clear, some in the cycle after a one-cycle spike of their entry, some twice in
             a row; refused: writes, queue ids at or above total queues, the buffer entry with a
             queue id, index bits above the layout (err in cycle 1, data zero). First 200
             cycles with ``i_init_done`` low and occupancies up to the buffer's cells: no maximum
             takes them (the occupancy is zero for 3 cycles either side of the rise, so the cycle
             of the gate itself is not checked). A reset in the middle: every maximum zero
wm2          the same, another seed
hist         reset edges read back (8 << i, answer in cycle 2); refused: a write of a bin, a
             queue id at or above total queues, bits above the layout, TBL_OBS_CTRL index bits
             above the entry; then eight phases of 3,000 cycles (``+phase_cycles``), dequeues at
             one per cycle (every third phase at half rate), on every queue or on two hot
             queues, latencies on and around the edges: the reset edges, then random ascending
             edges, edges 0 to 2^32 - 1, edges out of order, all edges equal, edges 1 to 7, and
             again; each edge set written through TBL_OBS_CTRL (answer carries the edge, read
             back) with no dequeue within 8 cycles of the writes; live reads of bins under load;
             a snapshot in each phase with snapshot reads of bins; quiet, every bin read exactly
             (clear at random). The bins of the two hot queues start just below 2^32 and 2^64
             (written into the bank's RAM before any dequeue, and added to the model). A reset:
             the edges return to their reset values. Every bin must see more than 50 dequeues
hist2        the same, another seed
trace        reset values (EN 1, WRAP 0, STATUS and COUNT zero, entry 3 zero, every slot all
             zero); refused, each in cycle 3: writes of entries 1 to 3, index bits above bit 1,
             a write of a record, slots at or above TRACE_RECORDS; half the slots one record at
             a time (every slot exact, WPTR, WRITTEN, COMPLETE), then 20 records past the last
             slot in stop mode (FULL, LOST_FULL 20, the first slots kept); one record at a
             time, the interrupt count equals the records with LAST written or counted in
             LOST_FULL; clear (STATUS, COUNT, every slot's VALID zero); EN 0 (30 records
             ignored, no interrupt); 24 rounds of bursts of 1 to 4 cycles on random or all taps
             (nothing lost: LOST_BUSY 0, every record in its slot set, each stage in order,
             COMPLETE and the interrupts equal to the records with LAST); 8 bursts of 6 to 9
             cycles on every tap in wrap mode (66 or more records, eleven per cycle: LOST_BUSY
             0, WRITTEN = records offered, every slot exactly the newest record of its place in
             the slot order, COMPLETE and the interrupts equal to the LAST records offered);
             four times stop mode with one slot left and records on two taps
             in one cycle (WRITTEN the slots, LOST_FULL 1, FULL, the last slot one of the two);
             wrap mode one record at a time past two rounds (WRAPPED, WPTR, each slot the
             newest record); a reset in the middle
trace2       the same, another seed
cap          reset values (CTRL and STATUS zero, CAPS: entries, trigger words, spare slots;
             trigger words zero; every entry's metadata and bytes zero); refused, each in cycle
             3: writes of STATUS and CAPS, entries 3 to 15, trigger words at or above the
             configuration's, index bits above the layout, writes of metadata and bytes,
             entries at or above CAPTURE; trigger words written with random bits outside the
             fields and read back with those bits zero; 60 frames while disarmed (nothing
             counted); three rounds (``+rounds``; six on Lab-min) of a one-shot capture past
             the last entry (STOPPED, NOREC_FULL, every entry's metadata and eight byte chunks
             exact, the interrupts of the first match and of the stop) and a wrap capture past
             two rounds ending with frames back to back (one-word frames, a join in every
             cycle the order allows; WRAPPED, WPTR, every entry the newest record); a word with
             mask zero matches all 40 frames; 30 matching frames between first word and join
             (every word and parse result before the first join; 32 spare slots in both
             configurations): all recorded, NOREC_SLOT 0, then every slot free again; no
             word enabled and EN 0 match none; three freeze
             rounds with events on every class in every cycle (the snapshot cycle two after
             the trigger frame's join, 30 snapshot reads against the model, COUNT up by one
             only); a reset (CTRL, STATUS, trigger words zero), then a one-shot round. Frames:
             20 per cent one word, 60 per cent up to 256 bytes, 20 per cent up to 1,518;
             descriptor length different from the counted length in a fifth; 70 per cent made
             to match an enabled word (its template frame with every field outside the mask
             redrawn)
cap2         the same, another seed
sweep_events events on the eleven classes of ``evt_bus_t`` (ingress drops as bulk events) and
             dequeue responses in every cycle from the cycle after the bench's reset release,
             through the counter banks' init and 200 cycles past
             ``o_init_done``; then no events, and every entry of the seven counter tables read
             exactly against the model. Then two resets (``+rounds``) applied under events:
             events up to the reset, none while it is held (5 cycles), again from the release
             cycle on (the first sweep cycle), every class in every cycle in the first round,
             random densities (10 to 100 per cent) with hot entries in the second; the model
             restarts from zero at the release; every entry read exactly after each sweep. Each
             sweep must have seen events of every class and dequeues (integration chapter,
             "Resets": frames dropped before init done are counted, so their events come during
             the sweep)
============ ==================================================================================

Deliberate test faults
----------------------

To show that the new runs can fail, faults were planted one at a time in copies of the RTL
and of the bench (under the build folder, never in the project); these are deliberate test
bugs, not part of the suite. Each copy was built and run once with the run's seed, on
Lab-min unless marked Edge-switch. KILLED means the run failed (an error line, an assertion
or no ``TEST PASSED``).

=============== ========= ================================================================= ========
Fault           Run       Planted in                                                        Result
=============== ========= ================================================================= ========
RTL: old        snapshot  the bank's snapshot request no longer marks the deferred events   KILLED
deferred event            of that cycle old (Lab-min and Edge-switch)
RTL: copy flags snapshot  a request does not set the copy-pending flags                     KILLED
RTL: snapshot   snapshot  the snapshot RAM read at the address of the operation one behind  KILLED
RAM address
RTL: snapshot   snapshot  a snapshot read of a still-pending entry answered from the        KILLED
RAM always                snapshot RAM (Lab-min and Edge-switch)
RTL: TS         snapshot  TS taken as ``i_ts`` - 1                                          KILLED
RTL: init gate  snapshot  a request before ``o_init_done`` not ignored                      KILLED
RTL: COPY_BUSY  snapshot  COPY_BUSY without the request cycle                               KILLED
RTL: WM clear   wm        a clear writes zero instead of the occupancy                      KILLED
RTL: WM read    wm        a read without the registered occupancy of its cycle              KILLED
RTL: WM gate    wm        maxima not gated by ``i_init_done``                               KILLED
RTL: bin        hist      compare latency > edge instead of >=                              KILLED
RTL: latency    hist      latency one less                                                  KILLED
RTL: edge width hist      edges written as their low 16 bits                                KILLED
RTL: TRC TS     trace     record TS ``i_ts`` + 1                                            KILLED
RTL: FIFO 3     trace     stage FIFOs of three entries                                      KILLED
RTL: LOST_BUSY  trace     LOST_BUSY never counts (\*)                                       KILLED
RTL: TRC IRQ    trace     no second pulse when both records of a cycle have LAST (\*)       KILLED
RTL: VALID      trace     slots read unwritten once FULL                                    KILLED
RTL: FULL       trace     FULL set in wrap mode too                                         KILLED
RTL: last slot  trace     the second record of a cycle written past the last slot in stop   KILLED
                          mode (\*)
RTL: LOST_FULL  trace     the second record of a cycle not counted in LOST_FULL (\*)        KILLED
RTL: DROP       cap       the join's error mark read as its truncation mark (Lab-min and    KILLED
                          Edge-switch)
RTL: CAP_LEN    cap       CAP_LEN > 128 instead of >= 128                                   SURVIVED
RTL: CAP_LEN 2  cap       CAP_LEN from the descriptor length                                KILLED
RTL: NOREC_FULL cap       NOREC_FULL not counting                                           KILLED
RTL: CAP IRQ    cap       no interrupt at the stop                                          KILLED
RTL: freeze     cap       every matching frame requests a snapshot                          KILLED
RTL: zero bytes cap       bytes past CAP_LEN not read as zero                               KILLED
Bench: request  snapshot  the write request's snapshot cycle expected one later             KILLED
Bench: pulse    snapshot  the pulse's snapshot cycle expected one earlier                   KILLED
Bench: cur      wm        cur expected from two cycles before the request                   KILLED
Bench: bin      hist      bin rule with edges below the latency only                        KILLED
Bench: delay    hist      histogram events expected 2 cycles after the dequeue              KILLED
Bench: TRC TS   trace     record TS expected one cycle later                                KILLED
Bench: DROP     cap       DROP_BUF_EXHAUSTED expected as 15                                 KILLED
Bench: CAP IRQ  cap       the first-match interrupt expected one cycle earlier              KILLED
Bench: slots    cap       the first frame without a slot expected one frame later           KILLED
=============== ========= ================================================================= ========

The tracer rows (TRC TS to LOST_FULL) and the capture row "Bench: slots" were run on the
earlier tracer (four-entry stage FIFOs and a merge of two records per cycle) and the earlier
capture buffer (eight spare slots on Lab-min); FIFO 3 and LOST_BUSY have no counterpart in
the tracer that writes every record in the cycle after it arrives. On that tracer and on the
capture buffer with 32 spare slots, three further RTL faults were run (Lab-min): the bank
word without the step to the next word for the banks below WPTR's (trace: KILLED by the
assertion ``a_slot_bank``), stop mode writing past the last slot (trace: KILLED, WRITTEN,
LOST_FULL and slots), a commit returning the committed frame's slot in place of the entry's
old one (cap: KILLED, record bytes).

(\*) The tracer's own assertions stop the run first; these faults were run a second time
built without assertions (``--no-assert``), and the bench's checks failed the run.

The surviving fault is equivalent: the counted length 128 gives 128 either way, and every
other length the same value (reasoning; no equivalence proof was run). The runs used for the
faults are snapshot (seed 31), wm (41), hist (51), trace (61) and cap (71, six rounds). The
RTL faults were run on copies of the RTL of the runs in "What was run", except the
equivalent CAP_LEN fault, which was run on an earlier copy of the capture buffer with the
same line; the bench faults on copies of the bench and RTL of their time, each with the
check it targets unchanged since.

Not covered
-----------

* The cycle in which an edge write takes effect for a dequeue (the chapter ties it to "H2",
  which it does not place relative to the dequeue response): the runs keep dequeues 8 cycles
  away from edge writes.
* The watermark gate in the exact cycle ``i_init_done`` rises (occupancy held at zero around
  it), and reads while ``i_init_done`` is low (the chapter does not say whether the read's
  own compare is gated).
* A CTRL write or a counter read before ``o_init_done`` (only the ``i_snap_req`` pulse is
  tested there); simultaneous requests by write and pulse in one cycle.
* Counter and status saturation of the tracer (2^32 records) and the capture buffer (0xFFFF
  not-recorded frames, 2^32 records): not reachable in a run of this length.
* Capture: frames that find no free slot other than in the held pattern above (frames whose
  slot is released while others wait), changes of the trigger words while
  frames are in flight, MATCHED after STOPPED (the chapter counts matching frames "while
  ARMED" and counts matching frames while STOPPED in NOREC_FULL; whether MATCHED also counts
  them is not stated, so the runs do not check MATCHED once STOPPED is set), a table read of
  an entry committed in the same cycle, a clear while records are in the tracer's stage
  FIFOs.
* The WORDS field of a record is checked as the enabled words that matched; the runs give
  the words not enabled full masks, so whether the field would also show a disabled word that
  matched is not tested.
* The exact number of records lost in a long tracer burst (it depends on the merge order,
  which the chapter leaves open); only the sum and the per-stage order are checked. The
  cycle of each interrupt pulse is not checked, only their number.
* The tracer and capture buffer at the top level (their taps from the units): not in this
  bench.
* No coverage measurement of this bench has been run.

What was run
------------

On the RTL of ``rtl/obs`` (Verilator 5.052, random initial state,
assertions on): ``make test TB=obs`` in both configurations, the 38 runs other than
``sweep_events`` (the 18 counter runs and 20 runs of this chapter): 38 passed. Figures printed by these runs
(``make test TB=obs``): the snapshot runs made 1,835 to 4,627 snapshot reads each, 73 to 112
of them of entries that may hold an old deferred event; the watermark runs 4,826 to 5,066
reads each (1,567 to 1,663 with clear, 743 to 849 in the cycle after a spike); the histogram
runs 16,190 to 17,289 dequeues on an edge or one below it and 4,580 to 4,763 with a wrapped
latency; the tracer runs lost 175 to 238 records in the long bursts (all counted); the
capture runs evaluated 1,666 to 6,554 frames, 1,134 to 4,670 of them matching. The longest
runs (trace and cap on Edge-switch) took about 44 s of wall time on a loaded machine.

``sweep_events`` (both configurations) passes on the RTL of ``rtl/obs`` as it stands (every
entry of the seven counter tables equal to the model's after each of the three inits). On RTL
whose counter banks ignore events until their init is done it fails: 245, 206 and 220 counter
entries (Lab-min) and 683, 656 and 478 (Edge-switch) read below the model after the three
inits. Results of this revision: the lines of ``make test TB=obs`` in ``.ci/run``.

The deliberate test faults above were run once each, on copies of the RTL and the bench.
Not run: coverage, lint of the bench beyond Verible's format check (the bench is not in
``make lint``'s Verilator and slang runs), formal proofs.
