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
   The Edge-switch synthesized hierarchically, as the architecture's closure decisions
   require: each unit in its own run of the stock OpenROAD flow (``syn/unit/config.mk`` with
   ``ITA_CFG = edge``: the unit's wrapper ``syn/unit/ita_unit_<unit>.sv`` as top, flattened
   into one module, constraints ``syn/unit/ita_unit.sdc``; make target
   ``synth-edge-unit-<unit>``, work folder ``$(BUILD)/flow/edge_units``), the top level in one
   more run with every unit a black box (``syn/edge/config.mk``, ``SYNTH_BLACKBOXES``; target
   ``synth-edge-top``; ``syn/edge/top_units.tcl`` takes the top's parameters off the unit
   instances so that the netlist is plain structural Verilog). The flow runs are separate
   targets: ``make -j2 synth`` runs two side by side, and a unit whose sources did not change
   is not synthesized again. Then ``make synth-sta`` (also the last step of ``make synth``):
   ``syn/hier_table.sh`` prints the per-unit table (cells with RAM macros, flip-flops, macros,
   area in um2) from each unit's statistics and "top" from the top-level run's (the unit
   instances not counted); each unit's netlist is copied with its wrapper's module renamed to
   the unit's module (the wrapper's ports are the unit's, unchanged), and
   ``syn/synth_sta.tcl`` (OpenSTA) links the top netlist with the twelve unit netlists and
   times the assembled switch against ``syn/ita_esw.sdc`` at the slow corner: ``timing.rpt``
   (WNS, TNS, worst slack, the worst paths of each clock), ``cross.rpt`` (the paths whose
   logic lies in more than one unit, and the named crossings) and ``summary.txt`` under
   ``$(BUILD)/flow/edge/sta``. The target fails on a missing unit or top netlist, a missing
   statistics figure, a missing report or section, and a negative worst slack. Logic is not
   optimized across unit boundaries (each unit is synthesized against its own port delays of
   20 percent of the period, the assembled timing uses the real neighbours).
``make synth-lab``
   The same synthesis, per-unit table and timing report for Lab-min (``syn/lab/config.mk``;
   the timing step alone is ``make synth-lab-sta``, reports under ``$(BUILD)/flow/lab/sta``),
   in one flow run with every unit kept as its own module (``syn/keep_units.tcl``); the target
   notes a unit past the 40,000 cells aimed at and fails when a unit is past 60,000 (the size
   up to which a unit is laid out alone), after the timing step, and on a negative worst
   slack.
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
   of ``PNR_UNITS`` (default all twelve) through the stock flow's detailed routing and final
   report, then ``syn/unit/pnr_check.tcl`` on the final database: the detailed router's DRC
   count, every signal net with a routed wire, and the worst setup and hold slack at each of
   the corners ``WC`` (slow) and ``BC`` (fast), with propagated clocks and the parasitics the
   final report extracted. The target fails on any violation and on a missing file or figure.
   The clock-tree and global-route steps' hold repair may insert delay buffers up to the
   unit's instance count (``syn/unit/hold_repair.tcl``, the flow's repair with
   ``-max_buffer_percent 100`` instead of the resizer's default of 20 percent): the ports'
   minimum delay of 0 makes every input path into a register that is shorter than the unit's
   clock insertion delay a hold violation, and on a small unit with many RAM macros the
   buffers that fix them pass the default limit, at which the resizer stops the flow. The
   buffers count in every figure of the layout.

