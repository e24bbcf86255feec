Test plan: control unit, counter engine, common cells
=====================================================

This chapter lists the unit benches of the control unit, the counter engine of the
observability unit and the common cells, and the proofs of the small control cells. Every
bench is class based, runs from random initial state with assertions on (``make test``),
has a cycle watchdog, and checks against a model written from the chapters "Registers",
"Control unit", "Observability unit: counter engine", "Interfaces between units" and the
cells' headers, never from the RTL.

Control unit (``make test TB=ctl``, Edge-switch and Lab-min)
------------------------------------------------------------

ita_ctl alone: an AXI4-Lite master in ctrl_clk (random AW/W order and delays, random
BREADY/RREADY), a table-access responder model in core_clk (answer plans: delay, error,
no answer, a late answer with the old tag, a spurious answer with an unused tag), interrupt
event pulses, the init-done input, and a register model of the chapter "Registers".

============= ===============================================================================
Run           Checks
============= ===============================================================================
regs          reset value of every register; RW registers with random data and strobes;
              RO registers unchanged by writes (OKAY); every word of the register blocks
              and 300 random addresses, with random low address bits: unmapped reads
              SLVERR with data 0, unmapped writes SLVERR without effect; PORT_MAX_LEN
              saturation; router MAC commit at the write of ROUTER_MAC_HI (o_router_mac);
              PORT_CTRL and PORT_MAX_LEN outputs; STATUS.INIT_DONE and interrupt event 5,
              also when the input falls and rises again; TS_LO against the core cycles
ta            table access: round trips through TA_WDATA/TA_RDATA, answers in cycle 0, 1,
              random, 2,000 and 4,096; unit errors (SLVERR, data kept); timeouts (no
              answer; at TA_TIMEOUT and one cycle after; TA_TIMEOUT = 0; the reset value);
              old-tag and wrong-tag answers ignored; a read issued during an access answered
              after it; TA_CTRL with random strobes; the tag sequence across its wrap
irq           every event bit; IRQ_MASK and per-unit masks with strobes; IRQ_PENDING,
              IRQ_SUMMARY, the o_irq level after every change; W1C through IRQ_STATUS and
              the per-unit registers; IRQ_SET; an event in the cycle of the W1C of its bit;
              the table-access timeout event
axi           AW, W and AR driven one by one: W before AW, a second W refused while one is
              held, a read completing while a write waits for AW or for its B; AWREADY low
              while AW is held behind an untaken B; ARREADY low while AR is held behind an
              untaken R, a write completing meanwhile; B and R stable until taken; a write
              and a read ready in the same cycle alternate with the last start
ts            the 64-bit timestamp loaded before the wrap of its low half and of all 64
              bits: every TS_LO is the count at a cycle of its read, every TS_HI the upper
              half of that value and unchanged until the next TS_LO read; the bench checks
              o_ts and the 64-bit count step by one every cycle
random        random mix of the above with a write and a read in flight at once
random2       the same, another seed
reset         core reset while idle (every access SLVERR, registers back at reset values,
              tags restart) and while a TA_CTRL write waits (SLVERR); control reset while
              idle (registers kept)
reset_random  core resets of 24 to 80 core cycles at random times under random traffic:
              accesses no reset touched are checked against the model, accesses hit by a
              reset are answered, with SLVERR (data 0) unless their answer was on B or R
              before the reset, and an OKAY only where an answer reached the front end;
              full register dump after every reset
ta_b2b        as ta, the extra answers in the cycle right before the real one
reset_ctrl_ta control reset while a TA_CTRL write waits: the next write is served
ta_hold       control resets of two control cycles (the minimum of the chapter "Integration")
              to six while a table access A is open (A's request on the bus); A's outcome
              (OKAY, unit error, timeout) always differs in BRESP from the one planned for the
              next TA_CTRL write. hold: a TA_CTRL write in the first control cycles after the
              reset: its request leaves after A's end and at most 4 core cycles later, with
              the next tag and the window; its B, TA_STATUS and TA_RDATA are its own access's
              outcome; IRQ_STATUS bit 4 set when A timed out. window: as hold, TA_INDEX and
              TA_WDATA written first (served while A is open), TA_CTRL with random strobes.
              timeout: A never answered, the write starts after A's timeout. observe: while A
              is open TA_STATUS reads A's tag with DONE, ERR and TIMEOUT clear, SCRATCH is
              written and read before A's end; after it TA_STATUS, TA_RDATA and IRQ_STATUS
              show A's outcome. edge: A answered 0 to 60 core cycles after its request (during
              the reset, before or while the write waits): the write's request only after A's
              end, its own outcome. twice: a second control reset while the write waits: that
              write never makes a request, the next TA_CTRL write does (next tag), after A's
              end. 30 iterations, five of each
