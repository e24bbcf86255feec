Implementation: synthesis, timing and layout
=============================================

This chapter gives what the ASAP7 flow makes of the design: the whole Edge-switch through
synthesis with its per-unit table and its timing at the slow corner, the per-unit table of
Lab-min, the units timed alone in the Edge-switch configuration, and the unit-by-unit layout
of Lab-min. It says how each figure was made, what it means and what was not run. Every
figure names the make target that measured it. Targets are the requirements' figures: the
core clock of 625 MHz (1,600 ps) at the slow corner, and for the layout of Lab-min every net
routed, no router DRC violation and no negative setup or hold slack at the slow and fast
corners; 40,000 cells is the size past which the requirements let Lab-min be laid out unit by
unit, and the size aimed at for each unit.

How the figures are made
------------------------

``make synth``
   The stock OpenROAD flow synthesizes the Edge-switch top ``ita_esw_edge``
   (``syn/edge/config.mk``) with each unit kept as its own module (``syn/keep_units.tcl``
   marks the top module of every unit). Inside a unit the synthesis is hierarchical
   (``SYNTH_HIERARCHICAL = 1``, ``SYNTH_MINIMUM_KEEP_SIZE = 10000``): a submodule that the
   flow estimates at more than 10,000 gates of its own stays a module of its own, a smaller
   one is flattened into its parent. The reason is run time: with every unit flattened
   whole, the largest units (120,000 to 270,000 cells) go through every pass, ABC included,
   as single netlists, and that synthesis took 2 hours 42 minutes. Logic is then not
   optimized across the kept boundaries; none is left out. How much time this saves is not
   measured: no run with these settings has finished (Edge-switch section).
   ``syn/unit_table.sh`` then prints
   the per-unit table from the flow's Yosys statistics: cells (RAM macros included),
   flip-flops, RAM macros and cell area, a kept submodule counted in the unit whose instance
   it lies below; "top" is the logic of the top levels outside the units (reset
   synchronizers, response gathering). It fails when a unit's module or a figure is missing,
   or when the units and the top do not add up to the design's total. ``syn/synth_sta.tcl``
   (OpenSTA) then times the synthesized netlist, with its hierarchy, against
   ``syn/ita_esw.sdc`` at the slow corner and writes ``timing.rpt`` (WNS, TNS, worst slack,
   the worst paths of each clock), ``cross.rpt`` (the paths whose logic lies in more than
   one unit, and the named crossings) and ``summary.txt`` under ``$(BUILD)/flow/edge/sta``.
   The target fails on a missing report and on a negative worst slack.
``make synth-lab``
   The same synthesis, per-unit table and timing report for Lab-min (``syn/lab/config.mk``;
   the timing step alone is ``make synth-lab-sta``, reports under ``$(BUILD)/flow/lab/sta``);
   the target fails when a unit is past 40,000 cells, after the timing step.
``make synth-unit UNIT=<unit> [UNIT_STEP=<step>] [ITA_CFG=lab]``
   One unit alone in the Edge-switch configuration, or in Lab-min with ``ITA_CFG=lab``
   (``syn/unit/config.mk``, top ``syn/unit/ita_unit_<unit>.sv``, constraints
   ``syn/unit/ita_unit.sdc``; units ``prs em lpm rsv qm sch ing bm ped obs mcr ctl``) through
   flow step ``UNIT_STEP`` (``synth``, ``floorplan``, the default, ``place``, ``cts`` or
   ``grt``), then ``syn/unit/summary.sh``. After ``synth`` it prints the synthesis figures
   (cells with RAM macros, flip-flops, macros, area in um2; no timing at that step) and fails
   on a missing statistics report; after the other steps it prints the setup figures and
   fails on a missing report or section and on a negative worst slack.