``make gls``
   The gate-level test of Lab-min: the netlist that ``make synth-lab`` leaves in its result
   folder (``$(BUILD)/flow/lab/results/asap7/ita_esw_lab/ita/1_2_yosys.v``; the target does
   not synthesize, it fails when the netlist is missing), the project's RAM macro models
   (``syn/ram/models``) and the platform's standard-cell models (``verilog/stdcell``: the RVT
   files and ``empty.v``) in Icarus Verilog 13 with the testbench ``dv/gls/ita_gls_tb.sv``
   (plain SystemVerilog, no classes). Icarus 13 is needed: the platform's flip-flop models
   take their data and clock through the delayed signals of their timing checks, which
   Icarus 12 (the Debian package) leaves undriven, so that every flip-flop stays X. The
   target installs the Debian package when no ``iverilog`` is found and fails on a version
   below 13, a missing netlist or model, a compile error and a run whose last line is not
   ``gls: PASS``. The test (header of the testbench): clocks at the specification's rates
   (core 625 MHz, ports 390.625 MHz, control 200 MHz), every reset input low for four
   control-clock cycles from time 0 with every flip-flop and macro word at X, then from 16
   core cycles after the release to the end every control output (valids, readies, lasts,
   users, AXI4-Lite responses, interrupt) checked for 0 or 1 on every core cycle;
   ``STATUS.INIT_DONE`` polled through AXI4-Lite and ``ID`` read; then every output port,
   data included, checked for 0 or 1 on every core cycle; the tables of one bridged VLAN
   written through the table-access window (port default VLAN 10 on ports 0 to 3, VLAN 10
   with members 0 to 3 untagged and flood group 0, group 0 over replication-list entries 0 to
   3 with the ingress port excluded, one static MAC entry in overflow CAM slot 0 to port 2),
   each write answered OKAY; a 64-byte frame from port 0 to that MAC address, which must
   leave on port 2 only, and a 72-byte frame from port 1 to an unknown unicast address,
   flooded to the VLAN's group, which must leave on ports 0, 2 and 3 and not on port 1.
   The frames are untagged with EtherType 0x88B5 and no IP header, bridged within their VLAN
   and sent untagged, so the specification leaves them unedited: every egress frame is
   compared byte for byte with its ingress frame, nothing may leave on the trap port, and a
   missing or extra frame fails. The expected values are those of the specification (the
   resolver's, replicator's, exact-match engine's and registers chapters), not read from
   the design.

What a step's figure means:

after synthesis (``make synth``)
   Cell delays with pin loads, no wire delay, ideal clocks and no buffering: a net with many
   loads has the slew of one gate driving every pin. The reset trees are not timed in this
   report: the paths from the reset input ports and from the flip-flops of the reset
   synchronizers, found by structure (the only flip-flops with an asynchronous clear, as house
   style allows it only in ``ita_reset_sync``; each is checked to be one, else the script
   stops) and listed in ``timing.rpt``; every other path is timed. Every path line gives the
   largest fanout on its path, so that an unbuffered net can be told.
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
* Constraints: the clocks of the specification, asynchronous to each other, each with a clock
  uncertainty of 50 ps for setup and 25 ps for hold (the source's jitter and the skew
  between the clock trees of units laid out one by one); every data port with a maximum input
  or output delay of 20 percent of its domain's period (a path from an input through logic to
  an output of a unit has 60 percent of the period; in a unit alone the control unit's
  register bus and ``o_irq`` belong to the control clock) and a minimum delay of 0 (an input
  may change at the clock edge itself, so that hold at a unit port depends on the unit's
  placement and clock tree); every data input driven by the platform's synthesis driver cell
  (``BUFx2``), every output loaded by the inputs of four of them (2.03 fF); the clock-domain
  crossings as :doc:`integration` gives them (maximum delay, data path only, on the
  synchronizer inputs, the handshake data and the flop storage of the gray-pointer FIFOs;
  false path to the reset synchronizers' asynchronous pins), each exception with its reason
  in the SDC. No other exception.
* Die size of a unit: ``syn/unit/floorplan_pins.tcl`` (before the floorplan) sizes the core of
  a unit whose ports need more edge than the utilization target gives: the pins may take at
  most half of the pin positions of the four edges (one every second track of the pin
  layers), and the utilization is lowered to fit that core.
* Units with more than 64 RAM macros (in the Edge-switch configuration EM, QM, BM and ING; no
  unit of Lab-min): the floorplan step skips its timing repair (``floorplan_pins.tcl`` sets a
  setup margin far below any slack for that step only), and ``syn/unit/macro_grid.tcl``
  (``MACRO_PLACEMENT_TCL``) places the macros in a regular array over the core, sorted by RAM
  instance and tile index, in shelves with the placement halo and a 4 um channel each, the
  remaining core height spread evenly between the shelves; the flow's macro placer then finds
  every macro placed and does nothing. The macro placer places the macros of the other units.
  Reason: on units with hundreds of macros the floorplan's repair made no progress on the
  unbuffered macro nets and the macro placer gave no result in 17 minutes. The array is not
  optimized for wire length; its figures are those of a plain regular placement.

Results of this revision
------------------------

Every figure below is of the RTL of this revision and of the constraints and settings above
(``make synth``, ``make synth-lab`` and ``make pnr`` as the section "How the figures are made"
gives them), run on one machine of 8 cores and 24 GB beside the test runs of the same hours
(load average 15 to 29). The flow runs of a unit whose RTL had no change left in this revision
were started before the last change of the shared package (a type added for the occupancy
that the queue manager gives the buffer manager, which those units do not use); their RTL is
that of this revision.

Edge-switch, ``make synth``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit in its own flow run (``make synth-edge-unit-<unit>``), the top level with every unit
a black box (``make synth-edge-top``), then ``make synth-sta``. Per-unit table
(``syn/hier_table.sh``; cells with RAM macros, area in um2 with the macros) and the wall
time of each unit's Yosys step on the loaded machine:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Area
     - Synthesis
   * - CTL
     - 6,529
     - 1,396
     - 0
     - 982.5
     - 1 min 48 s
   * - ING
     - 174,071
     - 18,589
     - 300
     - 103,187.5
     - 41 min 56 s
   * - PRS
     - 64,139
     - 12,925
     - 0
     - 9,569.9
     - 20 min 23 s
   * - RSV
     - 18,397
     - 3,580
     - 36
     - 12,488.2
     - 1 min 1 s
   * - LPM
     - 11,291
     - 647
     - 199
     - 186,999.9
     - 1 min 16 s
   * - EM
     - 72,325
     - 7,893
     - 322
     - 97,996.6
     - 15 min 39 s
   * - BM
     - 92,421
     - 8,296
     - 327
     - 493,216.7
     - 14 min 26 s
   * - MCR
     - 11,393
     - 2,179
     - 16
     - 6,019.1
     - 2 min 33 s
   * - QM
     - 114,272
     - 9,654
     - 130
     - 221,532.9
     - 29 min 48 s
   * - SCH
     - 94,778
     - 8,618
     - 0
     - 11,685.0
     - 24 min 48 s
   * - PED
     - 179,798
     - 29,687
     - 166
     - 65,262.9
     - 29 min 58 s
   * - OBS
     - 217,154
     - 28,351
     - 155
     - 55,416.0
     - 43 min 46 s
   * - top
     - 1,947
     - 343
     - 0
     - 279.6
     - 16 s
   * - all
     - 1,058,515
     - 132,158
     - 1,651
     - 1,264,636.8
     -

Timing of the assembled switch after synthesis (``make synth-sta``, ``syn/synth_sta.tcl``:
OpenSTA, slow corner, ``syn/ita_esw.sdc``, no wire delay, no buffering; the reset trees, 18
reset input ports and the flip-flops of the reset synchronizers, listed in ``timing.rpt``, not
timed; every other path timed):

* worst slack -262,835.5 ps, TNS -532,094,333.1 ps; core clock 41,522 failing endpoints, the
  control clock and every port clock without a failing endpoint (worst slacks: control
  +2,784.1 ps, receive clocks +824.4 to +911.3 ps, transmit clocks +1,587.3 ps);
* the worst path: the buffer manager's reference-count RAM sweep flag (``u_release.u_ref``
  ``sweep_r``) through an ``OA21x2`` of 1,473 loads and an ``INVx1`` of 1,472 loads to the write
  masks of the reference-count register-file tiles: 264 ns of slew-limited delay on two
  unbuffered nets, which the layout buffers; before placement such nets decide the figure;
