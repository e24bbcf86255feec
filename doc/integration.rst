Integration
===========

This chapter is for the SoC integrator: the top-level ports, clocks and resets, the file
lists, the RAM map and the synthesis settings.

Top levels
----------

``ita_esw`` is the parameterized top (parameter ``CFG`` of type ``ita_cfg_pkg::cfg_t`` and
``AXI_ADDR_W``, 16). ``ita_esw_edge`` and ``ita_esw_lab`` elaborate it with the two shipped
configurations and have the same ports with the port count fixed.

.. list-table::
   :header-rows: 1

   * - port
     - domain
     - meaning
   * - ``i_core_clk``, ``i_core_rst_n``
     - core
     - core clock (625 MHz) and its active-low reset
   * - ``i_ctrl_clk``, ``i_ctrl_rst_n``
     - ctrl
     - control clock (200 MHz) and reset
   * - ``i_rx_clk[p]``, ``i_rx_rst_n[p]``, ``i_tx_clk[p]``, ``i_tx_rst_n[p]``
     - rx[p], tx[p]
     - MAC clocks (390.625 MHz) and resets, one pair per port
   * - ``i_rx_tvalid/tdata/tkeep/tlast/tuser[p]``
     - rx[p]
     - ingress AXI4-Stream, 64 bit, no tready; tuser on the last beat marks a MAC error;
       byte 0 of a frame in ``tdata[7:0]`` of its first beat; tkeep contiguous from bit 0,
       partial only on the last beat; frames exclude the FCS
   * - ``o_tx_tvalid/tdata/tkeep/tlast/tuser[p]``, ``i_tx_tready[p]``
     - tx[p]
     - egress AXI4-Stream; tuser on the last beat asks the MAC to abort the frame
   * - ``i_tx_pause[p]``
     - tx[p]
     - level synchronous to ``i_tx_clk[p]``, 1 = start no new frame on the port
   * - ``i_inj_*``, ``o_inj_tready``
     - ctrl
     - CPU inject AXI4-Stream slave; every frame starts with the 16-byte inject header
   * - ``o_trap_*``, ``i_trap_tready``
     - ctrl
     - CPU trap AXI4-Stream master; every frame starts with the 16-byte trap header
   * - ``i_axi_*``, ``o_axi_*``
     - ctrl
     - AXI4-Lite slave, 32-bit data (:doc:`registers`)
   * - ``o_irq``
     - ctrl
     - level interrupt, active high

The inject and trap header layouts are given in ``rtl/pkg/ita_pkg.sv`` and in
:doc:`interfaces`.

Resets
------

Each domain's reset input is synchronized inside by ``ita_reset_sync`` (asynchronous
assertion, release after two clock edges). The resets may be asserted and released in any
order and at any time; traffic may run. Each reset input must be held low for at least two
cycles of the slowest clock of the block (``ctrl_clk``: 10 ns at 200 MHz): a reset of one side
of a clock-domain crossing also resets the other side, and both sides must clear their
pointers before either leaves reset. A shorter pulse can leave a crossing FIFO with stale
pointers. Software waits for the init-done status bit before it
programs tables; frames that arrive before it are dropped and counted.

A reset synchronizer's output asserts without a clock, at any point of its clock's period.
Where a crossing cell (``ita_async_fifo``, ``ita_cdc_handshake``) takes the other side's
reset through its own reset synchronizer, that reset is only the synchronous reset of the
side's pointers, toggles and valid flags, all of which it clears; the data registers that it
does not clear are loaded under those registers, never under the reset. Where a unit acts on another domain's reset with
state that reset does not clear, it takes the reset synchronizer's output through a two-flop
synchronizer (``ita_sync_2ff``) first, so that all those registers take the level at the
same edge: the aggregator's abort of the frames it scheduled from a source in reset, the
transmit side's abort beat at a core reset, the egress port's count of frames lost to a
port reset, and the control unit's SLVERR answers at a core reset and its request-state
reset at a control reset. The level follows the reset's assertion by two or three cycles of
that clock and its release by two more; the units' chapters state why their guarantees hold
with that delay.

File lists
----------

``rtl/ita_esw.f`` lists the whole design for tools that read ``-F`` file lists (paths relative
to each list file): Verilator, slang and Yosys's ``read_slang``. ``syn/flist.sh`` expands it
to absolute paths for the OpenROAD flow.

RAMs
----

Every memory is an instance of ``ita_ram_1p`` (one port), ``ita_ram_1r1w`` (one read, one
write, one clock) or ``ita_ram_2c`` (one read, one write, two clocks). Their bodies are the
simulation models and the flop implementation. With the define ``ITA_ASAP7`` (set by the
flow settings in ``syn/``), the RAM map (``syn/ram/ita_ram_map_pkg.sv``) builds an array from
the ASAP7 platform's macros instead of flops:

