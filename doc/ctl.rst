Control unit
============

The control unit (CTL, ``rtl/ctl``) is the block's AXI4-Lite control slave. It holds the
register file, the table-access engine through which every unit's tables are read and
written while traffic runs, the interrupt aggregation, the configuration outputs of the
pipeline and the free-running core timestamp. The register map is the chapter "Registers".

Function
--------

* AXI4-Lite slave in the control clock domain (``ctrl_clk``, 200 MHz): the write address,
  write data and read address channels are accepted independently and in any order; each
  has one holding register, and its ready is low while the register is full. A complete
  write (address and data) or a read becomes one register request. One request is in flight
  at a time; when a write and a read are both ready they alternate. B and R are held until
  the master takes them.
* The request crosses into the core clock domain (``core_clk``, 625 MHz) through
  ``ita_cdc_handshake`` and its answer crosses back through a second one.
* The register file in ``core_clk`` decodes the address, performs the access and answers.
  A write of TA_CTRL starts a table access and is answered when the access ends.
* Table-access engine: one ``ta_req_t`` pulse with a fresh tag to every unit; the matching
  ``ta_rsp_t`` (the OR of all units' responses, made at the top) ends the access, or the
  programmable timeout does (SLVERR); an answer with another tag is ignored.
* Interrupt aggregation: 32 sticky status bits set by event pulses, a mask, write-one-to-
  clear, per-unit views, a summary register and one level output ``o_irq`` in ``ctrl_clk``.
* Status and configuration: ``i_init_done`` (the AND of the units' init sweeps, made at the
  top) is STATUS.INIT_DONE and, at its rising edge, interrupt event 5. The per-port receive
  and transmit enables, maximum frame lengths and the router MAC address go to the units.
* Timestamp: a 64-bit count of core cycles; its low 32 bits are ``o_ts``.

Modules
-------

================= =========================================================================
Module            Function
================= =========================================================================
ita_ctl           top: front end, crossings, register file, engine, interrupts, timestamp
ita_ctl_axi       AXI4-Lite slave, request and answer in ``ctrl_clk``
ita_ctl_regs      register file and address decode in ``core_clk``
ita_ctl_ta        table-access engine
ita_ctl_irq       interrupt status, mask, pending, summary, level
ita_ctl_ts        64-bit timestamp
ita_regs_pkg      register map (addresses, fields, reset values)
ita_ctl_pkg       request and answer types of the crossing, register selection
================= =========================================================================

Interfaces
----------

=================== ====== ========= ====================================================
Signal              Dir    Domain    Description
=================== ====== ========= ====================================================
i_core_clk          in     core      core clock
i_core_rst_n        in     core      synchronous reset of the core domain (from the top's
                                     reset synchronizer)
i_ctrl_clk          in     ctrl      control clock
i_ctrl_rst_n        in     ctrl      synchronous reset of the control domain
i_axi_aw*/o_axi_aw* in/out ctrl      write address channel (AWADDR 16 bit, AWPROT unused)
i_axi_w*/o_axi_w*   in/out ctrl      write data channel (32 bit, WSTRB)
o_axi_b*/i_axi_b*   out/in ctrl      write response channel (OKAY or SLVERR)
i_axi_ar*/o_axi_ar* in/out ctrl      read address channel (ARPROT unused)
o_axi_r*/i_axi_r*   out/in ctrl      read data channel (OKAY or SLVERR)
o_irq               out    ctrl      interrupt, level, active high
o_ta_req            out    core      ``ta_req_t`` to every unit
i_ta_rsp            in     core      ``ta_rsp_t``, the OR of every unit's response
i_irq_evt[31:0]     in     core      interrupt event pulses (``irq_bit_e`` positions)
i_init_done         in     core      AND of the units' init-done outputs
o_rx_enable[P]      out    core      PORT_CTRL.RX_EN per MAC port (to ING)
o_max_len[P]        out    core      PORT_MAX_LEN per MAC port, ``len_t`` (to ING)
o_tx_enable[P]      out    core      PORT_CTRL.TX_EN per MAC port (to PED)
o_router_mac        out    core      committed router MAC address, ``mac_t`` (to RSV)
o_ts                out    core      timestamp bits 31:0, ``ts_t`` (to every unit)
=================== ====== ========= ====================================================

``P`` is CFG.NPORTS. The configuration outputs are registers (quasi-static); a unit in
another clock domain crosses them itself.

Pipeline and latency
--------------------

Register access, in order:

1. ``ctrl_clk``: channel handshakes into the holding registers; the request is registered
   the cycle after both AW and W (or AR) are held.
2. Request crossing: 3 to 4 core cycles after the source handshake.
3. ``core_clk``: request register, decode register, execute (read multiplexer or write),
   answer register; 3 core cycles from the crossing's pulse to the answer.
4. A TA_CTRL write waits in the register file for the table-access engine.
5. Answer crossing: 3 to 4 control cycles; B or R the cycle after.

A register read therefore takes about 4 control cycles and 7 to 9 core cycles end to end;
the source side of each synchronizer is ready for the next transfer 2 to 3 of its cycles
after the destination's pulse. The
register path serves one request at a time; the specification states no throughput for it.

Table access: the engine registers the request (one cycle after the TA_CTRL write executes),
and counts core cycles from the cycle of the request pulse. The answer is taken in the cycle
it appears on the response bus; the access then ends and the register file answers.

Timestamp: the low half is one 32-bit incrementer; the high half increments in the cycle in
which the low half wraps, from a flag registered one cycle earlier, so each stage holds one
32-bit add and the two halves are always consistent.

RAMs
----

None. The register file is flops (about 400 bits on Edge-switch).

Hazards and how they are resolved
---------------------------------

* Clock crossings: only the request and answer words (handshake synchronizers, data stable
  from capture to acknowledge), the interrupt level (two-flop synchronizer), the core reset
  (reset synchronizer, then a two-flop synchronizer: the front end's core-up level) and the
  control reset (reset synchronizer, then a two-flop synchronizer: the register file's
  request state) cross. No other signal does. A reset synchronizer's output asserts without
  a clock; the two flops make each level a register of its clock, so that every register it
  selects takes it at the same edge (else, at a core reset, the front end's busy flag could
  clear while B stays empty, a write without a response).
* One request at a time: the front end starts a request only when none is in flight, a write
  only while B is free and a read only while R is free, so an answer always has a place. The
  register file asserts that no request arrives while it is busy.
* A read during a TA_CTRL write: it waits in the front end's read holding register until the
  table access and its answer are through (bounded by TA_TIMEOUT).
* Late answers: every access has a new 16-bit tag (``TA_TAG_W`` of the interface package);
  an answer with another tag is ignored. A late answer could end a later access only if it
  came 65,536 accesses later; every access takes at least the register round trip (more than
  7 core cycles from one request pulse to the next), so that is more than 450,000 core
  cycles after its request, while every unit answers within the bound its chapter states
  (the longest, TBL_OBS_HIST under full load, 600 cycles on Edge-switch; the queue manager's
  chapter lists where its TBL_QM_PD wait is not bounded yet). Every unit stores
  the tag in the width of the package type or of ``TA_TAG_W``, so a change of the width
  reaches all of them.
* Events and W1C: an event in the same cycle as a W1C write of its bit leaves the bit set.
* Router MAC: the 48-bit address used by the pipeline changes in one cycle (at the write of
  ROUTER_MAC_HI), never half-written.
* Resets: either domain may be reset at any time. The crossing cells reset both sides when
  either resets, so a transfer in flight is dropped whole. The front end sees the core reset
  through its core-up level: while the core domain is seen in reset it answers every
  request at once with SLVERR, and a request in flight when the core reset arrives is
  answered with SLVERR. The synchronizers' control sides reset at the first or second
  control edge after the core reset asserts (their own reset synchronizers), the level falls
  at the second or third: an answer delivered before is the request's real answer, none can
  come after (asserted, ``a_rsp_core_up``), so every request gets exactly one response. The
  level rises at least one edge after the request synchronizer's control side leaves reset,
  so a request started while it is high always crosses.
* Control reset against the core side. The register file sees the control reset through a
  reset synchronizer and a two-flop synchronizer in ``core_clk`` (two or three core cycles
  after the assertion; the sequencer's execute state writes registers that only the core
  reset clears) and returns its request state (sequencer and answer register) to idle with
  it; its registers keep their values. A request that reaches it in the cycles before it sees
  the reset may still be executed; its answer is lost with the answer synchronizer, whose
  core side resets at the first or second edge. The front end, both
  synchronizers and the register file thus all forget a request from before the reset, and
  no answer of such a request can be taken as the answer of a later one. The reset is
  released in ``core_clk`` four or five core cycles after ``i_ctrl_rst_n`` rises, before a new
  request can cross (at least three control cycles plus the crossing; asserted,
  ``a_req_ctrl_up``). A table access that the reset
  interrupts is not stopped: the engine ends it (answer or timeout) and its outcome goes to
  TA_STATUS, TA_RDATA and, on a timeout, the interrupt status; nobody is answered for it.
  Other requests are served meanwhile. A TA_CTRL write that arrives while that access is
  still open writes TA_CTRL and waits (state ``ST_TA_HOLD``) until the engine is idle, at
  most the remaining TA_TIMEOUT cycles, then starts its own access.
* Power-up: every control register has a synchronous reset; the request, decode and data
  holding registers are datapath registers loaded before use.

Registers and tables served
---------------------------

All registers of the chapter "Registers". CTL owns no table; it is the master of the
table-access bus.

Assertions
----------

Concurrent assertions at the end of each module:

* ``ita_ctl_axi``: B and R stay valid and stable until taken; the master keeps AW, W and AR
  valid and stable until taken (an environment check); one request starts at a time; a
  request is presented only while one is in flight; an answer arrives only while the core
  domain is seen up (``a_rsp_core_up``), only for the request in flight, and finds its
  response channel free.
* ``ita_ctl_regs``: a request arrives only while the control domain is seen up
  (``a_req_ctrl_up``) and only while idle; a table-access end only while waiting
  for one or for an access left by a control reset; a TA_CTRL write waits in ``ST_TA_HOLD``
  only behind such an access; the engine is started only while idle; PORT_MAX_LEN never
  holds more than CFG.MAX_FRAME_B; the port index of a decoded per-port access is in range.
* ``ita_ctl_ta``: a start only while idle; the request is a one-cycle pulse, only during an
  access; an access ends once; a response with one tag lasts one cycle. Answers with
  different tags may come in consecutive cycles (the bus is the OR of the units, and a late
  answer of an access that timed out can precede the awaited one), so the response rule is
  checked per tag: a unit that holds its answer for two cycles, or two units answering one
  request in consecutive cycles, fail it.
* ``ita_ctl_irq``: a set status bit stays set unless cleared by a write; an event always sets
  its bit.
* ``ita_ctl_ts``: the wrap flag is in step with the low half.
* ``ita_ctl``: a table-access request leaves only during an access.

Known limitations
-----------------

* The register path serves one AXI request at a time; a read waits behind a pending table
  access (up to TA_TIMEOUT core cycles plus the crossings).
* AWPROT and ARPROT are not checked; address bits 1:0 are ignored.
* TA_TIMEOUT is 24 bits (at most 16.7 M core cycles, about 27 ms).
* TS_HI returns the value captured by the last TS_LO read, not the running counter.
* The engine relies on only the owning unit driving the response bus (the top ORs them); it
  cannot detect two units answering in the same cycle, nor an answer with the same tag
  repeated after an idle cycle.
* Tags are 16 bits: a late answer 65,536 accesses back would carry the tag of the current
  access; no unit's answer is that late (see "Hazards"). A unit that never answers an access
  at all only costs that access its timeout.

What was run
------------

* Verilator 5.052 ``--lint-only -Wall`` with ``lint/verilator.vlt`` and slang on ``ita_ctl``
  for CFG_EDGE and CFG_LAB (through a local wrapper for CFG_LAB): clean.
* Yosys ``read_slang --ignore-assertions``, ``hierarchy``, ``proc``, latch check, ``flatten``,
  ``check -assert`` for both configurations: clean. Without ``--ignore-assertions``,
  ``read_slang`` of this Yosys rejects every concurrent assertion with an implication or a
  ``disable iff`` (the common cells' included).
* A development bench of CTL (outside the project, not in the test suite), both
  configurations, several seeds, random initial state: the register checks listed at the end
  of the chapter "Registers", an event in the same cycle as the W1C write of its bit,
  concurrent read during a table access, and core resets during and between accesses. It
  passed. Of four faults planted one at a time in copies of the RTL (deliberate test faults:
  clear winning over an event, the tag check removed, write strobes ignored, writes always
  before reads in the arbitration) it found the first three; the fourth changes only the
  order of a simultaneous write and read, which the bench does not observe.
* After the per-tag response rule and the request-state reset by the control reset: the
  project's unit test of CTL (``make test TB=ctl``, written by another engineer from the
  specification), both configurations, runs regs, ta, irq, axi, ts, random, random2, reset,
  reset_random, ta_b2b (answers with other tags in the cycles right before the awaited one)
  and reset_ctrl_ta (a control reset while a TA_CTRL write waits): 22 of 22 pass. Lint
  (Verilator ``-Wall``, slang, both whole-design tops; Verible format) and the Yosys
  structural script of ``make elab`` on ``ita_ctl`` alone, both configurations: clean.
* Variants of that bench (outside the project, not in the test suite), Lab-min: a TA_CTRL
  write issued right after a control reset while the interrupted access is still open
  (answered OKAY; its request leaves two cycles after the old access ends, with the next
  tag); a responder that holds its answer for two cycles, with and without back-to-back
  answers of other tags: ``a_rsp_pulse`` fails in both.
* After the core and control resets' levels through two-flop synchronizers (this revision;
  the front end's ``i_core_up`` and the register file's ``i_ctrl_up`` are registers of their
  clocks): ``make test TB=ctl``, both configurations, its 13 runs each (those above and
  ``ta_hold``, ``ta_hold2``): 26 of 26 pass; ``make test TB=top CFG=lab``, runs
  ``reset_domains``, ``reset_traffic``, ``interrupts``, ``table_writes``, and
  ``reset_domains`` on the Edge-switch: the five pass; ``make lint`` and ``make elab``: clean.
  A cycle-based simulation takes a reset at one edge in every register, so no run could show
  the hazard itself; the runs show that the two or three cycles of the synchronizers keep every
  response (SLVERR at a core reset) and the request-state reset.
* Not run: formal proofs, coverage, synthesis and timing.