* worst slack of the searched paths whose largest net has at most 64 loads: +824.4 ps
  (``i_rx_tkeep[35]`` into a write enable of the aggregator's packet FIFO macros), over the
  worst path to each of the 39,333 worst endpoints; 9 of those paths cross units, the worst
  +879.9 ps (the dispatcher's sweep flag through the top into the aggregator's init-done
  synchronizers); the parser's ready into the aggregator (the named crossing) +320.7 ps.

``make synth`` fails on its negative worst slack, as it must: the assembled Edge-switch is not
shown to meet 625 MHz after synthesis, and no unit of it is placed with these constraints.

Lab-min, ``make synth-lab``
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole of Lab-min in one flow run, every unit kept as its own module; per-unit table
(``syn/unit_table.sh``) against the 60,000 cells up to which a unit is laid out alone (40,000
aimed at):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Area
     - Against the limit
   * - CTL
     - 6,164
     - 1,331
     - 0
     - 936.6
     - within
   * - ING
     - 39,393
     - 5,819
     - 25
     - 11,339.1
     - within
   * - PRS
     - 33,349
     - 7,504
     - 0
     - 5,110.5
     - within
   * - RSV
     - 16,653
     - 4,139
     - 1
     - 2,838.2
     - within
   * - EM
     - 36,583
     - 6,684
     - 0
     - 5,415.0
     - within
   * - BM
     - 38,848
     - 5,077
     - 29
     - 12,212.7
     - within
   * - QM
     - 38,904
     - 4,638
     - 24
     - 9,954.5
     - within
   * - SCH
     - 26,344
     - 2,477
     - 0
     - 3,296.3
     - within
   * - PED
     - 40,469
     - 6,346
     - 80
     - 20,441.7
     - past the 40,000 aimed at
   * - OBS
     - 112,473
     - 16,011
     - 98
     - 28,443.4
     - past 60,000
   * - LPM
     - 3,582
     - 551
     - 23
     - 8,082.6
     - within
   * - MCR
     - 9,137
     - 2,132
     - 1
     - 1,495.7
     - within
   * - top
     - 1,911
     - 327
     - 0
     - 273.2
     -
   * - all
     - 403,810
     - 63,036
     - 281
     - 109,839.6
     -

``make synth-lab`` fails, as it must: the observability unit (112,473 cells) is past the
60,000 cells of a unit laid out alone; the editor and dispatcher (40,469) is past the 40,000
aimed at. The flow's Yosys step took 1 hour 2 minutes on the loaded machine (30 minutes of
CPU time, peak memory 1.3 GB).