``make pnr [PNR_UNITS=<units>]``
   The unit-by-unit layout of Lab-min: the same settings and constraints as ``synth-unit``,
   with ``ITA_CFG = lab`` (the wrapper's parameter ``LAB`` selects ``CFG_LAB``), for each unit
   of ``PNR_UNITS`` (default all eight) through the stock flow's detailed routing and final
   report, then ``syn/unit/pnr_check.tcl`` on the final database: the detailed router's DRC
   count, every signal net with a routed wire, and the worst setup and hold slack at each of
   the corners ``WC`` (slow) and ``BC`` (fast), with propagated clocks and the parasitics the
   final report extracted. The target fails on any violation and on a missing file or figure.

What a step's figure means:

after synthesis (``make synth``)
   Cell delays with pin loads, no wire delay, ideal clocks and no buffering: a net with many
   loads has the slew of one gate driving every pin. The reset trees are not timed in this
   report (paths from a reset input or from a register whose name holds ``rst``); every path
   line gives the largest fanout on its path, so that an unbuffered net can be told.
``floorplan``
   After synthesis and the floorplan's timing repair (gate sizing and pin swaps), before
   placement; high-fanout nets are not yet buffered, so the nets to the RAM macros' pins show
   slews of several nanoseconds: there the floorplan figure is not a timing result.
``place``
   After timing-driven global placement, buffering of long and high-fanout nets and detailed
   placement: wire delay estimated from placement, ideal clocks, no timing repair.
``cts``, ``grt``
   After clock-tree synthesis and the flow's setup and hold repair, and after global routing
   with its repair: propagated clocks. No detailed routing.
``pnr``
   After detailed routing and the final report: extracted parasitics, propagated clocks,
   both corners.

Settings shared by every run
----------------------------

* Slang front end (concurrent assertions ignored), ``SYNTH_ARGS = -noabc`` (this leaves out
  only the generic ABC pass inside Yosys' ``synth`` script; the flow's ABC mapping onto the
  ASAP7 cells runs with its speed script and the delay target of the constraints).
* The RAM map of :doc:`integration` (RAMs): arrays above 4,096 bits in macros, smaller ones of
  at least 16 words in register-file macros where these are smaller than flops, narrow arrays
  packed into wide macro words through the write mask.
* ``CORNER = WC`` (slow libraries for synthesis and setup), ``CORNERS = WC BC``,
  ``CORE_UTILIZATION = 40``, ``PLACE_DENSITY = 0.55``, ``MACRO_PLACE_HALO = 2 2``, no adder
  map file.
* Constraints: the clocks of the specification, asynchronous to each other; every data port
  with an input or output delay of 20 percent of its domain's period (a path from an input
  through logic to an output of a unit has 60 percent of the period; in a unit alone the
  control unit's register bus and ``o_irq`` belong to the control clock); the clock-domain
  crossings as :doc:`integration` gives them (maximum delay, data path only, on the
  synchronizer inputs, the handshake data and the flop storage of the gray-pointer FIFOs;
  false path to the reset synchronizers' asynchronous pins), each exception with its reason
  in the SDC. No other exception.
* Die size of a unit: ``syn/unit/floorplan_pins.tcl`` (before the floorplan) sizes the core of
  a unit whose ports need more edge than the utilization target gives: the pins may take at
  most half of the pin positions of the four edges (one every second track of the pin
  layers), and the utilization is lowered to fit that core.

Lab-min per unit
----------------

``make synth-lab`` (RTL: commit 9a380cd with the work tree of the parser and the RAM map as
this chapter describes them and the other units as they stood in the work tree at that
time; the prefix engine and the replicator are in the top level). Cells after synthesis,
RAM macros included; area in um2 (cells and macros, no halo).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Area
   * - CTL
     - 6,381
     - 1,316
     - 0
     - 946.7
   * - ING
     - 47,911
     - 6,670
     - 25
     - 12,364.0
   * - PRS
     - 32,887
     - 7,505
     - 0
     - 5,061.9
   * - RSV
     - 15,889
     - 3,891
     - 1
     - 2,698.7
   * - EM
     - 59,495
     - 8,472
     - 0
     - 7,706.5
   * - BM
     - 28,706
     - 4,445
     - 17
     - 16,641.3
   * - QM
     - 17,316
     - 2,073
     - 12
     - 5,474.6
   * - SCH
     - 26,829
     - 2,497
     - 0
     - 3,346.3
   * - PED
     - 103,541
     - 19,637
     - 40
     - 25,548.1
   * - OBS
     - 131,933
     - 20,797
     - 53
     - 22,896.4
   * - LPM
     - 3,632
     - 551
     - 23
     - 8,085.4
   * - MCR
     - 8,810
     - 2,133
     - 1
     - 1,464.9
   * - top
     - 483
     - 20
     - 0
     - 53.6
   * - all
     - 483,813
     - 80,007
     - 172
     - 112,288.5

Against the aim of 40,000 cells per unit: CTL, PRS, RSV, BM, QM, SCH, LPM and MCR are within
it; ING (47,911), EM (59,495), PED (103,541) and OBS (131,933) are past it. ``make
synth-lab`` fails for that reason. ``make synth-lab`` was not run again after the changes of
"Lab-min units alone" below (OBS 117,180 and ING 39,914 cells there, each unit alone). What
makes them large, read from the netlist (flip-flops by register):

* ING: the event FIFOs of the five sources in flops (16 words of 17 to 20 bits; 1,408
  flip-flops with their write and read multiplexers), the row prefetch registers (640), the
  frame writers' row assembly (640) and the drop-event counters of ``ita_ing_evt`` (560). The
  event FIFOs are below the size where a register-file tile is smaller than flops; the
  remaining cells are the packer's and row reader's word multiplexers. The event FIFOs and
  the drop-event counters are reduced in "Lab-min units alone" below.
* EM: the four ways of both hash tables in both lookup copies are 16 arrays of 8 words of 76
  bits in flops (4,864 flip-flops, 1,216 read-register bits); 8 words are below the smallest
  register-file tile (32 words).
* PED: the egress FIFOs (``ita_sync_fifo`` of 8 words of 137 bits per port: 5,400
  flip-flops), the next-hop tables in flops (16 x 97 and 16 x 70), the descriptor FIFOs of
  the read contexts (2 x 267 per port) and the editor's plan and snapshot registers.
* OBS: the counter banks' RAMs of 5 and 8 words of 128 bits in flops and four 128-bit pipeline
  registers per bank (``base2_r``, ``last_r``, ``o_acc_data``, ``snp_fwd_data_r``: 5,888
  flip-flops); reduced in "Lab-min units alone" below.

The parser came to its size by leaving out, where the core word is narrower than the headers
need, the stage branches that finish a header for the packet that starts in the word (the
position analysis of :doc:`prs`: in a 16-byte word no header after the Ethernet
header can be complete in its packet's first word). Its fields then stay constant in the head
slot of every later boundary register and synthesis removes them: 43,104 cells and 9,462
flip-flops before, 33,461 and 7,500 after (``make synth-unit UNIT=prs ITA_CFG=lab
UNIT_STEP=synth``, which stops after synthesis with "summary: unknown stage synth"; the
figures are the flow's synthesis statistics). An assertion in each stage checks that the
branch left out would have changed nothing; the parser bench passes with it in both
configurations (``make test TB=prs``, eight runs each).

Lab-min units alone, ``make synth-unit UNIT=<unit> UNIT_STEP=synth ITA_CFG=lab``
----------------------------------------------------------------------------------

Each unit alone in Lab-min through the flow's synthesis, with the settings of the Lab-min
table and the unit's own constraints (the figures are the flow's synthesis statistics as
``syn/unit/summary.sh`` prints them). "Before" is commit 0d29575 (with the top level's
trace-bus declaration of the work tree, no change of these units); "after" is the same
with the changes below and no other (the packet tracer and the capture buffer, added to
the aggregator and the observability unit in the work tree at the same time, are in
neither). Cells with RAM macros; area in um2 (cells and macros, no halo).

.. list-table::
   :header-rows: 1

   * - Unit
     - Before: cells / flip-flops / macros / area
     - After: cells / flip-flops / macros / area
   * - OBS
     - 131,663 / 20,797 / 53 / 22,858.4
     - 117,180 / 17,917 / 53 / 20,709.2
   * - ING
     - 47,008 / 6,670 / 25 / 12,293.0
     - 39,914 / 5,837 / 25 / 11,390.7

The changes (no function and no throughput left out):

* Observability unit, counter bank (``ita_obs_cnt_bank``): a snapshot access reads the
  snapshot RAM in its own S3 instead of S2. Every operation ahead of it has then written,
  and it writes no snapshot word itself, so nothing is forwarded: the 128-bit forwarding
  register of each bank (``snp_fwd_data_r``, 1,472 flip-flops over the twelve banks of
  Lab-min) and its multiplexer are gone, and the access result comes from the RAM's read
  register in the done cycle. The access latency is unchanged (4 cycles from issue to done).
* Observability unit, maintenance bank: it keeps only the packet count, as the histogram bank
  does (``ita_obs_pkg::bank_has_bytes``). Its events carry no bytes and its byte counts read
  zero before and after; its counter and snapshot RAMs (8 words, in flops) are 64 bits wide
  instead of 128, and the byte half of its pipeline is gone.
* Aggregator, drop-event counting (``ita_ing_evt``): a source's event goes to one of its four
  counting slots, so each source has one adder after a select of that slot instead of one
  adder per slot; the slots are as wide as their bound needs (NSLOT events: 5 packet bits
  and 19 byte bits in Lab-min, instead of the bulk event's 7 and 21).
* Aggregator, drop event FIFOs: 8 entries instead of 16 (``ita_ing_pkg::EVT_AW``). The bound
  of the specification (chapter "Observability unit", event path) is 7 entries in use, so the
  margin is one entry; the aggregator bench's storm of one-beat runts (``make test TB=ing``,
  run ``tbl``) loses no event with 8 entries.

Tests after the changes: ``make test TB=obs`` (38 runs over both configurations), ``make
test TB=ing`` (22 runs) and the Lab-min top-level runs ``random_unicast``, ``counters`` and
``learning`` pass (run on the work tree as it stood at the end of this work, with the tracer
and capture-buffer changes of the same time). A copy of the counter bank with the snapshot
read moved back to S2 without forwarding (a deliberate test fault) passes both Lab-min
snapshot runs of the observability bench: the new read's ordering is shown by reasoning
(chapter "Observability unit", hazards), not by a test.

What remains large, from the after runs' netlists (flip-flops by register):

* OBS (117,180 cells, about three times the aim): the deferred-event stores of the twelve
  banks in flops (2,436 flip-flops), the counter and snapshot RAMs of the banks of 5 and 8
  words in flops (1,792 flip-flops each), three 128-bit registers per bank (``base2_r``,
  ``last_r``, ``done_data_r``: 1,408 flip-flops each) and the stage registers of the 64-bit
  adds in two 32-bit halves. Twelve banks, one per event class, each count one event per
  cycle with their own four-stage pipeline. The one further sharing looked at, the result
  register with the last-write register, saves nothing: a snapshot read of a still flagged
  entry then needs a 128-bit register of its own for the snapshot value.
* ING (39,914 cells, 86 within the aim in this run): the row prefetch registers (640
  flip-flops), the frame writers' row assembly (640), the event FIFOs (704, now 8 entries of
  17 used bits; 1,408 before), the counting slots (480; 560 before) and the packer's and row
  reader's word registers.
  The tracer tap being added to the aggregator in the work tree is not in this figure; with
  it (the same target on a copy of the work tree with these changes and the tracer as it
  stood then, the wrapper bringing out the tap) the aggregator is 41,354 cells, 6,192
  flip-flops, 25 macros, 11,620.7 um2: past the aim again, by 1,354 cells.
* EM (not changed; 59,495 cells in the Lab-min table): the 16 arrays of 8 words of 76 bits
  of the two hash tables' two lookup copies are in flops, below the register-file tiles'
  depth (the RAM map takes tiles from 16 words on). In flops the two copies of a way share
  their storage (4,864 flip-flops) but each copy has its own read multiplexer and 76-bit
  read register (1,216 flip-flops). A synthesis of EM with its hierarchy kept, run outside
  the make targets, puts most of its cells in these RAM wrappers. Register-file tiles (32
  words, 8 used) would take far fewer cells, and less area counted without halo, but more
  area than the flops once their placement halo is counted, as the RAM map counts it; they
  are not used, and EM stays past 40,000 cells.

Lab-min whole-design timing after synthesis
-------------------------------------------

``make synth-lab-sta`` (the timing step of ``make synth-lab``, on the netlist of the table
above; OpenSTA, slow corner, ``syn/ita_esw.sdc``, reset trees not timed, no wire delay, no
buffering): worst slack +229.2 ps, no failing endpoint. Of the worst path to each of the
12,162 endpoints searched (the worst 5,000 of each clock), 3,814 have logic in more than one
unit; their worst slack per chain of units:

.. list-table::
   :header-rows: 1

   * - Units (logic in order)
     - Paths
     - Worst slack
     - Worst path
   * - RSV, EM
     - 17
     - +229.2 ps
     - RSV ``s2_vld_r`` to EM ``g_tbl[0].u_table.h_r`` (the lookup request into the
       bucket hash)
   * - OBS, top, ING
     - 241
     - +302.3 ps
     - OBS ``sweep_r`` through the top's init-done gathering to ING's status FIFO read
       pointers
   * - BM, OBS
     - 3,556
     - +333.8 ps
     - BM ``u_enq.o_evt_drop`` (event bus) to OBS ``g_bank[5].u_bank.sdef_r``

The parser's ready into the aggregator, timed alone (``report_checks -through`` the parser's
``o_rdy``): from ING's core-bus output register through 7 cells of PRS (the start-of-frame
credit check) and 8 cells of ING (its output slice) to ING's output register, arrival
729.4 ps, slack +862.1 ps. These are figures before placement and buffering. No register
was added on these paths in this release: none of them fails in this run, and the
Edge-switch figures, with the wider words, are not measured (below).

