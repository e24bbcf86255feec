Egress scheduler (SCH)
======================

The egress scheduler decides, once per core cycle, which port and queue the queue manager
dequeues next. Top module ``ita_sch`` (``rtl/sch/``), parameter ``CFG``.

Files: ``ita_sch_pkg.sv`` (occupancy type, credit width, table layouts), ``ita_sch.sv``
(top: port stage, credits, table access), ``ita_sch_qlevel.sv`` (queue stage of one port,
instantiated per port), ``ita_sch_sp_group.sv`` (strict-priority group).

This release builds the port level in its final form and, at the queue level, the
strict-priority group of the final three-level scheduler. The queue shapers, the DWRR group
and the port shaper of the specification are not built yet; the queue stage and the port
stage are structured so that they take their place without a new pipeline stage (see `Queue
stage`_ and `Not built yet`_).

Function
--------

* **Ports.** ``all_ports(CFG)`` ports: the MAC ports ``0 .. NPORTS-1`` and the CPU port
  ``NPORTS`` (its frames leave on the CPU trap stream). A port is *ready* when

  - one of its queues holds a packet not yet dequeue-requested (after the in-flight
    correction below),
  - it holds a dequeue credit, and
  - its pause level is low (MAC ports; the CPU port has no pause).

  A ready port is *eligible* unless it was decided in the previous cycle. A round robin over
  the eligible ports (``ita_rr_arb``; the priority pointer moves past each port served) picks
  one port per cycle; the request ``deq_req_t`` {port, queue} goes to the queue manager from a
  register.
* **Work-conserving.** Whenever some port is eligible, a request leaves in that cycle's
  decision (asserted, ``a_work_conserving``), and an eligible port is decided within
  ``all_ports - 1`` cycles (asserted, ``a_port_wait_bound``). A port is never skipped for a
  reason other than no data, no credit, pause or the rule below. The rule "not twice in a
  row" costs nothing at line rate: a port needs one frame per 12.8 cycles at most (64-byte
  frames at 25 Gb/s), and a port that is the only one ready is served every other cycle.
* **Credits.** One credit is one frame slot of the port's descriptor FIFO in the dispatcher
  (``ita_pkg::PED_DESC_SLOTS`` = 2 per port). The scheduler starts with that many per port
  (``ita_credit_cnt``), takes one with each decision and gets one back with each
  ``i_credit_ret`` pulse (the dispatcher moved a descriptor from the slot into its read
  context). A read context walks its frame only with credits of the port's core-side egress
  FIFO, which the transmit side frees as the MAC takes the beats, so the slot credits are the
  end of the egress FIFO's credit chain: a port whose MAC stops (``tready`` low) stops
  reading, keeps its slots and receives no further dequeue. At most ``PED_DESC_SLOTS`` + 1
  frames of a port (FIFO slots plus the read context) are committed to the dispatcher before
  they are read. Sizing: `Credits sizing and line rate`_.
* **Pause.** ``i_pause[p]`` is the MAC's ``i_tx_pause`` level, synchronized into core_clk by
  the one two-flop synchronizer of the port (``ita_sync_2ff`` in the dispatcher's egress path,
  nowhere else). A paused port gets no new decision; frames already decided complete their
  walk in the dispatcher. Pause therefore acts at frame boundaries. At the MAC interface the
  dispatcher also holds the first beat of every frame while the pause level is high in the
  port clock (no crossing there), so no frame starts on the wire while pause is high, whatever
  was dequeued before it rose (see :doc:`ped`, "Pause").
* **Queue level (this release).** Strict priority over the port's queues: the highest queue
  index that holds a packet wins (queue ``NQUEUES-1`` has the highest priority, as traffic
  class 7 is the highest).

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
     - per global queue id (``port * NQUEUES + queue``): packets enqueued and not yet
       dequeue-requested, from the queue manager, a register updated the cycle after each
       enqueue and each dequeue request
   * - ``i_credit_ret``
     - in
     - ``[all_ports]``
     - one pulse per descriptor slot the dispatcher freed
   * - ``i_pause``
     - in
     - ``[all_ports]``
     - pause level in core_clk (from the dispatcher's synchronizers; CPU port 0)
   * - ``o_deq_req``
     - out
     - ``deq_req_t``
     - dequeue request, at most one per cycle, no ready, from a register
   * - ``i_ta_req``, ``o_ta_rsp``
     - in / out
     - ``ta_req_t``, ``ta_rsp_t``
     - table access (``TBL_SCH_PORT``, ``TBL_SCH_QUEUE``); ``o_ta_rsp`` is all zero between
       responses

``q_pkts_t`` is defined in ``ita_sch_pkg`` as ``logic [PD_W:0]`` (0 to ``MAX_PDS``), the
width of the queue manager's ``pd_cnt_t``.

Pipeline and latency
--------------------

Two stages, each ending in a register:

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
     - work
   * - t
     - queue stage (``ita_sch_qlevel``, per port)
     - per queue: ``i_q_pkts != 0`` and not (the request on the output this cycle is for the
       queue and ``i_q_pkts == 1``); strict-priority select over the port's queues (priority
       encoder of ``NQUEUES`` bits); register {has data, queue}
   * - t+1
     - port stage (``ita_sch``)
     - ready = has data and credit and not paused; eligible = ready and not decided in t;
       round robin over ``all_ports`` requesters (one-hot grant), select the granted port's
       queue, take its credit; register ``o_deq_req``
   * - t+2
     - output
     - ``o_deq_req`` valid to the queue manager