ta_hold2      the same, another seed
============= ===============================================================================

Counter engine (``make test TB=obs``, Edge-switch and Lab-min)
--------------------------------------------------------------

ita_obs alone: events on all seven sources (density phases up to one event per cycle per
source, hot entries so that back-to-back events on one entry are common, both drop sources
in one cycle), table accesses on the table-access bus, and a counter model per source and
entry with the history of every entry. A read must equal the model's total at one cycle
between its request and its answer (for the drop-reason table: the sum of both sources at
one cycle), packets and bytes from the same moment; a read and clear takes out exactly what
it returns; at the end every entry is read, then read and cleared, and the totals must
equal the model exactly.

The runs deferred, deferred2 and worst_latency add a model of the banks' slot rules as the
chapter states them (an event takes its cycle; an access reaches its banks in cycle 1, takes
a cycle without an event, and after CLAIM_WAIT cycles claims one whose event does not find
its entry flagged, deferring that event; a drop-reason access needs such a cycle in both
drop banks; every operation on a flagged entry takes its deferred event along; a drain may
clear a flag in an idle cycle, so the model treats the flags as uncertain until a run of
V + 2 idle cycles). Their events are chosen per cycle from that model's state (never on a
flagged entry unless the pattern wants it). Every access of these runs is checked exactly:
the answer 7 cycles after the issue cycle the slot rules give, within 24 + V and the table's
figure of the chapter, and a value equal to the model's total over the events before the
issue cycle (both drop sources), less what clears took out.

============== ================================================================================
Run            Checks
============== ================================================================================
random         random reads, reads with clear, errors (index out of range, writes), unowned
               table ids (no answer), a request replacing one in progress, a reset in the
               middle (a read during the sweep answered after it), exact final check
random2        the same, another seed
carry          entries preloaded just below 2**32 and 2**64, back-to-back events across the
               carries of the 32-bit halves and the 64-bit wrap
latency        a quiet read answered in cycle 8; under an event on every source in every
               cycle, the first access after a gap within CLAIM_WAIT + 10 cycles
err_latency    error answers in cycle 1
starve         three accesses to one bank under an unbroken burst longer than TA_TIMEOUT,
               each answered before the timeout
deferred       60 scenarios, each on a random table, bank (both drop banks) and entry E, after
               a gap that leaves no flag, the bank busy in every cycle: an access to E or to
               another entry claims the cycle whose event is on E (an access to E reads E
               without that event; E flagged in one or both drop banks), optionally with an
               event on E in the next cycle; then an access to flagged E with the bank quiet
               (issue in cycle 1), or under the burst, or with an event on E in the cycle it
               would claim; event on E then access to E
               in consecutive cycles (0 and 1 quiet, 16 and 17 busy); access then event (1 and
               2, 17 and 18); an access to another entry first; after a gap a quiet read of E
               in cycle 8. Reads clear at random; exact final check; the slot model counts
               the patterns: fewer than 15 claims of an event on E by an access to E, by an
               access to another entry, or accesses that find their own entry flagged, or
               fewer than two of each consecutive order, fail
deferred2      the same, another seed
worst_latency  per table (port rx or tx, queue enqueue, dequeue or drop, drop reason): under
               a busy bank, depth - 1 reads of a reserved entry U, each claiming cycle 17 of an
               event on a new entry, so that every entry but U is flagged; then a read whose
               cycles 1 to 16 see events on U only and whose claim cycles see one flagged entry
               after the other: V = depth - 1 (drop-reason table: 62, the banks blocked one
               after the other, and both at once), answered in cycle 24 + V exactly, below the
               chapter's figure; after a fill, a run of V + 2 idle cycles and a read whose claim
               cycle event is on the entry flagged last: cycle 24. Measured twice per table
               (drop-reason table three times), the idle run once per table
============== ================================================================================

Worst answers measured by worst_latency (``make test TB=obs``), against the chapter's table:

================= ========================== ==========================
Table             Edge-switch                Lab-min
================= ========================== ==========================
TBL_OBS_PORT_CNT  32 (V = 8), figure 33      28 (V = 4), figure 29
TBL_OBS_Q_CNT     95 (V = 71), figure 96     43 (V = 19), figure 44
TBL_OBS_DROP_CNT  86 (V = 62), figure 88     86 (V = 62), figure 88
================= ========================== ==========================

V cannot reach the bank depth in this construction: the flags are set only at an access's
issue, so with every entry flagged the first event of the next access's waiting cycles
clears one (reasoning, not a proof that no other pattern does).