Timing after synthesis (``make synth-lab-sta``, the same script and conventions as
``make synth-sta``; the reset trees, 10 reset ports and the reset synchronizers' flip-flops,
not timed): worst slack -3,344.6 ps, TNS -191,055.2 ps, 108 failing core-clock endpoints, the
control and port clocks without a failing endpoint. The worst path runs from the
dispatcher's ``u_disp`` ``o_wvalid`` through an ``AOI21x1`` of 52 loads and an ``INVx1`` of 51 loads
to the write mask of the transmit trace table's register-file tile (4.6 ns of slew-limited
delay on two unbuffered nets). Of the 4,272 searched paths that cross units, the worst is the
queue manager's dequeue response (the dequeued packet's cell count, ``o_deq_rsp``) through the
decrement, saturation and output select of the queue's count into the buffer manager's
admission occupancy register ``u_enq`` ``occ_b_r``: -78.0 ps over 32 cells with no net of more
than 10 loads (26 such paths fail, bits 14 to 16 of the occupancy), a miss of logic depth, not
of buffering; the next worst chains pass (+41.8 ps dispatcher through the buffer manager into
the observability unit, +223.3 ps resolver into the exact-match engine).

Lab-min layout, ``make pnr``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units laid out before this revision were laid out again with the constraints of this
revision (minimum port delay 0, clock uncertainty, driver and load): the parser, the prefix
engine, the control unit and the multicast replicator. Each row is ``make pnr
PNR_UNITS=<unit>``: cells after synthesis, the delay buffers that the clock-tree step's hold
repair inserted (``syn/unit/hold_repair.tcl``), and the sign-off checks of
``syn/unit/pnr_check.tcl`` on the final database (router DRC violations, signal nets without a
routed wire, worst setup and hold slack at the slow corner WC and the fast corner BC, extracted
parasitics, propagated clocks).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Hold buffers
     - Router DRC
     - Nets without a wire
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - ``pnr_check``
   * - PRS
     - 33,461
     - 4,805
     - not reached
     - not reached
     - +3.0 ps (global route)
     - +20.5 ps (global route)
     - not reached
     - not reached
     - not reached
   * - LPM (23 macros)
     - 3,574
     - 1,464
     - 0
     - 0 of 6,260
     - +159.1 ps
     - +65.2 ps
     - +743.6 ps
     - +7.6 ps
     - PASS
   * - CTL
     - 6,435
     - 1,800
     - 0
     - 0 of 8,508
     - +324.2 ps
     - +42.6 ps
     - +474.5 ps
     - +5.6 ps
     - PASS
   * - MCR (1 macro)
     - 8,914
     - 5,526
     - 0
     - 0 of 15,328
     - +437.0 ps
     - +65.6 ps
     - +857.8 ps
     - -5.2 ps
     - FAIL (hold, fast corner)