* an array above 4,096 bits always: ``ita_ram_1p`` in the one-port macros
  ``fakeram7_256x256``, ``64x256``, ``2048x39``, ``256x32`` or ``128x64``, the shape whose
  tiles take the least area with the placement halo of 2 um a side (for example the buffer
  manager's 128-bit bank RAMs: 2,048 x 39 tiles for the Edge-switch's 8,192 cells,
  128 x 64 tiles for Lab-min's 128); ``ita_ram_1r1w`` and ``ita_ram_2c`` in the
  register-file macros;
* an array of 4,096 bits or fewer and at least 16 words, of any of the three wrappers, in the
  register-file macros when their area, with the placement halo of 2 um a side, is at most
  two thirds of that of the flop array (0.45 um2 a bit: flip-flop, write-enable multiplexer
  and share of the read multiplexer); else flops. A one-port array then uses the read and
  the write port of the macro for its one access.

The register-file macros are ``fakeregfile_32x46``, ``64x64`` and ``128x64`` (one read and one
write port, separate read and write clocks, tied together for ``ita_ram_1r1w`` and
``ita_ram_1p``, and a write mask). The map picks the shape whose tiles take the least area.
A narrow array is packed: K = 2, 4, ... words share one macro word of K times their width
(at most 64 bits), the write mask writes one of them and the low read-address bits, held in a
register of the read clock, select one after the macro; K is the one that gives the least
tile area. The upper address bits select the tile; the read data of the tile read last is
selected by a registered tile index. The read latency stays one cycle.

The platform has no behavioural models of its macros; ``syn/ram/models/`` holds models
written for this project, used only for gate-level simulation. A read of the word written on
the same edge returns the old word in both the wrapper and the macro models.

Gate-level simulation of a synthesized netlist takes these macro models, the platform's
standard-cell models (``verilog/stdcell``: the RVT files and ``empty.v``) and a simulator
that drives the delayed data and clock signals of the cells' timing checks: the platform's
flip-flops take D and CLK only through them. Icarus Verilog 13 does; Icarus 12 leaves them
undriven and every flip-flop at X. ``make gls`` runs the project's gate-level test this way
on the Lab-min netlist of ``make synth-lab`` (chapter "Implementation", section
"Gate-level test").

Synthesis and layout
--------------------

``syn/ita_esw.sdc`` defines the clocks (core 1,600 ps, ports 2,560 ps, control 5,000 ps), each
with a clock uncertainty of 50 ps for setup and 25 ps for hold, and puts on every data port,
against its own clock, a maximum input or output delay of 20 percent of the period and a
minimum of 0; data inputs are driven by ``BUFx2``, outputs loaded by four of its inputs. The
unit constraints (``syn/unit/ita_unit.sdc``) follow the same rules. The domains are asynchronous to each other and are not cut by clock groups: every
crossing is one of the common cells, and the constraints find them by their register names:

* the first flop of every two-flop synchronizer (``ita_sync_2ff`` register ``meta_r``, in
  the instances named ``*_sync`` and ``*_lvl``), that is the gray-coded FIFO pointers, the
  handshake request and acknowledge toggles and the synchronized levels;
* the handshake data register (``ita_cdc_handshake``, ``src_data_r`` to ``dst_data_r``);
* the storage of a gray-pointer FIFO built in flops (``ita_async_fifo``, the flop array of its
  ``ita_ram_2c`` to its read register).

Each gets a maximum delay, data path only (clock latency ignored, no hold check), of the
shortest clock period of the block, 1,600 ps, so that the bits of a gray pointer arrive
within one cycle of either clock of each other. The asynchronous reset pins of the reset
synchronizers (``ita_reset_sync``) are a false path: the reset asserts asynchronously by design
and its release is retimed by the synchronizer's two flops. Any other path between two clocks
is timed as a synchronous path, so an unsynchronized crossing shows as a failing path. An
integrator who renames these instances keeps the patterns in step; with more than one clock
and no synchronizer found the constraints stop with an error.

``syn/edge/config.mk`` and ``syn/lab/config.mk`` are the OpenROAD-flow settings of the whole
design (slang front end, ``-noabc``, the macros above, slow and fast corners, each unit kept
as its own module for the per-unit table); ``syn/unit/config.mk`` and ``syn/unit/ita_unit.sdc``
serve one unit alone, in either configuration. ``make synth`` synthesizes and times the
Edge-switch configuration, ``make synth-lab`` synthesizes Lab-min, ``make pnr`` lays Lab-min
out unit by unit. None of them runs in the per-landing CI; the implementation chapter
(:doc:`implementation`) gives what was run and its figures.