Lab-min layout, ``make pnr``
----------------------------

The parser (``make pnr PNR_UNITS=prs``; RTL as in the Lab-min table) is the first unit laid
out. Figures of its steps, each from the flow's report of the step (``syn/unit/summary.sh``
on the ``pnr`` work folder), slow corner:

.. list-table::
   :header-rows: 1

   * - Step
     - WNS / TNS / worst slack (ps)
     - Worst path (path cells)
   * - floorplan
     - 0 / 0 / +500.5
     - input ``i_ctl`` (start-of-frame metadata) to ``g_bnd[0]`` ``t.nxt_type`` (17)
   * - place
     - 0 / 0 / +198.0
     - input ``i_res_hold`` to the result stage's pending register (11): the hold fans out
       to the enables of every boundary register
   * - cts
     - 0 / 0 / +246.9
     - ``g_bnd[6]`` ``t.nxt_r`` to ``g_bnd[7]`` ``t.nxt_type`` (21)
   * - grt
     - 0 / 0 / +193.6
     - ``g_bnd[6]`` ``t.nxt_r`` to ``g_bnd[7]`` ``t.nxt_type`` (21)

Die: 1,138 ports, not pin-limited (``floorplan_pins``: core side 113.2 um for the utilization
target, 54.6 um for the pins). Hold after the clock-tree step's repair (no hold violation
found to repair): worst +40.6 ps at the fast corner; after global routing +40.2 ps. Global
routing: no overflow on any layer (12.7 percent of the routing resources used).
A copy of ``syn/unit/pnr_check.tcl`` pointed at the clock-tree database, with parasitics
estimated from placement (a check of the script, not a sign-off figure), gives setup +246.9 ps (slow) and +730.9 ps (fast), hold +41.5 ps (slow) and
+40.6 ps (fast), and fails as it must there: no router DRC report, 32,344 signal nets without
wires.

