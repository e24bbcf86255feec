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

Lab-min per unit
----------------

``make synth-lab`` of this revision (RTL: commit c584061; the OBS, EM and PED reductions of
other work of this release are not in it), on the loaded machine of "Hierarchical synthesis"
below: the flow's Yosys step took 1 hour 5 minutes 50 seconds (23 minutes of CPU time, peak
memory 1.4 GB), writing the database 15 minutes. Per-unit table (``syn/unit_table.sh``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Area
   * - CTL
     - 6,226
     - 1,327
     - 0
     - 941.6
   * - ING
     - 39,105
     - 5,819
     - 25
     - 11,314.3
   * - PRS
     - 33,311
     - 7,505
     - 0
     - 5,102.1
   * - RSV
     - 16,290
     - 3,999
     - 1
     - 2,764.8
   * - EM
     - 49,772
     - 7,906
     - 0
     - 6,720.7
   * - BM
     - 37,800
     - 5,053
     - 29
     - 12,103.0
   * - QM
     - 17,403
     - 2,073
     - 12
     - 5,479.4
   * - SCH
     - 26,269
     - 2,477
     - 0
     - 3,281.4
   * - PED
     - 40,040
     - 6,329
     - 80
     - 20,398.8
   * - OBS
     - 196,636
     - 31,300
     - 59
     - 33,456.3
   * - LPM
     - 3,691
     - 551
     - 23
     - 8,092.4
   * - MCR
     - 8,962
     - 2,138
     - 1
     - 1,484.5
   * - top
     - 1,911
     - 327
     - 0
     - 273.2
   * - all
     - 477,416
     - 76,804
     - 230
     - 111,412.5

``make synth-lab`` fails on this commit, as it must: EM (49,772), PED (40,040) and OBS
(196,636) are past the 40,000 cells aimed at. This netlist is the one of the gate-level test
(section "Gate-level test"). Its timing step (``make synth-lab-sta``) was stopped before it
finished, to free memory for the layout and the gate-level run: there is no timing figure of
this netlist (section "Lab-min whole-design timing after synthesis" is of an earlier
revision). The tables below are of earlier revisions.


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

Lab-min units alone, commit 5a8e4fb and the later work
------------------------------------------------------

The same target, ``make synth-unit UNIT=<unit> UNIT_STEP=synth ITA_CFG=lab``, for the units
reduced after commit 5a8e4fb. "Before" is commit 5a8e4fb (the unit's files as committed);
"after" is commit 5a8e4fb with the unit's changes in the work tree (the other units' files
as they stood at the time of the run; the figure depends on them only through shared packages
and the common cells). Cells with RAM macros; area in um2 (cells and macros, no halo).

.. list-table::
   :header-rows: 1

   * - Unit
     - Before: cells / flip-flops / macros / area
     - After: cells / flip-flops / macros / area
   * - EM
     - 59,463 / 8,566 / 0 / 7,733.5
     - 49,762 / 7,906 / 0 / 6,719.3
   * - ING (with the tracer tap)
     - 41,354 / 6,192 / 25 / 11,620.7
     - 39,478 / 5,819 / 25 / 11,339.0
   * - PED
     - 75,137 / 13,216 / 61 / 23,808.8
     - 39,673 / 6,329 / 80 / 20,375.6
   * - OBS, counter banks
     - 178,010 / 28,636 / 63 / 30,719.7
     - 166,037 / 26,280 / 63 / 29,024.9
   * - OBS, counter banks, tracer and capture buffer
     - 178,010 / 28,636 / 63 / 30,719.7
     - 196,518 / 31,300 / 59 / 33,450.0

The changes, no function and no throughput left out (each unit's chapter gives them):

* EM (chapter "Exact-match engine"): of a stored destination index only the bits that a port
  up to the CPU port or a group index below ``NGROUPS`` needs (``ita_em_pkg::dest_idx_w``:
  Lab-min 3 bits, Edge-switch 10, unchanged), so the way RAMs, CAM slots and write-forwarding
  registers of Lab-min are 69 bits wide instead of 76; the writes of the two following stages
  forwarded as compare results and entry attributes instead of whole entries; way RAMs of at
  most 4,096 bits (flops) read in every cycle without a read enable. Intermediate figure
  (first two changes): 51,811 cells.
* ING (chapter "Ingress aggregator"): drop-event counting slots only for the reasons a source
  can have (a MAC port 3, the CPU source 2: 14 slots on Lab-min instead of 20), and the CPU
  source's drop-event FIFO 4 entries instead of 8, the inject stream back-pressured while it
  is full, so that no event is lost. Intermediate figure (first change): 40,204 cells.
* PED (chapter "Packet editor and dispatcher"): the egress FIFO head taken from its RAM's read
  register, the editor's plan RAM, its snapshot and previous-word RAMs addressed by port and frame
  entry, the trap-header FIFO of 4 entries, the descriptor bits and counter widths the configuration
  needs, a side RAM for the descriptors' side fields. Intermediate figures, in that order: 56,566,
  44,967, 43,324 and 40,135 cells.
* OBS, counter banks (chapter "Observability unit"): the access tag follows the fixed-latency
  issue in a 4-bit shift register of the unit instead of travelling through every bank; the
  banks' 128-bit result registers are replaced by one operand register pair of the unit (the
  answer cycle is unchanged); deferred-event stores keep only what a bank's events carry; an
  event on an entry whose deferred event is older than the snapshot takes its place, so that
  no second adder pair makes the snapshot value (an access may wait one more cycle per such
  entry). The "after" of this row is commit 5a8e4fb with these two files only (a copy of the
  tree).
* OBS, tracer and capture buffer (chapters "Packet tracer" and "Observability unit"): the
  second "after" is the work tree at 14:34 UTC, with the counter-bank changes as they stood
  then and the reworked tracer and capture buffer. The tracer writes every record of a cycle
  (up to eleven) in the next cycle, so that none is lost: sixteen banks of record RAM, which
  on Lab-min (64 slots, 4-word banks) are in flops: 10,603 of the unit's 31,300 flip-flops
  (record RAM 7,490, bank read registers 1,872), read from that netlist by instance name; the
  capture buffer has 4,833 flip-flops and six register-file tiles (byte RAM 128 x 384).

Against the aim of 40,000 cells: ING (39,478) and PED (39,673, 327 below) are within it after
these changes. OBS is past it by 126,037 cells with the counter-bank changes (166,037), more
with the reworked tracer: the twelve counter banks (about 81,000 cells in a synthesis with the
hierarchy kept, outside the make targets: per 128-bit bank the pipeline, last-write and
forwarding registers, the histogram bank's flags, the counter and snapshot RAMs of the 5- and
8-entry banks in flops, below the RAM map's 16 words) and the capture buffer and tracer (about
51,000 cells at commit 5a8e4fb in that synthesis). EM is past it by 9,762 cells: its 16 read
ports (two lookups, two tables, four ways, each read in every cycle) and the write multiplexers
of the 64 x 69 storage bits in flops take about 33,000 of its cells (a synthesis with EM's
submodules kept, run outside the make targets); register-file tiles (32 words, 8 used) are
larger than these flops once their halo is counted as the RAM map counts it (two 32x46 tiles per
8 x 69 array: 419 um2 against 248 um2 of flops), so the map keeps flops. None of these figures
has a timing figure (``UNIT_STEP=synth`` has none), and ``make synth-lab`` was not run on this
state.

The same target on the committed RTL of this release (commit a8696dc, a copy of the tree; the
RAM map of commit c6d361c): OBS 196,518 cells, 31,300 flip-flops, 59 macros, 33,450.0 um2
(equal to the work-tree figure of the table); BM 37,815 / 5,054 / 29 / 12,086.1 with its banks
as four 128-bit RAMs of one cell per address (two ``fakeram7_128x64`` tiles each, the least
area of the one-port shapes), the write-collect registers and the release queue of one entry
per cell (28,706 / 4,445 / 17 / 16,641.3 in the Lab-min table above, before those changes):
within the aim. EM on the final state of its files: 49,866 / 7,906 / 0 / 6,732.8 (after an
assertion was added to the 49,762 run's RTL; synthesis ignores assertions, so the difference
is the mapping's run-to-run variation, not a change of logic).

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

In the first run detailed routing was started and did not finish (it was stopped in the
router's pin access).

A second run of ``make pnr PNR_UNITS=prs`` (commit fbe6448; the parser, the common cells and
the parse-result types are the same in the release) on a machine shared with the release's
other builds (load average 17 to 38 on 8 cores, 3 threads for the flow) took synthesis to
global routing in 65 minutes and global routing in 46, and passed the router's pin access.
Its first pass of detailed routing (1 hour) ended with 9,566 violations; the second pass had
brought them to 4,950 at 60 percent when the run was stopped, after 2 hours 30 minutes of
detailed routing, to free the machine for the release's test run. The parser still has no
routed figure, DRC count or sign-off check from that run.

A third run of ``make pnr PNR_UNITS=prs`` (commit 5a8e4fb, on a copy of the tree; the parser's
RTL is that of the runs above; 4 threads for the flow, load average about 30 on 8 cores)
repeated every figure of the table and of the paragraph above to the last digit: synthesis
33,461 cells and 7,500 flip-flops, floorplan +500.5 ps, placement +198.0 ps, clock-tree
synthesis +246.9 ps with hold +40.6 ps at the fast corner and no hold violation to repair,
global routing +193.6 ps with hold +40.2 ps and no overflow (12.72 percent of the routing
resources). Synthesis started at 13:48 UTC, global routing ended at 14:37 (49 minutes), and
detailed routing started at 14:38. This time, with the same input, the detailed router went
further: pin access 27 minutes, the first pass ended with 9,566 violations as in the second run
(at 15:58, 52 minutes into routing), the following passes with 974, 530, 27, 4 and 4 violations
(the second pass took 19 minutes, the later ones a few minutes each; the second run, with 3
threads for the flow, had 4,950 at 60 percent of its second pass after 2 hours 30 minutes of
detailed routing). Detailed routing ended with no violation at 16:27 (1 hour 50 minutes for the
routing step), no antenna violation; the final report and ``syn/unit/pnr_check.tcl`` followed,
and ``make pnr PNR_UNITS=prs`` passed at 16:33:

.. list-table::
   :header-rows: 1

   * - Check (``pnr_check.txt``, parasitics extracted from the routed design)
     - Result
   * - router DRC violations
     - 0
   * - signal nets without a routed wire
     - 0 of 32,344
   * - setup, slow corner (WC)
     - +231.3 ps (worst path ``g_bnd[6]`` ``t.nxt_r`` to ``g_bnd[7]`` ``t.nxt_type``)
   * - hold, slow corner
     - +89.5 ps
   * - setup, fast corner (BC)
     - +755.1 ps
   * - hold, fast corner
     - +39.4 ps

The parser of Lab-min is the first unit laid out through ``make pnr`` to the targets of this
chapter (every net routed, no router DRC violation, no negative setup or hold slack at either
corner); total wire length 147,180 um, 42 percent utilization after routing.

The control unit followed (``make pnr PNR_UNITS="ctl mcr rsv"`` on a copy of commit 424f10b;
the control unit's RTL is unchanged in this release; 3 threads for the flow, beside the
release's test run): 6,364 cells after synthesis (958.4 um2), detailed routing 17 minutes
(1,694, 167, 91 and then 0 violations), and ``pnr_check`` passed:

.. list-table::
   :header-rows: 1

   * - Check (``pnr_check.txt``)
     - Result
   * - router DRC violations
     - 0
   * - signal nets without a routed wire
     - 0 of 6,695
   * - setup, slow corner (WC)
     - +467.9 ps
   * - hold, slow corner
     - +67.8 ps
   * - setup, fast corner (BC)
     - +541.0 ps
   * - hold, fast corner
     - +30.4 ps

The worst setup path of the slow corner's report is in the path-delay group of the
crossings: the control-clock reset input through the input buffer to the first flop of the
table-access request's acknowledge synchronizer.

The multicast replicator (the same run; 8,919 cells after synthesis, one register-file
macro) went through detailed routing (13 minutes; 1,635, 88, 31 and then 0 violations) and
stopped in the final stream-out: the platform's register-file macros have no GDS, and the
platform's setting lets only its RAM macros be empty cells. ``syn/unit/config.mk`` now lets
both kinds be empty (``GDS_ALLOW_EMPTY``); with that, ``make pnr PNR_UNITS=mcr`` finished the
same work folder (stream-out, final report, check) and passed: 0 router DRC violations, 0 of
9,752 signal nets without a wire, setup +609.4 ps (slow) and +1,016.9 ps (fast), hold
+87.8 ps (slow) and +19.1 ps (fast). The resolver of that run was not started (the loop stops
at a failing unit), so it has no layout figure.

The prefix engine was next (``make pnr PNR_UNITS="lpm rsv qm sch"`` with ``JOBS=4`` on a copy of
commit c584061; the layout is of that commit's RTL, and later changes to the prefix engine
are not in it). Synthesis to global routing took a few minutes: 3,635 cells, 551 flip-flops, 23
macros (8,083.2 um2); after clock-tree synthesis worst setup slack +552.7 ps, after global
routing +538.0 ps (slow corner, no failing endpoint; worst path from a tile-select register of
trie level 2 into the level-3 RAM, 15 cells), no hold violation, no routing overflow (4.2
percent of the routing resources, 4,961 nets, 64,697 um). Detailed routing (first run): 865,
84, 32, 3 and 3 violations after the first five passes, when the kernel stopped the router
for lack of memory after 42 minutes (5.9 GB; the machine's 24 GB were taken by the other
builds of the same hours). The layout was restarted from global routing with 4, 3 and then 2
threads for the flow; the first two restarts were stopped the same way (at 2.3 GB after 7
minutes and at 4.2 GB after 24 minutes of the routing step); the third (2 threads) was
stopped the same way at 4.6 GB after 53 minutes of the routing step, at 70 percent of the
router's first pass (251 violations). The prefix engine therefore has no routed figure, no
router DRC count and no sign-off check in this revision; up to global routing it has no
negative setup slack and no hold violation. The resolver, queue manager and
scheduler of the same command were not reached (the loop stops at a failing unit).


Gate-level test, ``make gls``
-----------------------------

The testbench (``dv/gls/ita_gls_tb.sv``, section "How the figures are made") was first run
on the RTL of Lab-min with Verilator (``--binary --timing``, the RTL file list and the RAM
wrappers' behavioural models; a check of the testbench, not a gate-level figure): it passes
in 4,415 core cycles (init done read at core cycle 1,328 after 39 reads, the tables written
in 2,253 core cycles, the four egress frames byte for byte). A copy of the testbench whose MAC
entry points to port 3 while the expected frames stay on port 2 (a deliberate test bug, in a
copy) fails there with 7 errors (a frame where none is expected, a missing frame, and the
flood's copy on port 2 compared with the unicast frame expected first).

The gate-level run, ``make gls``, on the netlist of ``make synth-lab`` of this revision (RTL
of commit c584061, 477,416 cells, table "Lab-min per unit"), Icarus Verilog 13, on the
loaded machine of "Hierarchical synthesis": compile 16 minutes (peak memory 4.8 GB), run
3,864 seconds for the 4,415 core cycles of the test (1.1 core cycles per second of wall
clock, about 6 per second of CPU time; 7.06 us simulated). The test fails, with 2 errors,
both from the X checks; everything else passes:

* From X through reset: the init sweep ends as in the RTL (``STATUS.INIT_DONE`` read at core
  cycle 1,328 after 39 reads), ``ID`` reads right, every table write is answered OKAY (2,253
  core cycles), the known-unicast frame leaves on port 2 only and the flooded frame on ports
  0, 2 and 3, all four byte for byte as the specification gives them, nothing on port 1 or
  the trap port, and the run ends on the same core cycle as the RTL run (4,415).
* Known-output checks, failed: from the first checked cycle after reset (core cycle 29) the
  valids, readies, the AXI4-Lite responses and ``o_irq`` are 0 or 1, but ``o_tx_tlast`` and
  ``o_tx_tuser`` of all four MAC ports and ``o_trap_tlast`` and ``o_trap_tuser`` are X (with
  their ``tvalid`` 0); once the init sweep is done an output is still X (the run printed the
  first five X cycles and counted the rest; which outputs held X after the sweep was not
  printed: the lines that name each X output port were added to the testbench after this
  run, as was the flush of its progress lines; its checks are unchanged and it was not run
  again). The dispatcher's and the trap stream's last and abort bits, and the data words
  with them, come from registers that are not reset (datapath registers with enables, as
  the coding standard has them) and are X until the first frame passes; the RTL simulation,
  two-state, does not show it. The requirements ask that the netlist leave reset with every
  control output known; for an AXI4-Stream ``tlast`` and ``tuser`` qualified by ``tvalid``,
  this test counts them as control outputs, so the requirement is not met on this commit.
  A known issue: ``make gls`` fails until those output bits are reset (or forced to 0 while
  ``tvalid`` is 0) in the RTL.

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

Hierarchical synthesis, ``make synth`` (this revision)
   The targets of ``make synth`` were run one flow run at a time on the RTL of commit
   c584061 (the units' RTL of this revision's start; units that other work of this release
   changes afterwards, among them EM, QM and OBS, are of that commit here), on a machine
   shared with other builds (load average 30 to 37 on 8 cores, memory at its limit: the
   kernel stopped three layout runs for memory in the same hours). Done: the top level with
   every unit a black box (``make synth-edge-top``, 6 seconds of synthesis) and seven of the
   twelve units (``make synth-edge-unit-<unit>``); each line below is that unit's own run
   (``syn/hier_table.sh``; cells with macros, area in um2 with the macros; synthesis time of
   the flow's Yosys step, wall clock on the loaded machine):

   .. list-table::
      :header-rows: 1

      * - Unit
        - Cells
        - Flip-flops
        - Macros
        - Area
        - Synthesis
      * - CTL
        - 6,453
        - 1,392
        - 0
        - 976.6
        - 18 s
      * - PRS
        - 64,139
        - 12,925
        - 0
        - 9,569.9
        - 23 min 43 s
      * - RSV
        - 18,042
        - 3,418
        - 36
        - 12,413.9
        - 1 min 1 s
      * - LPM
        - 11,720
        - 647
        - 199
        - 187,030.7
        - 1 min 44 s
      * - EM
        - 88,706
        - 6,465
        - 514
        - 151,323.7
        - 13 min 59 s
      * - MCR
        - 11,316
        - 2,185
        - 16
        - 6,007.0
        - 1 min 22 s
      * - SCH
        - 94,778
        - 8,618
        - 0
        - 11,685.0
        - 21 min 47 s
      * - top
        - 1,947
        - 343
        - 0
        - 279.6
        - 6 s

   Not run in this revision: the units ING, BM, QM, PED and OBS (the largest: ING 188,353, QM
   146,556, BM 150,995 and PED 180,025 cells in their earlier runs alone, sections below; the
   flow time went to the Lab-min layout and the gate-level test), and therefore not ``make synth-sta``: the
   assembled Edge-switch has no timing report yet, no WNS or TNS per clock, no list of the
   paths that cross units, and ``make synth`` has not passed. The timing step was run once
   on a part of the design to check the scripts (top netlist with CTL, SCH, MCR, LPM and RSV
   linked, the other units empty black boxes; a check of the scripts, not a figure of the
   switch): it linked the netlists by the unit module names, wrote every report and showed
   what the figures before placement will be made of: the worst core-clock path runs from
   the resolver's table-init flag ``u_tables.init_busy_r`` through one inverter driving 924
   loads (29.4 ns of slew-limited delay, unbuffered) to the write data of a flop-array
   table, slack -34,274.6 ps. Nets of that fanout are buffered by the layout; the summary
   therefore also gives the worst slack of the searched paths whose largest net has at
   most 64 loads. The target fails on the negative worst slack all the same. The make
   synth target now also refuses a unit instance that no netlist defines (OpenSTA would
   link it as an empty black box and time around it).

Whole design in one run, ``make synth`` of the earlier revisions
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

Dispatcher alone, ``make synth-unit UNIT=ped UNIT_STEP=synth``
   The dispatcher of the Edge-switch in the work tree after the Lab-min reductions of "Lab-min
   units alone, commit 5a8e4fb and the later work": 180,025 cells, 29,658 flip-flops, 166
   macros (131 ``fakeregfile_128x64``, 18 ``32x46``, 17 ``64x64``), 65,280.5 um2; no timing
   at this step, and no run of commit 5a8e4fb with this target (the older figure of the table
   "Units alone", 268,147 cells without macros, is of commit ec10f9a, before the RAM map). Of
   the flip-flops, 18,810 are the nine core-side egress FIFOs (4 words of 521 bits,
   ``ita_sync_fifo``), kept in flops: in register-file tiles each would take twelve 32x46
   tiles, about 2.7 times the area of the flops by the RAM map's figures. The editor's
   per-port arrays (previous words, plan, snapshot) are RAMs in macros.

Edge-switch units alone, commit 5a8e4fb
---------------------------------------

The units of the Edge-switch that had not been placed since the RAM map and the
clock-domain constraints of this chapter, each alone, one at a time, on a copy of commit
5a8e4fb, ``JOBS=2``, on a machine shared with other builds (load average about 30 on 8 cores).
The queue manager's run was given the macro array and the skipped floorplan repair of this
chapter's settings on the command line (the copy's settings predate them); the other runs
(36 macros, or synthesis only) are not affected by them.

Queue manager (QM), ``make synth-unit UNIT=qm UNIT_STEP=place``

.. list-table::
   :header-rows: 1

   * - Step
     - Cells / flip-flops / macros / area (um2)
     - WNS / TNS / worst slack (ps)
     - Worst path (path cells)
   * - synthesis (``UNIT_STEP=synth`` figures)
     - 146,556 / 6,327 / 704 / 208,447.1
     - no timing at this step
     -
   * - floorplan (no timing repair)
     - same
     - not a timing result (-10,036.4 / -85,034,968 / -10,036.4, unbuffered macro nets)
     - input ``i_deq`` to the read address of a descriptor-RAM tile (22)
   * - place
     - same
     - not measured: stopped in global placement after 65 minutes
     - the global placer's own estimate after its first timing-driven repair: worst slack
       -2,442 ps

The 704 macros are all ``fakeregfile_128x64``: 640 for the descriptor RAM (267 bits x 16,384
words in 5 x 128 tiles), 32 for the descriptor link RAM and 32 for the free list (14 bits x
16,384 words, four words packed into each 56-bit tile word). Die: 730.8 um square for the
utilization target (3,271 ports, 157.0 um of core side needed for the pins: not
pin-limited). Synthesis took 7 minutes 19 seconds. The flow's macro placer was stopped after
17 minutes without a result; the run went on from the floorplan with the macro array above
(16 shelves of 44 tiles, placed in seconds). The power grid took 10 minutes; placement started
at 14:41 UTC: the global placement without pins 18 minutes, then the timing-driven global
placement, whose first timing-driven step (at 63 percent overflow) repaired 10,695 nets with
60,799 buffers and estimated a worst slack of -2,442 ps.
The run was stopped at 15:46, in the placer's first routability iteration at 59 percent
overflow, 65 minutes into placement, with the resizing and detailed placement still to run.
There is therefore no placed figure of the queue manager; the estimate above is the placer's
intermediate figure, not the target's; it indicates that the unit as committed misses 625 MHz
after placement, and no failing path was reported by the placer.

The descriptor RAM's paths, read from the RTL of commit 5a8e4fb (the floorplan's worst path is
the first of them, unbuffered): the read address comes
from the dequeue request through the 72-to-1 select of the queue heads in the request cycle
and drives the address pins of 640 tiles spread over a 730 um die, and in the next cycle the
read data of the tile read last is selected over 128 tile rows (267 bits) into the response
register; the write data of an enqueue goes from the unit's input to 128 tiles per bit in the
enqueue cycle. A pipelined descriptor RAM was designed for them (registered address and
enable fan-out to the macro tiles, a pipelined read multiplexer): the RAM in
banks of at most 2,048 words (8 on the Edge-switch, 80 tiles each), read and written one
cycle after the request from registered per-bank enables, address and write data, each
bank's read data registered in its own read register, and the bank select into the response
register in the cycle after; the dequeue latency ``QM_DEQ_LAT`` becomes 4 cycles instead of 2
(the descriptor-table read 4, the queue-table read 2 as before), so the scheduler's busy
window becomes 7 cycles and the idle latency grows by 2 cycles. It is not in this revision:
it changes the specified dequeue latency, and the buffer-manager bench and the reference
model, which hold the specified value, must change with it. It was tried on a copy of commit
5a8e4fb with the bench's dequeue latency set to 4:
``make lint`` and ``make elab`` clean; ``make test TB=bmqm`` runs of both configurations
(smoke, random, sameq, claim, reset, exhaust, errors, bank, mcast, adm, bound, errors_mc,
exhaust_mc, reset_mc) pass, 28 of 28; of the 16-descriptor variant ``bmqm_pd`` exhaust and
mcast pass and random fails its goal of a same-cycle enqueue and dequeue on a one-packet
queue with 1,000 frames (it passes with 3,000); top-level runs pass: Lab-min idle_latency
(37, 21, 38, 22 cycles; the top-level test plan records 35, 19, 36, 20 for the committed
design), random_unicast, counters, table_writes, table_range, mc_random, reset_traffic, trace,
buffer_exhaust; Edge-switch idle_latency (38, 21, 38, 21 cycles; recorded 36, 19, 36, 19;
target at most 40), line_rate (no drop), shaper, random_unicast, mc_random, counters,
table_range, reset_traffic, trace and buffer_exhaust. Synthesis of that copy (``make
synth-unit UNIT=qm UNIT_STEP=synth``): 152,373 cells, 9,143 flip-flops, 704 macros, 209,861.8
um2, against 146,556, 6,327, 704 and 208,447.1 of commit 5a8e4fb: 2,816 flip-flops more, most
of them the eight banks' 267-bit read registers. It was not placed: there is no placed figure
of the pipelined queue manager.

Buffer manager (BM), ``make synth-unit UNIT=bm UNIT_STEP=synth`` (commit 5a8e4fb, the same
copy): 150,995 cells, 8,244 flip-flops, 395 macros, 756,714.2 um2; no timing at this step.
The macros: the packet buffer in 256 ``fakeram7_256x256``, the reference counts in 64
``fakeregfile_128x64``, the cell link RAM and the free list in 32 each, the descriptor FIFO in
6 ``fakeregfile_32x46``, the release FIFO in 4 ``fakeregfile_128x64`` and the record FIFO in
one ``fakeregfile_64x64`` (516 macros in the table "Units alone" of commit ec10f9a, before the
register-file packing). It was not placed: no flow time was left after the queue manager's
run (one flow run at a time on the shared machine). The buffer manager's RTL is being
changed in the work tree (the Lab-min cell write); this figure is of the committed unit.
Exact-match engine (EM), ``make synth-unit UNIT=em UNIT_STEP=synth`` (commit 5a8e4fb, the
same copy): 94,183 cells, 6,470 flip-flops, 514 macros, 151,674.6 um2; no timing at this step.
The macros are ``fakeregfile_128x64``: 32 for each of the 16 way RAMs (two tables, two lookup
copies, four ways) and one for each table's hit-bit RAM (128 macros for the hit bits in the
table "Units alone" of commit ec10f9a, 640 in all then). Not placed, for the same reason as
the buffer manager.

Action resolver (RSV), ``make synth-unit UNIT=rsv UNIT_STEP=place`` (commit 5a8e4fb, the same
copy; 36 macros, so the flow's macro placer placed them): 18,042 cells, 3,418 flip-flops, 36
macros, 12,413.9 um2; after placement WNS -58.2 ps, TNS -1,210.3 ps, worst slack -58.2 ps. The
worst path (16 cells): the table-access index register ``u_tables.ta_idx_r[0]`` through a
small select onto the tables' shared write address bit 0, then a chain of 14 placement
buffers to the write mask of a tile of table 4. In a packed register-file array the RAM map
decodes each tile's write mask from the low write-address bits in the cycle of the write, so
that bit drives the mask pins of every tile of the array. The resolver met 625 MHz after
placement at commit ec10f9a (+330.4 ps, before the register-file packing); it misses now by
58 ps. Not corrected in this revision.

Prefix engine laid out, ``make pnr PNR_UNITS=lpm``
-------------------------------------------------

On the RTL of this release after its branches were joined (commit 9a5932a: the common
table-access front end in the prefix engine), Lab-min, one config and SDC as every unit:
``pnr_check: PASS``: 0 router DRC violations, 4,810 signal nets, none unrouted; setup +547.2
ps at the slow corner (WC) and +973.7 ps at the fast corner (BC); hold +89.8 ps (WC) and
+18.6 ps (BC). The run took about 41 minutes with three threads beside a CI run (detailed
routing 20 minutes 53 seconds). Four earlier runs on commit c584061 reached detailed routing
(3 violations left in the first) and were each ended by the kernel when the machine ran out
of memory; no flow setting was changed for the fifth.

Units changed in this release, figures of the unit runs
--------------------------------------------------------

Each unit alone on its own branch of this release's work, before the branches were joined
(the commits named are of those branches). Cells after synthesis with RAM macros; no timing
at the synthesis step.

.. list-table::
   :header-rows: 1

   * - Unit, configuration
     - Before
     - After
     - Make target, what changed
   * - EM, Lab-min
     - 49,866 cells, 7,906 flip-flops
     - 36,724 cells, 6,684 flip-flops, 5,439.8 um2 (commit cf574fa)
     - ``make synth-unit UNIT=em UNIT_STEP=synth ITA_CFG=lab``; one copy of each table in
       flops read by both lookups through one-hot multiplexers (exact-match chapter,
       "Entry storage")
   * - EM, Edge-switch
     - 94,183 cells, 514 macros, 151,674.6 um2 (commit 5a8e4fb)
     - 72,325 cells, 7,893 flip-flops, 322 ``fakeregfile_128x64``, 97,996.6 um2
     - the synthesis step of ``make synth-unit UNIT=em UNIT_STEP=place``; key and destination
       words split, banks with registered read and write fan-out. The placement was stopped
       in global placement (the placer's estimate -1,208 ps at 63 % overflow, routability
       iterations not converging): no placed figure
   * - QM, Edge-switch
     - 146,556 cells, 704 macros
     - 113,408 cells, 9,087 flip-flops, 130 macros (56 ``fakeram7_2048x39``, 74
       ``fakeregfile_128x64``), 221,472.7 um2 (commit 1b426ff)
     - ``make synth-unit UNIT=qm UNIT_STEP=synth``; head store, banked one-port descriptor
       RAM with a write buffer (queue manager chapter). The placement was stopped in global
       placement; the floorplan's worst slack, -1,483 ps, is the free list's write data
       driving 131 register-file pins unbuffered (no repair at the floorplan for units of
       more than 64 macros): no placed figure. The final revision (643d2ba) was not
       synthesized again
   * - QM, Lab-min
     - 17,316 cells
     - 42,451 cells, 4,663 flip-flops, 24 macros (commit 643d2ba)
     - ``make synth-unit UNIT=qm UNIT_STEP=synth ITA_CFG=lab``; past the 40,000 aimed at,
       within 60,000
   * - OBS, Lab-min
     - 196,518 cells, 31,300 flip-flops, 59 macros, 33,450.0 um2
     - 116,299 cells, 15,955 flip-flops, 98 macros, 28,631.7 um2 (commit 1b77b9f)
     - ``make synth-unit UNIT=obs UNIT_STEP=synth ITA_CFG=lab``; the tracer's record store one
       bank per tap, counter and capture RAMs of at least 32 words as register-file tiles;
       past the 60,000 limit (observability chapter, "Size per configuration")
   * - OBS, Edge-switch
     - not measured on the earlier RTL in this release
     - 217,985 cells, 28,191 flip-flops, 155 macros, 55,368.6 um2
     - ``make synth-unit UNIT=obs UNIT_STEP=synth``
   * - RSV, Edge-switch
     - worst setup slack -58.2 ps after placement
     - +189.0 ps after placement, WNS 0, TNS 0; 18,404 cells, 3,580 flip-flops (commit
       e66a358; the later write-enable bound of the port table was not placed)
     - ``make synth-unit UNIT=rsv UNIT_STEP=place``; each table's RAM written through a write
       register of its own
   * - ACL (new), Edge-switch / Lab-min
     - 
     - 711,279 cells, 268,154 flip-flops, 10 macros, 152,981.8 um2 / 40,410 cells, 11,535
       flip-flops, 2 macros, 9,905.6 um2; Lab-min placed: worst setup slack +507.69 ps
       (slow corner, not routed); Edge-switch not timed
     - ``make synth-unit UNIT=acl UNIT_STEP=synth`` (Lab-min ``ITA_CFG=lab``,
       ``UNIT_STEP=place``)
   * - flow hash (new), both
     - 
     - 27,383 cells, 3,030 flip-flops, 4,051.5 um2; floorplan worst slack +841.95 ps
       (Lab-min)
     - ``make synth-unit UNIT=fhash UNIT_STEP=synth``

The ACL and flow-hash runs passed the units' file lists to the flow on the command line; the
unit flow takes them itself since (``syn/unit/config.mk``). The refactors of this release
(the common table-access front end and trace-tap register in LPM, RSV, BM, MCR, PED and ING,
the split of the buffer manager, the RAM FIFO variant in the dispatcher) were not
synthesized again unit by unit: the aggregator, editor and dispatcher and buffer manager
figures of the sections above are of the earlier RTL.

What was not run, and misses
----------------------------

* ``make synth`` (Edge-switch, hierarchical): seven of the twelve units and the top level were
  synthesized in this revision; ING, BM, QM, PED and OBS were not, so the timing step
  ``make synth-sta`` of the assembled switch was not run and ``make synth`` has not passed
  (section "Hierarchical synthesis"). Before placement its worst paths are set by unbuffered
  nets of several hundred loads (the partial check there); whether the assembled switch
  meets 625 MHz after synthesis is not known. The earlier runs in one flow run:
  On commit 0d29575 ``make synth`` stopped at the flow's memory check on the dispatcher
  editor's 4,608-bit register array (corrected since). Two attempts are recorded there; it was
  not run again on commit 5a8e4fb or later (the machine's flow time went to the unit
  placements and the parser's layout).
* Placement of the Edge-switch units (section "Edge-switch units alone, commit 5a8e4fb"): of
  the units not placed since the RAM map and the clock-domain constraints, the queue manager
  was taken into placement and stopped there after 65 minutes (the placer's estimate -2,442
  ps); its fix (the pipelined descriptor RAM) changes the specified dequeue latency and is not
  in this revision. EM, BM, PED, SCH, RSV, LPM, MCR, CTL and OBS were not placed in the
  Edge-switch configuration on this revision (no flow time was left; BM, EM and PED went
  through synthesis only); the aggregator was stopped in macro placement before (its
  floorplan figure is above). Their best figures are those of the table "Units alone,
  Edge-switch configuration (commit ec10f9a)" and of the parser and aggregator above. No
  Edge-switch unit other than the parser and the resolver (commit ec10f9a) has a placed
  figure: the aim of every core unit placed at 625 MHz without negative setup slack is
  missed.
* ``make pnr`` (Lab-min, unit by unit; section "Lab-min layout"): the parser, the control
  unit and the replicator have passed it. The prefix engine reached detailed routing four
  times and each time the kernel stopped the router for lack of memory on the shared
  machine (no routed figure). The resolver, queue manager, scheduler,
  buffer manager, aggregator and dispatcher were not laid out in this revision (the flow time
  went to the prefix engine's restarts); EM (49,772 cells) and OBS (196,636) are past the
  40,000 cells aimed at and were not laid out. The requirement of ``make pnr`` on every unit
  is not met yet.
* The gate-level test (``make gls``): run once on commit c584061's netlist; it fails on the
  X checks (the MAC ports' and the trap stream's ``tlast`` and ``tuser`` are X after reset
  while their ``tvalid`` is 0; the frames and the init sweep pass), section "Gate-level test".
  The netlist of that run has OBS at 196,636 cells; a later, smaller netlist was not run.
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