Dual-clock FIFO (``make test TB=common_afifo`` and ``_pkt``, ``_small``)
------------------------------------------------------------------------

ita_async_fifo with 16 entries, 16 entries in packet mode, and 2 entries in packet mode;
each under the block's clock ratios in both directions (625/390.625 MHz, 200/625 MHz) and a
close ratio, with a scoreboard of the cell's contract: every committed entry read once, in
order, with its data; rewound entries never read; nothing written before a reset read after
it; o_wfree and o_rlevel never optimistic; full drain at the end. Runs: wfast, rfast, close,
ctrl_core, core_ctrl; reset_* (40 resets of either side or both at random times, 2 to 6
cycles of the slower clock); fill_* (writer limited by o_wfree alone: full with the output
register loaded); reset_min (resets of exactly two slower-clock cycles); through_* (the
writer keeps writing, committing and rewinding through the resets: entries written in a
reset window may be lost, never reordered, duplicated or changed).

Other common cells (``make test TB=common_cells``)
--------------------------------------------------

========================= ====================================================================
Run                       Checks
========================= ====================================================================
skid                      ita_skid_buf: order, data, no loss or duplicate; offered item stable;
                          the oldest item offered; o_ready exactly below two items; one item
                          per cycle when both sides are always active; o_ready and o_valid do
                          not follow i_ready within a cycle; resets
ram_fifo                  ita_ram_fifo, FILL = 0, 16 entries: o_count, o_head_vld and o_head
                          every cycle; full, empty, push and pop at one entry and at full;
                          resets
ram_fifo_fill             FILL = 1, 32 entries: the sweep 0..31 and o_init_done; used as a free
                          list; pops during the sweep; resets
cdc_*                     ita_cdc_handshake under five clock pairs: every transfer once, in
                          order, with its data, a one-cycle pulse 3 to 4 destination cycles
                          after the handshake, data held between transfers, ready back within 4
                          source cycles; resets of either side at random times (a transfer in
                          flight delivered once or not at all)
rams                      ita_ram_1p, ita_ram_1r1w (12 words, read of the word written in the
                          same cycle returns the old word), ita_ram_2c
sync                      ita_reset_sync (falls without a clock edge, also with the clock
                          stopped and for a short pulse; rises at the second edge after the
                          release), ita_sync_2ff (two edges, RST_VAL after reset)
========================= ====================================================================

Proofs (``dv/formal/run_formal.sh``) and their SVA runs (``make test TB=common_fv``)
------------------------------------------------------------------------------------

SymbiYosys proves (abc pdr, unbounded) the properties of the wrappers in ``dv/formal``:
ita_rr_arb for N = 2, 4, 5 (one-hot, grant only to a requester, a request is always
granted, index, round-robin order against a reference pointer, at most N-1 takes by others
while a requester waits); ita_credit_cnt for MAX = 1, 5, 8, 32 (conservation against the
credits in flight, range, o_avail, one step per cycle); ita_sync_fifo for D = 2, 4, 8 and
ita_skid_buf for W = 1, 4 (count or occupancy, flags, any two consecutive entries leave in
order with their data). A cover task per cell shows the interesting states are reachable.
The proof properties are clocked assertions of one expression; common_fv runs the same
wrappers in Verilator, for more parameter values, beside the same properties restated with
implications and $past (ita_fv_sva_*), with random stimulus that keeps the assumptions.

Not covered
-----------

* CTL and OBS together through the top-level table-access bus (each is checked alone here).
* Counter-engine events with an index outside their bank (asserted illegal, not driven).
* The dual-clock RAM with a read of a word being written (excluded by its header).
* The RAM-backed FIFO at the depths of the buffer manager (tested at 16 and 32 entries).
* No coverage measurement of these benches has been run.
* The slot model of the counter-engine runs does not predict drains (the chapter does not
  fix which flag a drain takes); the runs keep the banks of an access busy until it issues,
  or quiet from the cycle of its issue, and start every pattern after a gap of more than
  V + 2 idle cycles.
* Deliberate test faults, planted one at a time in copies of the RTL (not part of the suite),
  run once on Lab-min with assertions off: an access not taking its entry's deferred event,
  CLAIM_WAIT 17, drains disabled, a claim allowed on a cycle whose event finds its entry
  flagged: deferred and worst_latency found each (deferred all four, worst_latency the last
  three; random only the last; latency and starve none). Likewise in the control unit: no
  hold (a TA_CTRL write behind an interrupted access going straight to the wait for an
  answer), no request-state reset by the control reset, a held write never started:
  ta_hold found all three, reset_ctrl_ta only the second, reset_random none.
