Egress scheduler (SCH)
======================

The egress scheduler decides, once per core cycle, which port and queue the queue manager
dequeues next. Per port it has three levels: the queues, each behind a token-bucket shaper; a
strict-priority group and a DWRR group, with queue membership by register and the
strict-priority group above the DWRR group; then the port, with its own shaper, pause at frame
boundaries and the dispatcher's credits. A round robin over the eligible ports makes one
decision per cycle over all ports, the CPU port included. Top module ``ita_sch``
(``rtl/sch/``), parameter ``CFG``.

Files: ``ita_sch_pkg.sv`` (widths, constants, table layouts), ``ita_sch.sv`` (top: charge
capture, port stage, port shapers, credits, lockout), ``ita_sch_qlevel.sv`` (queue stage of one
port, instantiated per port), ``ita_sch_shaper.sv`` (one token bucket, used per queue and per
port), ``ita_sch_dwrr.sv`` (DWRR group of one port: deficits, pointer, selection),
``ita_sch_sp_group.sv`` (strict-priority group), ``ita_sch_ta.sv`` (configuration registers and
table access).

Reset state: every shaper off (unlimited) and every queue in the strict-priority group, so that
without configuration the scheduler is a strict-priority scheduler over each port's queues with
a round robin over the ports.

Terms
-----

* *Port*: ``0 .. NPORTS-1`` the MAC ports, ``NPORTS`` the CPU port (its frames leave on the CPU
  trap stream). ``all_ports(CFG)`` ports in all.
* *Global queue id*: ``port * NQUEUES + queue``. Queue ``NQUEUES-1`` has the highest strict
  priority.
* *Decision*: the port stage grants a port in cycle d; the request ``deq_req_t`` {port, queue}
  is on ``o_deq_req`` in d+1; the queue manager answers with the dequeued descriptor
  (``deq_rsp_t``, ``pkt.len`` = frame length in bytes, FCS excluded) in d+1+``QM_DEQ_LAT`` =
  d+3.
* *Charge*: the frame's length, taken from the dequeue response, subtracted from the tokens of
  the queue's shaper and of the port's shaper, and from the queue's deficit when the queue is in
  the DWRR group. The *charged length* of the shapers is ``pkt.len`` + the port's
  ``overhead`` (0 at reset; 24 makes the shapers count preamble, inter-frame gap and FCS);
  the deficit is charged ``pkt.len``.