Detailed routing was started and did not finish in the time of this run (it was stopped in
the router's pin access), so the parser has no routed figure yet: no router DRC count, no
sign-off check and no ``make pnr`` pass. This is a miss of this release; its best figures are
those of global routing above (setup +193.6 ps at the slow corner, hold +40.2 ps at the fast
corner, no overflow).

A second run of ``make pnr PNR_UNITS=prs`` (commit fbe6448; the parser, the common cells and
the parse-result types are the same in the release) on a machine shared with the release's
other builds (load average 17 to 38 on 8 cores, 3 threads for the flow) took synthesis to
global routing in 65 minutes and global routing in 46, and passed the router's pin access.
Its first pass of detailed routing (1 hour) ended with 9,566 violations; the second pass had
brought them to 4,950 at 60 percent when the run was stopped, after 2 hours 30 minutes of
detailed routing, to free the machine for the release's test run. The parser still has no
routed figure, DRC count or sign-off check; its best figures remain those of global routing.


Units alone, Edge-switch configuration (commit ec10f9a)
--------------------------------------------------------

These figures were made before the RAM map and the clock-domain constraints of this chapter
(clock groups then cut every path between clocks), with the same targets. RTL: commit ec10f9a
for every unit (EM, RSV and SCH were run from a copy of the work tree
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

Edge-switch
-----------

Whole design, ``make synth``
   The run of this release (RTL: commit 9a380cd with the work tree as it stood at its start,
   before the RAM map's register-file branch, the parser change and the clock-domain rules of
   this chapter; the prefix engine and the replicator were not yet in the top level) finished
   synthesis after 2 hours 42 minutes. Its per-unit table (``syn/unit_table.sh`` on the
   run's statistics; cells with RAM macros, area in um2 with the macros):

   .. list-table::
      :header-rows: 1

      * - Unit
        - Cells
        - Flip-flops
        - Macros
        - Area
      * - CTL
        - 6,535
        - 1,357
        - 0
        - 970.0
      * - ING
        - 177,777
        - 19,095
        - 324
        - 110,355.1
      * - PRS
        - 64,225
        - 12,949
        - 0
        - 9,595.3
      * - RSV
        - 11,514
        - 2,368
        - 32
        - 10,475.6
      * - EM
        - 77,017
        - 3,592
        - 640
        - 184,062.3
      * - BM
        - 123,143
        - 6,205
        - 517
        - 788,286.1
      * - QM
        - 145,188
        - 6,149
        - 896
        - 261,067.6
      * - SCH
        - 1,915
        - 236
        - 0
        - 243.0
      * - PED
        - 269,168
        - 51,894
        - 0
        - 37,356.2
      * - OBS
        - 109,113
        - 20,453
        - 6
        - 17,327.8
      * - top
        - 344
        - 36
        - 0
        - 44.8
      * - all
        - 985,939
        - 124,334
        - 2,415
        - 1,419,783.9

   The run was stopped while the flow read the netlist into its database, before the timing
   step: there is no whole-design timing report of the Edge-switch yet, and the paths that
   cross units are measured in Lab-min only (above). The macro counts are those of the
   earlier RAM map (EM 640, QM 896, BM 517); the register-file packing of this chapter is
   not in this run.

Whole design, ``make synth``, hierarchical synthesis
   RTL: commit 0d29575 with the work tree's trace-bus declaration in the switch top; the
   settings of ``syn/edge/config.mk`` as this chapter gives them (hierarchical synthesis inside
   the units). Run on a copy of the work tree, on a machine shared with other builds (load
   average about 30 on 8 cores).

   * The flow stops after the coarse passes (25 minutes) at its memory check: the
     dispatcher's editor holds a register array ``prev_r`` of 9 entries of 512 bits
     (``ita_ped_edit``, 4,608 bits) that Yosys infers as a memory, above the flow's limit of
     4,096 bits for a memory in flops (``SYNTH_MEMORY_MAX_BITS``) and above the size from
     which the RAM map puts arrays in macros. ``make synth`` fails there on this commit (Lab-min,
     5 x 128 bits, is not affected). Corrected later in this release: the editor's previous
     words (``prev_r``, ``prev2_r``) are packed arrays of flops, which Yosys does not infer as
     a memory; ``make synth`` has not been rerun since.
   * To go on, the run was repeated with ``SYNTH_MEMORY_MAX_BITS=4608`` on the command line
     (not in the settings, so ``make synth`` keeps failing on the array). It passed the memory
     check and the fine passes and entered the flow's ABC mapping onto the ASAP7 cells after
     88 minutes, of which 60 were spent paused while the unit runs of "Lab-min units alone"
     ran (one flow run at a time on the shared machine); the first module that ABC mapped was
     the buffer manager's. It was stopped in that ABC step (about 2 hours 10 minutes after its
     start, the buffer manager's mapping not finished) to free the machine for the release's
     test run: no per-unit table and no timing report from it, and the Edge-switch still has
     no whole-design timing report. The run time of the flattened synthesis and of this one cannot be compared
     from these runs (machine load, pauses).

Parser and aggregator placed, ``make synth-unit UNIT=<unit> UNIT_STEP=place``
   RTL of the parser and the aggregator as in this chapter (work tree at the same time as the
   Lab-min table), constraints with the clock-domain rules above.

   .. list-table::
      :header-rows: 1

      * - Unit
        - Make target
        - Cells / flip-flops / macros
        - WNS / TNS / worst slack (ps)
        - Worst path (path cells)
      * - PRS
        - ``make synth-unit UNIT=prs``
        - 64,139 / 12,925 / 0
        - 0 / 0 / +348.5
        - ``g_bnd[4]`` ``t`` to ``g_bnd[5]`` ``t`` (24)
      * - PRS
        - ``make synth-unit UNIT=prs UNIT_STEP=place``
        - same
        - 0 / 0 / +107.5
        - ``g_bnd[6]`` ``t.nxt_r`` to ``g_bnd[7]`` ``t.nxt_type`` (24)
      * - ING
        - ``make synth-unit UNIT=ing``
        - 188,353 / 20,145 / 300
        - 0 / 0 / +232.8
        - ``g_port[6]`` packet FIFO read pointer to ``u_tbl.o_ta_rsp`` (21)
      * - ING
        - ``make synth-unit UNIT=ing UNIT_STEP=place``
        - same
        - not measured
        - stopped in macro placement (300 macros) after 40 minutes

   The aggregator's placement is a miss of this release: its floorplan figure (no wire
   delay, +232.8 ps) is its best. Its 300 macros are the per-port packet FIFOs and status
   FIFOs (``fakeregfile_128x64``; 324 before the register-file packing).

What was not run, and misses
----------------------------

* The whole-design timing step of ``make synth`` (Edge-switch): see the Edge-switch section.
  On commit 0d29575 ``make synth`` stopped at the flow's memory check on the dispatcher
  editor's 4,608-bit register array (corrected since, not rerun).
* Placement of the Edge-switch units other than the parser; the aggregator was stopped in
  macro placement (its floorplan figure is above). Placement of EM, QM, BM, PED and SCH in
  this configuration is for the rewritten units, at the end of this release's work.
* ``make pnr`` of the Lab-min units other than the parser: they follow at release. ING, EM,
  PED and OBS are past the 40,000 cells aimed at; best figures: OBS and ING in "Lab-min units
  alone" (after), EM and PED in the Lab-min table. OBS, MCR and CTL now have unit wrappers
  and ``PNR_UNITS`` lists all twelve units by default; the wrappers of EM (whose unit's
  ports had changed, so that ``make synth-unit UNIT=em`` did not elaborate) and PED (two
  ports missing) were brought up to date; the aggregator's wrapper declared the bulk
  drop-event output with the narrower single-event type, so that synthesis of the unit alone
  dropped its upper bits (corrected before the runs of "Lab-min units alone"), and the
  wrappers of ING, RSV and BM now bring out the packet-trace taps of the work tree. The MCR
  and CTL wrappers ran through synthesis
  alone in Lab-min on commit 0d29575 (``make synth-unit UNIT=mcr UNIT_STEP=synth
  ITA_CFG=lab``: 8,919 cells, 2,138 flip-flops, 1 macro, 1,479.0 um2; ``UNIT=ctl``: 6,284,
  1,316, 0, 943.0). The OBS runs of "Lab-min units alone" used the wrapper with the unit's
  ports of commit 0d29575; the wrapper as it stands has the work tree's ports (capture buffer,
  tracer) and was only elaborated (Yosys ``read_slang``), not synthesized. None of the units
  other than the parser has been through ``make pnr``.
* The gate-level test of Lab-min's synthesized netlist (one top-level test in Icarus, leaving
  reset with every control output known) was not run.
* The die sizing for pins (``syn/unit/floorplan_pins.tcl``) ran for PRS (1,138 pins), ING
  (1,819 pins) and SCH (1,429 pins), none of them pin-limited now: SCH, whose placement failed
  at pin placement before (1,405 ports on a die sized for 1,968 cells), has grown to 74,455
  cells (floorplan: worst slack +272.6 ps, ``make synth-unit UNIT=sch``), whose core side of
  155.0 um exceeds the 68.6 um its pins need. The rule has not been shown by a pin-limited
  run.
* Hold timing and the fast corner are checked only by ``make pnr``; the synthesis and
  placement figures are slow-corner setup figures.
* The RAM map's register-file and packing branch was checked in simulation against the flop
  model for 12 shapes (one-read one-write, dual-clock with both clocks the same, and
  one-port, random reads and writes, macro models of ``syn/ram/models``); that check is a
  bench outside the project's test suite and was not added to it.
