# Itasca-ESW

An eight-port, 200 Gb/s shared-buffer Ethernet switch pipeline in hand-written
SystemVerilog: line-rate L2-L4 header parser, exact-match MAC/VLAN lookup, action resolver,
a 1 MiB shared packet buffer, per-port queues and scheduler, and a dispatcher into the MAC
clock domains, with counters and indirect table access through AXI4-Lite.

The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

## Block diagram

```
 rx[p] -> ING ---core bus---> PRS ---words--------------------------> BM ---> QM <--> SCH
 inject ->  |                  |                                      ^  |      |       |
            |                  +--parse result--> RSV <-> EM          |  |      v    dequeue
            |                                      +---descriptor-----+  |   dequeue     |
 tx[p]  <- PED (read contexts, egress FIFOs, core-to-64 gearbox, CDC) <--cells--+ response
 trap   <-/      OBS counter engine <-- event bus         CTL: AXI4-Lite, registers, table access, irq
```

## Configurations

| | Edge-switch (`ita_esw_edge`) | Lab-min (`ita_esw_lab`) |
|---|---|---|
| MAC ports | 8 x 25G | 4 |
| core word | 512 bit at 625 MHz | 128 bit |
| queues per port | 8 | 4 |
| buffer | 1 MiB (16,384 cells) | 16 KiB (256 cells) |
| MAC table / CAM | 16K / 32 | 64 / 4 |
| largest frame | 9,216 B | 2,048 B |

## Using it

```
make lint test elab      # the CI targets: lint both configurations, all tests, Yosys checks
make test TB=prs CFG=lab # one testbench in one configuration
make corpus              # regenerate the scapy corpus in tests/cases/
```

Tools: Verilator 5, slang, Yosys with read_slang, Verible, Python 3 with scapy
(`dv/corpus/requirements.txt`). `.ci/run` installs the Python packages and runs the
command above.

## Features that work

This list names only what the tests in `make test` exercise at the top level.

(Filled in as units are integrated.)

## Measured results

Each figure names the make target and run that printed it.

(Filled in as measurements run.)

## Known issues

(Listed as they are found; see also `dv/known_failures.txt`.)