* *Rate unit*: 2^-12 byte per core cycle. At 625 MHz one unit is 1.2207 Mb/s; 25 Gb/s is 5
  bytes per cycle = 20,480 units, 1 % of 25 Gb/s is 204.8 units (programmed as 205: 250.24
  Mb/s).

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - type / width
     - description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core_clk and its synchronous active-low reset
   * - ``i_q_pkts``
     - in
     - ``q_pkts_t [total_queues]`` (15 bits each)
     - per global queue id: packets enqueued and not yet dequeue-requested, from the queue
       manager, a register updated the cycle after each enqueue and each dequeue request
   * - ``i_deq_rsp``
     - in
     - ``deq_rsp_t``
     - the queue manager's dequeue response (the net that also goes to the dispatcher); the
       scheduler uses ``vld``, ``port``, ``queue`` and ``pkt.len`` only
   * - ``i_credit_ret``
     - in
     - ``[all_ports]``
     - one pulse per descriptor slot the dispatcher freed
   * - ``i_pause``
     - in
     - ``[all_ports]``
     - pause level in core_clk (from the dispatcher's synchronizers; CPU port 0)
   * - ``i_deq_hold``
     - in
     - 1
     - queue manager: no dequeue request in the next cycle (a packet-descriptor read by table
       access that waited its claim time takes the descriptor RAM's read port); no port is
       ready in a cycle with the hold
   * - ``o_deq_req``
     - out
     - ``deq_req_t``
     - dequeue request, at most one per cycle, no ready, from a register
   * - ``i_ta_req``, ``o_ta_rsp``
     - in / out
     - ``ta_req_t``, ``ta_rsp_t``
     - table access (``TBL_SCH_QUEUE``, ``TBL_SCH_PORT``, ``TBL_SCH_STATE``); ``o_ta_rsp`` is
       all zero between responses

``q_pkts_t`` is defined in ``ita_sch_pkg`` as ``logic [PD_W:0]`` (0 to ``MAX_PDS``), the
width of the queue manager's ``pd_cnt_t``. The unit has no registers of its own in the
register map; everything is reached through table access.

Decision rule
-------------

Evaluated for every port in every cycle; all terms come from registers (see `Pipeline`_).

1. **Queue available.** Queue q holds a packet not yet requested: ``i_q_pkts[q] != 0``, and not
   (the request on ``o_deq_req`` in this cycle is for q and ``i_q_pkts[q] == 1``).
2. **Queue shaper.** The queue's shaper is *open* when it is off or its tokens are >= 0. A
   queue is *eligible* when it is available and its shaper is open.
3. **Strict-priority group** (members: ``dwrr`` = 0). The eligible member with the highest
   queue index is the group's choice.
4. **DWRR group** (members: ``dwrr`` = 1). Let E be the eligible members and P those of E whose
   deficit is > 0.

   * P not empty: the group's choice is the first queue of P in the order ``ptr``, ``ptr+1``,
     ... (modulo ``NQUEUES``), ``ptr`` the port's DWRR pointer. ``ptr`` is set to the chosen
     queue when the port is decided with a DWRR choice, so a queue is served while its deficit
     stays > 0 and then the next queue takes over.
   * P empty and E not empty: a *round start*: every queue of E adds its quantum to its deficit
     and ``ptr`` moves to ``ptr+1``. The group has no choice in that cycle; the next cycle
     chooses from the new deficits.
   * E empty: no choice, no change.

   ``quantum = weight << (6 + quantum_shift)`` bytes, ``weight`` per queue (1 to 255),
   ``quantum_shift`` per port (0 to 7): quanta from 64 bytes to 2,088,960 bytes. A queue's
   deficit is charged ``pkt.len`` after the decision and may go negative; it is held at 0 while
   the queue is in the strict-priority group. An idle DWRR queue keeps its deficit (at most one
   quantum of credit, or its debt). A round start adds one quantum; with every quantum at least
   the largest frame of the configuration one round start always makes some queue of E
   positive, otherwise up to ceil(``MAX_FRAME_B`` / smallest quantum) round starts follow in
   consecutive cycles.
5. **Port choice.** The strict-priority group's choice when it has one, else the DWRR group's
   choice. The port *has data* when there is a choice.
6. **Port.** A port is *ready* when it has data, holds a dequeue credit, its pause level is low
   (MAC ports; the CPU port has no pause), its port shaper is open (off, or tokens >= 0), and it
   is not *busy*, and the queue manager's dequeue hold is low. A port is busy for ``SCH_BUSY`` = ``QM_DEQ_LAT`` + 3 = 5 cycles after each
   of its decisions (decided in d: busy in d+1 .. d+5), the time in which that decision's
   charge reaches its state (see `Hazards`_).
7. **Round robin.** One port among the ready ports, by round robin (``ita_rr_arb``; the
   priority pointer moves past each port served). The decision takes one credit of the port and
   loads the request register.

**Work-conserving.** Whenever some port is ready, a request leaves from that cycle's decision
(asserted). A ready port is decided within ``all_ports - 1`` cycles (asserted). A port is not
decided only for no choice, no credit, pause, a closed port shaper or its busy window. The busy
window costs nothing at line rate: a port may be decided every 6 cycles, and a 25 Gb/s port
needs one frame per 12.8 cycles at most (64-byte frames); the dispatcher's two descriptor slots
limit a port to two frames per credit round trip (13 cycles on Edge-switch) anyway. A round
start costs the port one cycle in which its queue stage has no DWRR choice; it happens at most
once per DWRR round when every quantum is at least the largest frame.

**Shaper.** Each queue and each port has a token bucket: ``rate`` (rate units, 12 fraction
bits), ``burst`` (bytes), ``en``. Tokens are signed fixed point bytes with 12 fraction bits.
Per cycle, one update:

* ``en`` = 0: tokens = ``burst``. In the first cycle with ``en`` = 1 the update below starts
  from the ``burst`` of that cycle instead of the tokens, so a shaper switched on starts full
  with the burst written together with ``en``.
* a charge for this shaper in this cycle: tokens -= charged length (no refill in this cycle;
  the refill is *owed*).
* else, when tokens < ``burst``: tokens += ``rate``, or 2 x ``rate`` when a refill is owed;
  the owed refill is cleared.
* else (tokens >= ``burst``): no change; an owed refill is dropped.

A frame decided while the shaper is open is sent even if its length takes the tokens negative;
the shaper then stays closed until the refills bring the tokens back to >= 0. Tokens therefore
stay within [-(largest charged length), ``burst`` + 2 x ``rate``). ``rate`` = 0 with ``en`` =
1 stops the queue (or port) once its tokens are spent. Lowering ``burst`` below the tokens held
does not remove tokens: refills stop until the tokens fall below it.

Shaper tolerance
----------------

This is the scheduler's tolerance of measured against programmed rate, for tests that
measure a shaper. Let R be ``rate`` in bytes per cycle (``rate`` / 4096), B the ``burst``, L
the largest charged length of the frames sent (``pkt.len`` + ``overhead``), N =
``all_ports(CFG)``. Over any window of W core cycles in which the shaped queue (or port) is
backlogged and limited by its shaper alone (no pause, no strict-priority traffic above it, no
shortage of dispatcher credits or transmit rate, a port line rate above R), and with B >= R x
(N + 8), the charged bytes C of the frames decided in the window satisfy

   \|C - R x W\| <= B + 2 x L + R x (N + 8)

Counted at the MAC output instead of at the decision, the frames decided but not yet sent add
(``PED_DESC_SLOTS`` + 2) x L to the bound. The specification's shaper tolerance is **1 % of
the programmed rate**, over a window long enough that the bound above (with the MAC term where
the test counts at the MAC) is at most 1 % of R x W. The programmed rate is ``rate`` x 2^-12
byte per cycle exactly (at 625 MHz, ``rate`` x 1.2207031 Mb/s); quantization to the rate unit is
not a tolerance term.

**DWRR accuracy.** With every queue of the group backlogged, after k rounds each queue i has
sent k x quantum_i bytes within one quantum_i plus one largest frame. Over a window of many
rounds the byte shares tend to the quantum (weight) shares; the relative error of queue i is
at most (quantum_i + 2 x ``MAX_FRAME_B``) / bytes_i.

Pipeline
--------

Two stages for the decision, one stage to capture a charge and one to apply it:

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
     - work
   * - t
     - queue stage (``ita_sch_qlevel``, per port)
     - per queue: available (occupancy and the in-flight correction), shaper open (sign of
       the registered tokens), deficit > 0 (registered deficit); strict-priority encoder; DWRR
       first-from-pointer select or round start; the port choice; register {has data, queue,
       from DWRR}
   * - t+1
     - port stage (``ita_sch``)
     - ready = has data and credit and not paused and port shaper open and not busy; round
       robin over ``all_ports`` requesters, select the granted port's queue, take its credit,
       load its busy counter, move its DWRR pointer when the choice came from the DWRR group;
       register ``o_deq_req``
   * - t+2
     - output
     - ``o_deq_req`` valid to the queue manager
   * - t+4
     - charge capture (``ita_sch``)
     - the dequeue response of the request in t+2: register the port, the queue, one-hot
       hit vectors, -(``pkt.len`` + overhead) for the shapers and -``pkt.len`` for the deficit
   * - t+5
     - charge apply
     - the queue's shaper, the port's shaper and (DWRR member) the deficit add the negated
       length; the new values are in the registers in t+6

Latencies (core cycles, by construction):

* ``i_q_pkts`` becoming non-zero to ``o_deq_req``: **2** (port with a credit, not paused,
  shapers open, not busy).
* Enqueue at the queue manager to ``o_deq_req``: **3**; to the dequeue response: **5**
  (``QM_DEQ_LAT`` = 2). Idle-latency budget (architecture chapter, "Pipelining and budgets at
  625 MHz", "enqueue and scheduler" 5 cycles): 1 (queue manager status register) + 2 (this
  unit) + 2 (``QM_DEQ_LAT``) = **5**, at the budget.
* Decision to the charge in the state registers: decided in d, charged into the registers at
  the end of d+4, seen by the queue stage in d+5, by the port stage in d+6: the busy window
  d+1 .. d+5.
* ``i_credit_ret`` pulse to a request that uses the credit: **2**. ``i_pause`` acts at once
  (it is the synchronizer's output register).
* Table access: response **1** cycle after the request pulse; a write takes effect in the
  queue stage in the cycle of the response.

Throughput: one decision per cycle over all ports; a port at most one decision per
``SCH_BUSY`` + 1 = 6 cycles. Deepest paths: queue stage, a 15-bit zero compare, a 22-bit
deficit sign-and-zero test, an 8-bit priority encoder and an 8-bit first-from-pointer select
and a 2-to-1 choice; port stage, the round robin over 9 requesters and a 9-to-1 select;
shaper, a 2-to-1 select of each operand, one 32-bit add (Edge-switch token width) in parallel
with one 32-bit compare, then a 3-to-1 select; deficit, one 22-bit add after a 3-level shift of
the weight; capture, one 16-bit add. No stage has more than one add in series.

Pause, credits
--------------

* **Pause.** ``i_pause[p]`` is the MAC's ``i_tx_pause`` level, synchronized into core_clk by
  the port's one two-flop synchronizer (in the dispatcher's egress path). A paused port gets no
  new decision; frames already decided complete their walk in the dispatcher, so pause acts at
  frame boundaries. The dispatcher also holds the first beat of every frame while pause is high
  in the port clock (see :doc:`ped`, "Pause").
* **Credits.** One credit is one frame slot of the port's descriptor FIFO in the dispatcher
  (``ita_pkg::PED_DESC_SLOTS`` = 2 per port). The scheduler starts with that many per port
  (``ita_credit_cnt``), takes one with each decision and gets one back with each
  ``i_credit_ret`` pulse. A read context walks its frame only with credits of the port's
  core-side egress FIFO, which the transmit side frees as the MAC takes the beats, so the slot
  credits are the end of the egress FIFO's credit chain: a port whose MAC stops (``tready``
  low) keeps its slots and receives no further dequeue.

Credits sizing and line rate
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Round trip of a slot: the dispatcher loads a descriptor (cycle t, the slot is free), its pulse
is a register (t+1), the counter (t+2), the decision (t+2, after at most ``all_ports`` - 1
cycles of other ports), the request register (t+3), the queue manager's response (t+5): at most
5 + (``all_ports`` - 1) cycles, 13 on Edge-switch, 9 on Lab-min. Two slots give a port two
frames per round trip, against one frame per 12.8 cycles that a 25 Gb/s port takes with
64-byte frames; the busy window (one decision per 6 cycles) is below both. Lab-min: the core
(128 bits at 625 MHz, 80 Gb/s) is below four 25 Gb/s ports, so the read slot of the dispatcher,
not these credits, limits its egress rate.

Hazards
-------

**Dequeue in flight (occupancy).** The queue manager counts a request from the cycle after it
is on ``o_deq_req``. The queue stage in cycle t sees ``i_q_pkts`` that counts every request up
to t-1; the request on the output in t is corrected for explicitly (rule 1). The request being
decided in t is not known to the queue stage in t; its port is busy in t+1 .. t+5, so no stale
choice of that port is used. ``a_deq_has_pkt`` checks that a request is only issued for a queue
that holds a packet not yet requested; the queue manager checks it again.

**Charge after the decision (shaper and deficit).** The length of a frame is known only from
the dequeue response, two cycles after the request. The state that the decision reads (tokens,
deficits, the DWRR pointer) must include every earlier decision of the same port, or a queue
would be chosen again on tokens or a deficit that its last frame has already spent. The busy
window gives this exactly: the charge of a decision in d is applied in d+4, the queue stage
reads the new state in d+5 and the port can be decided again in d+6. Asserted:

* ``a_rsp_matches_req``: every dequeue response is for the request of ``QM_DEQ_LAT`` cycles
  before (same port and queue), and there is no response without a request.
* ``a_charge_in_busy``: a charge is applied only while its port is busy, with the busy counter
  at the value that leaves one queue-stage cycle before the port is ready again.
* ``a_decide_not_busy``: a port is never decided while busy or while a charge of it is
  captured or applied.

Other ports' charges change only their own state: a decision of port p reads only port p's
queue stage and port shaper.

**Charge against refill.** A shaper adds one operand per cycle. A charge and a refill in the
same cycle would need two adds; the charge is applied and the refill of that cycle is owed and
added (twice the rate) in the next cycle. Two charges of one shaper are at least ``SCH_BUSY``
+ 1 cycles apart, so the owed refill is always paid in the next cycle and no rate is lost.

**Charge against round start.** A deficit adds one operand per cycle. A round start adds the
quantum only to queues of E while P is empty; a queue being charged in that cycle was chosen
with a positive deficit and, while it still holds a packet, is in P (its charge is not applied
yet), so P is not empty. A queue that emptied is not in E. Hence a charge and a round start
never hit the same deficit in one cycle (asserted, ``a_charge_round_excl``), and a decision
with a DWRR choice never coincides with a round start of its port (``a_ptr_update_excl``).
Both hold without configuration writes; a membership or shaper write under traffic can break
them (a queue moved out of the DWRR group and back within a busy window has a deficit of 0 and
a charge still to come). The rule is then fixed: the charge is applied and that queue's quantum
is not added; the decision's pointer wins over the round start's. The two assertions are
checked only when no scheduler configuration was written in the last ``SCH_BUSY`` + 2
cycles. The deficit is charged only when the port's last decision was a DWRR choice and the
queue is still a DWRR member.

**Configuration writes under traffic.** A write updates the configuration registers at the
end of the request cycle; the queue stage uses the new values from the next cycle. A rate,
burst or weight change acts on the next refill or round start; a frame decided before the write
is charged with the length and overhead of the cycle its response arrives (the overhead
register and the term 1 - overhead used by the charge are written together). Switching a queue
to the strict-priority group clears its deficit (held at 0 from the next cycle; a charge landing
on it afterwards is discarded). Switching a shaper off fills it; switching it on starts it full
(see the shaper rule).

**Enqueues** only raise a count; a queue that receives its first packet is seen one cycle after
the enqueue. The queue manager's same-cycle enqueue-dequeue bypass of an empty queue is not used
by the scheduler.

Corner case: enqueue and dequeue on a single-cell queue while its shaper runs out
-------------------------------------------------------------------------------------

Queue q holds one packet of one cell; its shaper is on with tokens T >= 0 and less than the
frame's charged length. The port is decided for q in cycle d (the shaper was open), the request
is on ``o_deq_req`` in d+1, and in d+1 the buffer manager enqueues a second packet into q.
Specified behaviour:

1. The queue manager dequeues the old packet and keeps the new one (its "1 packet" case: head
   and tail become the new packet); ``i_q_pkts[q]`` is 1 in d+2 (1 + 1 - 1). The frame decided
   in d is sent although its length takes the tokens negative.
2. In d+1 the queue stage sees ``i_q_pkts[q]`` = 1 and the request for q: q is not available
   (rule 1), so the new packet cannot be requested on the count of the old one: never a
   dequeue of an empty queue. From d+2 q is available again.
3. The dequeue response is in d+3, the charge is captured at its end and applied in d+4:
   tokens = T + the refills of cycles d-1 .. d+3 - charged length (T as the decision saw it,
   in d-1), negative when those refills are below the charged length minus T, in the
   registers from d+5. The port is busy until d+5, so no decision of the port reads the
   tokens before the charge: q is not chosen on the tokens the first frame spent.
4. From d+5 the queue stage sees the shaper closed; q is not eligible, and a lower
   strict-priority queue or the DWRR group of the port may be served meanwhile. The refills
   bring the tokens back to >= 0; the queue stage then finds q eligible and the new packet is
   requested: it is never lost and waits only for its tokens. The same holds when the port
   shaper runs out instead, and for the enqueue in d (seen in d+1 as a count of 2, less the
   request in flight: 1 available, but the port is busy until d+5).

Tables
------

128-bit table-access data, bit 0 first; the packed structs of ``ita_sch_pkg`` give the same
bit positions. Response one cycle after the request pulse. A read of an index out of range, any
write of ``TBL_SCH_STATE``, a write of ``weight`` = 0, and a write with a ``rate`` or ``burst``
bit set above the configuration's width answer ``err`` = 1 and change nothing. Reserved bits
read as 0 and are ignored on write; ``clr`` is ignored. A write sets every field of the entry.

Field widths by configuration:

.. list-table::
   :header-rows: 1

   * - field
     - Edge-switch
     - Lab-min
     - rule
   * - ``rate`` (units of 2^-12 byte per cycle)
     - 19 bits (below 128 bytes per cycle)
     - 17 bits (below 32 bytes per cycle)
     - 12 fraction bits and ``$clog2(core bytes) + 1`` integer bits
   * - ``burst`` (bytes)
     - 18 bits (up to 262,143)
     - 14 bits (up to 16,383)
     - ``$clog2(buffer bytes)``, at most 18
   * - tokens (state)
     - 32 bits signed
     - 28 bits signed
     - sign, ``max(burst bits, $clog2(MAX_FRAME_B + 64)) + 1`` integer bits, 12 fraction bits
   * - deficit (state)
     - 22 bits signed
     - 22 bits signed
     - holds the largest quantum and the largest frame as debt

``TBL_SCH_QUEUE`` (0x70), index = global queue id, read and write:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - reset
     - meaning
   * - 0
     - dwrr
     - 0
     - group: 0 = strict-priority group, 1 = DWRR group
   * - 1
     - shaper_en
     - 0
     - queue shaper on (0: unlimited)
   * - 7:2
     - 0
     -
     -
   * - 15:8
     - weight
     - 1
     - DWRR weight, 1 to 255; quantum = weight << (6 + the port's quantum_shift) bytes
   * - 31:16
     - 0
     -
     -
   * - 51:32
     - rate
     - 0
     - shaper rate in units of 2^-12 byte per core cycle
   * - 63:52
     - 0
     -
     -
   * - 83:64
     - burst
     - 0
     - shaper burst (bucket size) in bytes
   * - 127:84
     - 0
     -
     -

``TBL_SCH_PORT`` (0x71), index = port (0 to ``NPORTS``, the CPU port last), read and write:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - reset
     - meaning
   * - 0
     - shaper_en
     - 0
     - port shaper on (0: unlimited)
   * - 7:1
     - 0
     -
     -
   * - 10:8
     - quantum_shift
     - 4
     - DWRR quantum unit of the port's queues: 2^(6 + quantum_shift) bytes (reset: 1,024)
   * - 15:11
     - 0
     -
     -
   * - 21:16
     - overhead
     - 0
     - bytes added to ``pkt.len`` in every shaper charge of the port's frames (queue and port
       shapers), 0 to 63
   * - 31:22
     - 0
     -
     -
   * - 51:32
     - rate
     - 0
     - port shaper rate, units of 2^-12 byte per core cycle
   * - 63:52
     - 0
     -
     -
   * - 83:64
     - burst
     - 0
     - port shaper burst in bytes
   * - 127:84
     - 0
     -
     -

``TBL_SCH_STATE`` (0x72), read only. A snapshot of the state registers in the request cycle.
Index = global queue id for a queue's state, ``0x80 + port`` for a port's state (other indices:
``err``).

Queue state:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 31:0
     - tokens
     - queue shaper tokens, two's complement, 12 fraction bits (bytes x 4096), sign-extended
   * - 63:32
     - deficit
     - DWRR deficit in bytes, two's complement, sign-extended
   * - 64
     - avail
     - the queue holds a packet not yet requested, after the in-flight correction (rule 1)
   * - 65
     - shaper_open
     - shaper off or tokens >= 0
   * - 66
     - deficit_pos
     - deficit > 0
   * - 67
     - selected
     - the queue is its port's registered choice
   * - 68
     - owed
     - a refill is owed (charged in the previous cycle)
   * - 127:69
     - 0
     -

Port state:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 31:0
     - tokens
     - port shaper tokens, as for a queue
   * - 35:32
     - credits
     - free descriptor slots at the dispatcher (0 to ``PED_DESC_SLOTS``)
   * - 36
     - pause
     - the port's synchronized pause level
   * - 37
     - has_data
     - the queue stage holds a choice
   * - 38
     - ready
     - has data, credit, no pause, port shaper open, not busy (rule 6)
   * - 39
     - busy
     - in the busy window after a decision
   * - 40
     - shaper_open
     - port shaper off or tokens >= 0
   * - 43:41
     - dwrr_ptr
     - the DWRR pointer
   * - 46:44
     - choice_queue
     - the queue of the registered choice
   * - 47
     - from_dwrr
     - the registered choice came from the DWRR group
   * - 48
     - owed
     - a refill of the port shaper is owed (charged in the previous cycle)
   * - 127:49
     - 0
     -

State
-----

No RAMs: everything is in flops, sized by the configuration. Per queue: configuration (group,
shaper on, weight, rate, burst), tokens, owed flag, deficit. Per port: configuration (shaper
on, quantum shift, overhead and its negation, rate, burst), port tokens and owed flag, credit
counter, busy counter, DWRR pointer, the registered choice. Globally: the request register, the
previous grant, the charge capture register and the table-access response. Lab-min holds 20
queue shapers and deficits and 5 port shapers.

Assertions
----------

In ``ita_sch``: ``a_deq_has_pkt`` (no request for a queue without a packet left),
``a_deq_in_range``, ``a_not_twice``, ``a_work_conserving`` (a ready port means a request the
next cycle), ``a_gnt_ready`` (a grant only to a ready port), ``a_rsp_matches_req``,
``a_charge_in_busy`` (the dequeue response and the charge of a port fall inside its busy
window), per port ``a_charge_busy_count`` (the charge is applied with the busy counter at the
value that leaves one queue-stage cycle before the port is ready again) and
``a_decide_not_busy`` (no decision of a port while its response or charge is in flight), and
per port ``a_port_wait_bound`` (a ready port is decided within ``all_ports`` - 1 cycles; its
counters exist in simulation only). In ``ita_sch_qlevel``: ``a_req_hit_onehot``,
``a_req_hit_has_pkt``, ``a_sel_onehot``, ``a_sel_in_elig``, ``a_has_matches_sel``,
``a_charge_hit_onehot``. In ``ita_sch_dwrr``: ``a_dwrr_sel_onehot``, ``a_dwrr_sel_pos``,
``a_dwrr_chg_onehot``, ``a_charge_round_excl`` and ``a_ptr_update_excl`` (both only without a
recent configuration write, see `Hazards`_), per queue ``a_deficit_bounds`` (within
-``MAX_FRAME_B`` and the largest quantum). In ``ita_sch_shaper``: ``a_tokens_low`` (tokens never
below minus the largest charged length: no charge of a closed shaper), ``a_owed_once`` (no
charge in the cycle after a charge). In ``ita_sch_ta``: ``a_ta_rsp_single``,
``a_ta_rsp_after_req`` (a response only the cycle after a request of this unit, with its tag),
per queue ``a_weight_nonzero``. The common cells add theirs (``ita_credit_cnt``: no take
without credit, no return above the maximum; ``ita_rr_arb``: one-hot grant, grant only to a
requester, a grant whenever one requests).

Verification
------------

The scheduler's own testbench and the top-level DWRR, incast and shaper tests are written from
this chapter against an independent model, independently of the unit's RTL; their make targets print
their figures. What was run is listed in `What was run`_.

What was run
------------

On this release's RTL:

* Lint of the whole design, both tops: ``verilator --lint-only -Wall`` and ``slang``: no
  finding in this unit's files; ``verible-verilog-format --verify``: clean. ``make elab``
  (Yosys): both configurations pass.
* ``make test TB=top CFG=lab`` (this unit inside the switch, with the reset configuration
  except in the runs that program the scheduler), at the time of this release's RTL: passed
  ``model_parse``, ``random_unicast``, ``reset_traffic``, ``buffer_exhaust``,
  ``idle_latency``, ``table_writes``, ``interrupts``, ``reset_domains``, ``driver`` and
  ``shaper`` (``MEASURE shaper_queue_rate_error = 5 basis_points``, ``shaper_port_rate_error =
  1 basis_points``, against the 1 % tolerance of this chapter); failed ``routed``, ``edits``,
  ``counters`` (edited MPLS bytes), ``route_change`` (frames lost), ``mc_random`` (a queue
  manager assertion on the cell count of the CPU port's queue) and ``learning`` (aging), on
  checks outside this unit; ``route_change`` and ``mc_random`` fail the same way with the
  strict-priority-only scheduler of the last release in the same tree.
* Edge-switch, ``make test TB=top CFG=edge``, runs ``line_rate``, ``incast``, ``shaper`` and
  ``dwrr`` alone: ``line_rate`` and ``shaper`` fail on assertions of the prefix-match engine's
  RAM (first clock edge) and of the dispatcher's read contexts; ``line_rate`` fails the same
  way with the strict-priority-only scheduler. ``incast`` printed ``MEASURE
  incast_port0_idle_cycles = 0 tx_cycles`` and ``incast_lost_to_other_ports = 0 frames`` but
  fails on the same prefix-match assertion. ``dwrr`` (eight DWRR queues of port 1, weights 1
  to 13) printed ``MEASURE dwrr_max_share_error = 17 basis_points`` (target 2 %, 200 basis
  points) and fails on the same prefix-match assertion; on a loaded machine it needed more
  than the run script's default wall-clock limit of 900 s (646 s of simulation on a rerun with
  ``ITA_TEST_TIMEOUT=3600``).
* A development bench, not part of the repository and not a make target:
  this unit alone with a behavioural queue manager (occupancy counted as the queue manager
  chapter states, responses ``QM_DEQ_LAT`` cycles after each request) and dispatcher (two
  descriptor slots per port, 25 Gb/s frame times), both configurations: strict priority by
  default, a DWRR group of four (Lab-min) or eight (Edge-switch) queues with weights 1, 2, 3
  ... over 20,000 frames of 64 to 1,500 bytes (byte shares within 0.06 % of the weight shares),
  two queue shapers and a port shaper measured over 100,000 to 200,000 cycles (within 1 %), the
  strict-priority group above a DWRR group under a shaped top queue, the corner case of the
  chapter (the second frame waits for the tokens, then leaves), table errors, and a random run
  of configuration writes, pause and traffic under every assertion of the unit, ending empty.
  A copy of the unit with a busy window of one cycle fails ``a_charge_in_busy`` at once.
* Not run while the RTL was written: formal proofs of this unit (the common arbiter and credit counter
  have their own), coverage, timing of this unit (``make synth-unit UNIT=sch``; its wrapper
  needs the new dequeue-response input).

Known limitations
-----------------

* If software changes a queue's occupancy at the queue manager behind the scheduler's back
  (indirect writes of queue pointers while traffic runs), the in-flight correction no longer
  holds; the queue manager must keep ``i_q_pkts`` consistent with its own lists.
* A DWRR quantum smaller than the largest frame can need several consecutive round starts (one
  per cycle) before a queue of the group is positive again; the port has no DWRR choice in
  those cycles.
* A port is decided at most once per ``SCH_BUSY`` + 1 = 6 cycles (the busy window). This is
  below the dispatcher's limit of two frames per credit round trip and above the frame rate of
  a 25 Gb/s port; a faster port (one frame in fewer than 6 cycles) would need a shorter window.
* ``a_charge_round_excl`` and ``a_ptr_update_excl`` are not checked in the ``SCH_BUSY`` + 2
  cycles after a scheduler configuration write, where the chapter lets them fail (membership
  or shaper change under traffic; the fixed rule of `Hazards`_ applies there).
* The shaper tolerance bound assumes ``burst`` >= R x (N + 8); with a smaller burst the refills
  that arrive while a decision is pending can be lost at the cap and the measured rate falls
  below the programmed one by up to that share.
* Size: the unit's state is in flops (20 queue shapers, 20 deficits and 5 port shapers on
  Lab-min, each with one adder); a generic Yosys synthesis of the Lab-min unit
  (not a make target) counted about 23,000 cells, about 2,500 of them flip-flops.
