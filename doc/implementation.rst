Implementation: unit synthesis and timing
=========================================

This chapter gives the setup timing of the core-clock units of the Edge-switch configuration,
each unit synthesized and timed alone on ASAP7 at the slow corner against the core clock of
the specification, 625 MHz (1,600 ps). It says how the figures were made, what they mean at
each flow step and what was not run. Every figure names the make target that measured it.

How the figures are made
------------------------

``make synth-unit UNIT=<unit> [UNIT_STEP=<step>]`` runs the stock OpenROAD flow on one unit,
``UNIT`` one of ``prs em rsv qm sch ing bm ped``, through flow step ``UNIT_STEP``
(``floorplan``, the default, ``place``, ``cts`` or ``grt``), under ``$(BUILD)/flow/unit``, and then
prints the figures with ``syn/unit/summary.sh``. The script fails when a report or a report
section is missing and when the worst slack is negative. The figures below were made with
this recipe's flow command and script, with ``JOBS=2``.

One flow configuration serves every unit (``syn/unit/config.mk``, ``UNIT`` selects the top):

* Top: ``syn/unit/ita_unit_<unit>.sv``, a wrapper without logic that instantiates the unit
  with ``CFG = ita_cfg_pkg::CFG_EDGE`` (the parser with its shipped register mask
  ``PRS_REG_MASK = 0x1FD``; the dispatcher with ``BM_RD_LAT`` from the buffer manager's
  package, as the top level connects it) and makes every unit port a port of the block.
* The same settings as the Edge-switch whole-design flow (``syn/edge/config.mk``): the slang
  front end (``SYNTH_HDL_FRONTEND = slang``, concurrent assertions ignored), the RAM map to
  the platform's macros for arrays above 4,096 bits, ``CORNER = WC`` (the slow libraries for
  synthesis and setup timing) with ``CORNERS = WC BC``, ``CORE_UTILIZATION = 40``,
  ``PLACE_DENSITY = 0.55``, ``MACRO_PLACE_HALO = 2 2``, no adder map file.
* ``SYNTH_ARGS = -noabc``: this leaves out only the generic ABC pass inside Yosys' ``synth``
  script. The flow's own ABC mapping onto the ASAP7 cells runs all the same, with its speed
  script and the delay target taken from the constraints (``-D 1600`` in every unit's
  synthesis log), so the netlist is mapped for delay.
* Constraints ``syn/unit/ita_unit.sdc``: the clocks of the whole-design constraints (core
  1,600 ps; for the aggregator and the dispatcher also the MAC port clocks, 2,560 ps, and the
  control clock, 5,000 ps), the domains asynchronous to each other; every data port, resets
  included, has an input or output delay of 20 percent of its domain's period against that
  domain's clock (MAC stream bits by port, the CPU streams and the control reset on the
  control clock, every other port on the core clock). A path from an input through logic to
  an output of a unit has 60 percent of the period. No timing exception.

What a step's figure means:

``floorplan``
   After synthesis and the floorplan's timing repair (gate sizing and pin swaps), before
   placement: cell delays with pin loads, no wire delay, ideal clocks. High-fanout nets are
   not yet buffered, so in a unit with RAM macros the nets to the macros' address, enable and
   write-data pins show slews of several nanoseconds: there the floorplan figure is not a
   timing result.
``place``
   After timing-driven global placement, buffering of long and high-fanout nets
   (``repair_design``) and detailed placement: wire delay estimated from placement, ideal
   clocks, no timing repair (the stock flow repairs setup first at clock-tree synthesis).
``cts``
   After clock-tree synthesis and the flow's ``repair_timing`` (setup, then hold at the fast
   corner): propagated clocks, wire delay from placement. A register's clock arrives 380 to
   440 ps after the clock port while input and output delays are taken against the port, so
   output paths here lose the insertion delay and input paths gain it; register-to-register
   figures are not affected.
``grt``
   After global routing and the flow's ``repair_design`` and ``repair_timing`` on it: wire
   delay from the global routes, propagated clocks. No detailed routing.

Results
-------