Latencies (core cycles, by construction):

* ``i_q_pkts`` becoming non-zero to ``o_deq_req``: **2** (port with a credit, not paused).
* Enqueue at the queue manager to ``o_deq_req``: **3** (the queue manager's status register
  adds 1); to the dequeue response: **5** (``QM_DEQ_LAT`` = 2).
* ``i_credit_ret`` pulse to a request that uses the credit: the counter changes on the edge
  after the pulse, the port stage uses it in the next cycle: **2** cycles from the pulse to
  ``o_deq_req``.
* ``i_pause`` change to its effect on the port stage: at once (``i_pause`` is the
  synchronizer's output register).
* Table access: response **1** cycle after the request pulse.

Idle-latency budget (architecture, "Latency budget at 625 MHz"): "enqueue and scheduler" 5
cycles, from the enqueue to the dequeue response at the dispatcher: 1 (queue manager status
register) + 2 (this unit) + 2 (``QM_DEQ_LAT``) = **5**, at the budget. The whole path's
figure, from the last word at the parser input to the first word into the egress FIFO, is
printed by ``make test TB=top`` (run ``idle_latency``).

Throughput: one decision per cycle over all ports. The deepest combinational paths: queue
stage, a 15-bit zero and one compare and a priority encoder over 8 queues; port stage, a
round robin over 9 requesters (a 9-bit carry chain) and a 9-to-1 select of a 3-bit queue
index. Neither has an adder of more than 9 bits.

Hazards
-------

**Dequeue in flight.** The queue manager counts a request from the cycle after it is on
``o_deq_req``. The queue stage in cycle t sees ``i_q_pkts`` that counts every request up to
cycle t-1 on the output; the request on the output in cycle t (decided in t-1) is corrected
for explicitly (a queue with one packet and that request is empty). The request being decided
in cycle t by the port stage is not known to the queue stage in t; its port is excluded from
the decision in t+1 (not twice in a row), and every other port's choice is unaffected because
a request only changes its own port's queues. Hence a request is only issued for a queue that
holds a packet not yet requested: ``a_deq_has_pkt`` checks exactly this, and the queue
manager's own assertion (no dequeue of an empty queue) checks it again. The dequeue latency
of the queue manager does not enter the correction: the status counts a request as soon as
it is made, not when it is answered.

**Enqueues** only raise a count; a queue that receives its first packet is seen one cycle
after the enqueue. The queue manager's same-cycle enqueue-dequeue bypass is therefore not
used by the scheduler.

**Credits.** A credit is taken in the cycle of the decision (the counter changes on the
edge), so the next cycle's decision sees it; the same port is excluded in that cycle anyway.

Credits sizing and line rate
----------------------------

.. list-table::
   :header-rows: 1

   * - credit
     - Edge-switch
     - Lab-min
     - round trip (core cycles)
   * - dequeue credits (descriptor slots) per port
     - 2
     - 2
     - at most 5 + (``all_ports`` - 1): 13 on Edge-switch, 9 on Lab-min

Round trip of a slot: the dispatcher loads a descriptor (cycle t, the slot is free), its
pulse is a register (t+1), the counter (t+2), the decision (t+2, after at most
``all_ports`` - 1 cycles of other ports), the request register (t+3), the queue manager's
response (t+5, loaded by an idle context in that cycle). Two slots give a port two frames per
round trip, 2 per 13 cycles on Edge-switch against one frame per 12.8 cycles that a 25 Gb/s
port takes with 64-byte frames, and a slot's frame is in the dispatcher long before the
frame ahead of it has left (the port holds that frame, up to 4 core words in its egress FIFO
and 32 beats in its transmit FIFO). A larger slot count would only commit more frames to a
port ahead of the scheduler (later reaction to pause and to the strict-priority order).
Lab-min: the core (128 bits at 625 MHz, 80 Gb/s) is below four 25 Gb/s ports, so the read
slot of the dispatcher, not these credits, limits its egress rate.

Queue stage
-----------

``ita_sch_qlevel`` is the place of the final queue level. Its structure is: the eligibility
vector of the port's queues (occupancy after the in-flight correction), then the group
stages, then the registered choice. Today the only group stage is ``ita_sch_sp_group``
(priority encoder) over the queues whose membership bit is set (all of them in this release).
The final scheduler adds, in the same stage:

* a per-queue shaper mask on the eligibility vector (token buckets updated by the decision
  of the port stage, one cycle later, which the "not twice in a row" rule already allows);
* the DWRR group as a second group stage over the non-members, with its deficit counters;
* the choice: the strict-priority group's when it has one, else the DWRR group's;
* at the port stage, a port shaper term in the ready condition.

TBL_SCH_QUEUE and TBL_SCH_PORT then become writable for membership, weights and rates.

RAMs
----

None. State is in flops: per port a credit counter (2 bits), the queue stage's registered
choice (4 bits) and its status vectors for table access (2 x ``NQUEUES`` bits); the output
request and the previous grant.

Tables
------

Both tables are read-only status in this release (a write returns ``err`` = 1; an index out
of range returns ``err`` = 1). 128-bit data, bit 0 first; the packed structs of
``ita_sch_pkg``. Response one cycle after the request.

``TBL_SCH_PORT`` (0x71), index = port (0 to ``NPORTS``, the CPU port last):

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 3:0
     - credits
     - free descriptor slots at the dispatcher (0 to ``PED_DESC_SLOTS``)
   * - 4
     - pause
     - the port's synchronized pause level
   * - 5
     - has_data
     - a queue of the port holds a packet not yet requested (queue stage register)
   * - 6
     - eligible
     - has_data and a credit and not paused
   * - 127:7
     - 0
     -

``TBL_SCH_QUEUE`` (0x70), index = global queue id:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 0
     - has_pkt
     - the queue holds a packet not yet requested, after the correction for the request in
       flight (queue stage register)
   * - 1
     - sp_member
     - the queue belongs to the strict-priority group (always 1 in this release)
   * - 2
     - selected
     - the queue is its port's current choice
   * - 127:3
     - 0
     -

The unit has no registers of its own in the register map.

Assertions
----------

In ``ita_sch``: ``a_deq_has_pkt`` (no request for a queue without a packet left),
``a_deq_in_range``, ``a_not_twice``, ``a_work_conserving`` (an eligible port means a request
the next cycle), ``a_gnt_eligible`` (a grant only with data, credit and no pause),
``a_last_gnt_onehot``, ``a_ta_rsp_single``, and per port ``a_port_wait_bound`` (an eligible
port is decided within ``all_ports`` - 1 cycles; its wait counters exist in simulation only,
under ``ifndef SYNTHESIS``). In ``ita_sch_qlevel``: ``a_req_hit_onehot``,
``a_req_hit_has_pkt``, ``a_sel_onehot``, ``a_sel_in_avail``, ``a_has_matches_sel``. The
common cells add theirs (``ita_credit_cnt``: no take without credit, no return above the
maximum; ``ita_rr_arb``: one-hot grant, grant only to a requester, a grant whenever one
requests).

What was run
------------

* Lint of the whole design, both tops: ``verilator --lint-only -Wall`` and ``slang``: no
  finding in this unit's files; ``verible-verilog-format --verify``: clean.
* ``make test TB=top`` (both configurations), which runs this unit inside the switch: the
  four runs pass on each. ``make test TB=top CFG=edge``: all 20,000 64-byte frames of
  ``line_rate`` and of ``line_rate_25g`` delivered with zero drops, but the target fails on a
  parser assertion at the first clock edge (reported to the parser's owner). ``make test
  TB=ped`` does not include this unit (its bench plays the scheduler).
* A development bench of the designer, not part of the repository and not a make target: the
  real queue manager, this unit and the dispatcher, with a behavioural buffer manager and
  AXI4-Stream monitors, both configurations: random traffic on every port and queue with
  random ``tready`` and pause, transmit disable, core and port resets under traffic, idle
  latency, 64-byte and largest-frame line rate on every Edge-switch port, and a
  strict-priority case (frames queued while the port is paused leave in priority order). A
  copy with the in-flight correction removed fails at once (``a_req_hit_has_pkt``).
* Not run: a testbench of this unit alone (none exists), formal proofs of this unit (the
  common arbiter and credit counter have their own), coverage.

Not built yet
-------------

* Queue shapers, the DWRR group and the port shaper (queue level: strict priority only), so
  the DWRR target of the requirements cannot be measured yet.
* The tables are status only; no scheduling configuration is writable yet.

Known limitations
-----------------

* If software changes a queue's occupancy at the queue manager behind the scheduler's back
  (indirect writes of queue pointers while traffic runs), the in-flight correction no longer
  holds; the queue manager must keep ``i_q_pkts`` consistent with its own lists (its queue
  table is read only in this release).