The hold buffers are what the minimum port delay of 0 asks for: every input path into a
register must be at least as long as the unit's clock insertion delay (the clock-tree
step's repair started from worst hold slacks of -296.7 ps on the parser, -166.3 ps on the
prefix engine, -125.9 ps on the control unit and -216.2 ps on the replicator), and each ``BUFx2`` of the repair adds about
28 to 30 ps (the parser's report after global routing), so most input bits get a chain of
several buffers (the replicator's frame FIFO, written
from its inputs, takes 5,526 buffers for 8,914 cells). At the slow corner they take setup slack
from the input paths: the parser's worst setup slack after global routing fell to +3.0 ps
(its worst path ``g_bnd[6]`` ``t.nxt_r`` to ``g_bnd[7]`` ``t.nxt_type`` inside the unit
stays; the port paths now have hold buffers).

The replicator misses by 5.2 ps of hold at the fast corner after detailed routing: from the
table-access front end's field register (``u_front`` ``o_fields``) into a data pin of the
replication-list macro; the flow's hold repair ran before detailed routing on estimated
parasitics (+4.2 ps hold after global routing), and no repair follows the routing. Detailed
routing took 55 minutes (control unit) and 57 minutes (replicator) in a second start from
global routing (their first detailed routing was ended by the same stop command as the
parser's second start, below), the prefix engine's 1 hour 42 minutes.

The parser's detailed routing was stopped by the kernel for lack of memory (10.1 GB resident,
the machine's 24 GB taken by the other runs and the test suite) at 40 percent of the router's
first pass (1,827 violations then), 51 minutes into the routing step; a second start from
global routing was stopped after its pin access, when no time was left in this revision for
the router's two hours. The parser therefore has no routed figure and no sign-off check with
these constraints; its figures are those of global routing (estimated parasitics, the flow's
report after its repair).

Gate-level test, ``make gls``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the netlist of ``make synth-lab`` of this revision (403,810 cells), Icarus Verilog 13:
compile 14 minutes, run 17 minutes for the test's 4,415 core cycles (the make target's own
final lines were cut off when the command that started it was stopped during the run; the
run itself went to its end and its log, ``$(BUILD)/gls/run.log``, was read). The test fails,
with 2 errors, both from its check of every output after the init sweep:

* from X through reset: the resets released at core cycle 12; every control output (valids,
  readies, lasts, users, AXI4-Lite responses, interrupt) 0 or 1 on every core cycle from
  core cycle 28 to the end; ``STATUS.INIT_DONE`` read at core cycle 1,328 after 39 reads,
  as in the RTL; every table write answered OKAY (2,253 core cycles); the known-unicast frame
  on port 2 only, the flooded frame on ports 0, 2 and 3, all four byte for byte as the
  specification gives them, nothing on port 1 or the trap port;
* the check of every output port, data included, after the init sweep: ``o_tx_tdata`` of the
  four MAC ports and the trap stream's ``tdata`` and ``tkeep`` are X or Z on 3,052 core cycles
  (first 1,364, last 4,415) while their ``tvalid`` is 0: they come from datapath registers
  with enables and no reset (the coding standard's rule), X until a frame passes.

So the netlist leaves reset with every control output known, as the requirements ask, and
passes the test's traffic; ``make gls`` fails on the test's stricter check of the data
outputs outside ``tvalid``.

What was not run, and misses
----------------------------

* Edge-switch at 625 MHz: ``make synth`` fails on its worst slack after synthesis
  (-262,835.5 ps, set by unbuffered nets); no Edge-switch unit was placed with this
  revision's constraints, so the main configuration is not shown to meet its clock.
* Lab-min unit sizes: the observability unit is 112,473 cells after synthesis, past the
  60,000 of a unit laid out alone (``make synth-lab`` fails); it was not laid out.
* Lab-min after synthesis: the queue manager's dequeue response into the buffer manager's
  admission occupancy, -78.0 ps over 32 cells before placement (above).
* ``make pnr``: the replicator fails its sign-off check by 5.2 ps of hold at the fast corner
  (above); the parser's detailed routing was stopped by the kernel for lack of memory
  and not run again (figures after global routing only); the resolver, queue manager,
  scheduler, buffer manager, aggregator, editor and dispatcher and exact-match engine, which
  are within the 60,000 cells, were not laid out in this revision; the requirement of ``make
  pnr`` on every unit is not met.
* ``make gls`` fails on its check of the data outputs while ``tvalid`` is 0 (section
  "Gate-level test"); its control-output checks and frames pass.
* Hold timing and the fast corner are checked only by ``make pnr``; the synthesis figures are
  slow-corner setup figures. The CDC constraints leave the hold check off on the paths into
  the first flop of every two-flop synchronizer, among them same-clock paths from a reset
  synchronizer into the level synchronizer of a foreign reset.