RTL: commit ec10f9a for every unit (EM, RSV and SCH were run from a copy of the work tree
taken before that commit; their files and the packages they read differ from the commit only
in comments). Slack in ps at the slow corner; TNS the total negative slack; cells after
synthesis (macros included); "path cells" the cells of the worst path after its start
register (buffers included). The record bits of the parser's boundary registers are named by field
(``t`` = tail slot, ``h`` = head slot of the stage record ``prs_rec_t``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Make target
     - Cells / flip-flops / macros
     - WNS / TNS / worst slack
     - Worst path (path cells)
   * - PRS
     - ``make synth-unit UNIT=prs``
     - 64,479 / 12,946 / 0
     - 0 / 0 / +326.9
     - ``g_bnd[6]`` ``t.nxt_r`` to ``g_bnd[7]`` ``t.nxt_r`` (26)
   * - PRS
     - ``make synth-unit UNIT=prs UNIT_STEP=place``
     - same
     - 0 / 0 / +118.8
     - ``g_bnd[5]`` ``t.nxt_r`` to ``g_bnd[6]`` ``h.nxt_type`` (20)
   * - PRS
     - ``make synth-unit UNIT=prs UNIT_STEP=cts``
     - same
     - 0 / 0 / +0.5
     - ``g_bnd[5]`` ``t.nxt_r`` to output ``o_rdy`` (19)
   * - PRS
     - ``make synth-unit UNIT=prs UNIT_STEP=grt``
     - same
     - 0 / 0 / +42.1
     - ``g_bnd[5]`` ``t.nxt_r`` to output ``o_rdy`` (19)
   * - EM
     - ``make synth-unit UNIT=em``
     - 76,202 / 3,520 / 640
     - not a timing result (-3,624, unbuffered macro nets)
     - ``r_vld_r`` to the read address of 128 macros (9)
   * - RSV
     - ``make synth-unit UNIT=rsv``
     - 11,394 / 2,368 / 32
     - 0 / 0 / +168.2
     - ``s1_vld_r`` to a table macro (6)
   * - RSV
     - ``make synth-unit UNIT=rsv UNIT_STEP=place``
     - same
     - 0 / 0 / +330.4
     - table read tile register to output ``o_lkp_learn`` (12)
   * - QM
     - ``make synth-unit UNIT=qm``
     - 141,751 / 6,121 / 768
     - not a timing result (-7,617, unbuffered macro nets)
     - free-list head (641 loads) to ``u_queues.head_r`` (6)
   * - BM
     - ``make synth-unit UNIT=bm``
     - 123,438 / 6,152 / 516
     - not a timing result (-1,668, unbuffered macro nets)
     - link RAM read-tile select to free-list head, through a 66-load net (15)
   * - SCH
     - ``make synth-unit UNIT=sch``
     - 1,968 / 236 / 0
     - 0 / 0 / +738.7
     - input ``i_ta_req`` to ``o_ta_rsp`` register (11)
   * - ING
     - ``make synth-unit UNIT=ing``
     - 175,893 / 19,095 / 324
     - 0 / 0 / +238.8 (core clock; MAC port clocks +902 or more, control clock +2,820)
     - ``g_port[5]`` packet FIFO read pointer to ``u_pick.s_lvl2_r`` (20)
   * - PED
     - ``make synth-unit UNIT=ped``
     - 268,147 / 51,894 / 0
     - 0 / 0 / +448.8
     - input ``i_deq_rsp`` to ``g_ctx[7].crem_r`` (17)

Per unit:

* Header parser (PRS), shipped register mask, commit ec10f9a: meets 625 MHz after placement
  (worst slack +118.8 ps, no failing endpoint), after clock-tree synthesis (+0.5 ps, on the
  output ``o_rdy``) and after global routing (+42.1 ps, the same output; no setup or hold
  violation before the step's timing repair, no routing overflow). It was not routed in
  detail. The worst register-to-register path at that step has +104 ps; this
  figure was read from the step's database with OpenROAD ``report_checks -from
  [all_registers] -to [all_registers]`` after ``make synth-unit UNIT=prs UNIT_STEP=cts``,
  not printed by the target. ``o_rdy`` comes 19 cells after a boundary register and also
  combinationally from ``i_rdy`` (arrival 896 ps with the 320 ps input delay); at the top it
  drives the aggregator's ``i_core_rdy``, so the budget of that path is set by the two units
  together, not by the 20 percent convention.
* Exact-match engine (EM): not timed. Its 640 macros (``fakeregfile_128x64``) take a
  687 x 687 um floorplan; macro placement did not finish in the 9 minutes that were left of
  the 20 given to a unit, so there is no placed figure. The floorplan figure is set by
  unbuffered nets: the copy-0 read address of each table drives 128 macros, the write index
  518 loads.
* Queue manager (QM) and buffer manager (BM): not timed, for the same reason as EM (768 and
  516 macros; placement not run). QM's descriptor RAM, link RAM and free list are 16,384
  words deep in tiles of 128 words; BM's packet buffer takes 256 ``fakeram7_256x256``.
* Action resolver (RSV): meets 625 MHz after placement, +330.4 ps.
* Egress scheduler (SCH): meets 625 MHz at the floorplan step, +738.7 ps (1,968 cells).
* Ingress aggregator (ING), core side: +238.8 ps at the floorplan step. Its 324 macros (the
  per-port packet FIFOs) have nets of few loads each; no path, to macros included, fails at
  this step, but it has no wire delay and the unit was not placed.
* Dispatcher (PED): +448.8 ps at the floorplan step (no macros, so no unbuffered macro nets;
  no wire delay); not placed.

What was not run
----------------

* Placement of EM, QM, BM, ING and PED; clock-tree synthesis and routing of every unit but
  the parser; detailed routing of any unit. The 20 minutes per unit did not allow them (EM
  stopped in macro placement after 9 minutes; ING and PED have 176,000 and 268,000 cells,
  against 64,000 for the parser, whose placement took 11 minutes).
* Placement of SCH: ``make synth-unit UNIT=sch UNIT_STEP=place`` fails at pin placement
  (1,405 ports on the perimeter of a die sized for 1,968 cells at 40 percent utilization:
  "Number of IO pins (1405) exceeds maximum number of available positions (1060)"). The
  shared configuration sizes every die by utilization; a pin-limited unit needs a larger
  die. Known issue.
* The control unit and the counter engine (both on the core clock) were not in this
  measurement.
* Hold timing and the fast corner are in the flow's reports (the clock-tree step repairs
  hold) but are not figures of this chapter.
* Whole-design runs: ``make synth`` (Edge-switch) and ``make pnr`` (Lab-min) are not covered
  here.
* A unit's figures hold for its ports under the 20 percent convention; paths that cross
  units combinationally (ready and credit signals) are timed only by a whole-design run,
  which was not made.
