# Itasca-ESW build: lint, test, elab (the CI targets), and the corpus generator.
#
#   make lint sw test elab       what CI runs
#   make test TB=prs CFG=lab     one testbench, one configuration
#   make corpus                  regenerate tests/cases/ with scapy
#
# Every build product goes under $(BUILD). A testbench registers itself in a file
# dv/tb/<name>/tb.mk: it appends its name to TB_NAMES and sets <tb>_TOP (top module),
# <tb>_FILES (file lists), <tb>_CFGS (edge, lab), <tb>_RUNS (runs in every configuration),
# optionally <tb>_RUNS_<cfg> (runs in one configuration), <tb>_ARGS_<run> and
# <tb>_ARGS_<run>_<cfg> (plusargs) and <tb>_VFLAGS (extra Verilator options).

SHELL := /bin/bash
BUILD ?= build
CFGS ?= edge lab
CFG ?= $(CFGS)
TB ?=
JOBS ?= $(shell nproc)
SEED ?= 1

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3

TOP_edge := ita_esw_edge
TOP_lab := ita_esw_lab
CFG_edge := ita_cfg_pkg::CFG_EDGE
CFG_lab := ita_cfg_pkg::CFG_LAB

RTL_F := rtl/ita_esw.f
SV_SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

.PHONY: all lint lint-verilator lint-slang lint-format test elab formal mutants corpus \
  corpus-check clean synth synth-sta synth-edge-top synth-lab synth-lab-sta synth-unit pnr \
  gls cover-points coverage
all: lint sw test elab

# ---------------------------------------------------------------------------------------------
# lint: Verilator -Wall and slang on each shipped configuration, Verible format check
# ---------------------------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@set -e; for c in $(CFGS); do \
	  top=$$( [ $$c = edge ] && echo $(TOP_edge) || echo $(TOP_lab) ); \
	  echo "lint: verilator -Wall $$top"; \
	  $(VERILATOR) --lint-only -Wall --timing lint/verilator.vlt -F $(RTL_F) --top-module $$top; \
	done

lint-slang:
	@set -e; for c in $(CFGS); do \
	  top=$$( [ $$c = edge ] && echo $(TOP_edge) || echo $(TOP_lab) ); \
	  echo "lint: slang $$top"; \
	  $(SLANG) -q --error-limit=50 -F $(RTL_F) --top $$top; \
	done

lint-format:
	@echo "lint: verible-verilog-format --verify on $(words $(SV_SOURCES)) files"
	@fail=0; for f in $(SV_SOURCES); do \
	  if ! $(VERIBLE_FORMAT) --flagfile=lint/verible_format.flags --verify $$f >/dev/null 2>&1; \
	  then echo "lint: format differs: $$f"; fail=1; fi; \
	done; exit $$fail

# ---------------------------------------------------------------------------------------------
# elab: Yosys reads the whole design per configuration and checks it structurally
# ---------------------------------------------------------------------------------------------
elab:
	@set -e; mkdir -p $(BUILD)/elab; for c in $(CFGS); do \
	  top=$$( [ $$c = edge ] && echo $(TOP_edge) || echo $(TOP_lab) ); \
	  echo "elab: yosys read_slang $$top"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$$c.log -c syn/elab.tcl -- $(RTL_F) $$top $(BUILD)/elab/$$c.log \
	    || { echo "elab: FAILED $$top, see $(BUILD)/elab/$$c.log"; exit 1; }; \
	done

# ---------------------------------------------------------------------------------------------
# test: every registered testbench, each shipped configuration it lists, each run it lists
# ---------------------------------------------------------------------------------------------
TB_NAMES :=
include $(sort $(wildcard dv/tb/*/tb.mk))

SEL_TBS := $(if $(TB),$(filter $(TB),$(TB_NAMES)),$(TB_NAMES))
ifneq ($(TB),)
ifeq ($(SEL_TBS),)
$(error no testbench named '$(TB)'; registered: $(TB_NAMES))
endif
endif

# The C++ of the models: the code that runs every cycle at -O1 (OPT_FAST; OPT_GLOBAL: the
# Verilator run-time library), the code that runs once (OPT_SLOW: construction, initial
# settling, the registration of the coverage points) without optimization, as Verilator's own
# default has it. At -O1 gcc takes about 25 minutes on the single function that registers the
# Lab-min top level's 21,000 line and branch points, against 25 s without optimization.
VFLAGS_TEST := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 --build-jobs 2 \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW= \
  lint/verilator.vlt dv/coverage/rtl_only.vlt
# COV=1: line and branch coverage (--coverage-line) in every testbench's build, and every run
# writes its coverage data to $(BUILD)/test/<tb>_<cfg>/<run>.dat (read by make coverage); CI
# builds and runs the tests so, once. dv/coverage/rtl_only.vlt keeps the points to the RTL.
COV ?=
ifneq ($(COV),)
VFLAGS_TEST += --coverage-line
endif
# A change of the options above (COV among them) rebuilds the benches: the binaries depend on
# a file holding the options, rewritten only when they differ.
VFLAGS_STAMP := $(BUILD)/test/vflags.txt
$(VFLAGS_STAMP): FORCE
	@mkdir -p $(@D)
	@echo '$(VFLAGS_TEST)' | cmp -s - $@ || echo '$(VFLAGS_TEST)' > $@
.PHONY: FORCE
FORCE:

# $(1) testbench, $(2) configuration
define tb_build_rule
$(BUILD)/test/$(1)_$(2)/V$($(1)_TOP): $$(shell find rtl dv -type f -name '*.sv' -o -name '*.f' -o -name '*.svh' -o -name '*.vlt') \
  lint/verilator.vlt $(VFLAGS_STAMP)
	@mkdir -p $(BUILD)/test/$(1)_$(2)
	@echo "build: $(1) [$(2)]"
	@$(VERILATOR) $(VFLAGS_TEST) $($(1)_VFLAGS) +define+ITA_CFG=$(CFG_$(2)) \
	  -Mdir $(BUILD)/test/$(1)_$(2)/obj $($(1)_FILES) --top-module $($(1)_TOP) \
	  -o ../V$($(1)_TOP) > $(BUILD)/test/$(1)_$(2)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/test/$(1)_$(2)/build.log; exit 1; }
endef

# $(1) testbench, $(2) configuration, $(3) run name; plusargs in $(1)_ARGS_$(3)
define tb_run_rule
$(BUILD)/test/$(1)_$(2)/$(3).result: $(BUILD)/test/$(1)_$(2)/V$($(1)_TOP)
	@dv/run_test.sh $(BUILD)/test/$(1)_$(2) V$($(1)_TOP) $(3) "$(1)/$(2)/$(3)" \
	  $($(1)_ARGS_$(3)) $($(1)_ARGS_$(3)_$(2)) \
	  $(if $(COV),+verilator+coverage+file+$(BUILD)/test/$(1)_$(2)/$(3).dat)
TEST_RESULTS += $(BUILD)/test/$(1)_$(2)/$(3).result
endef

TEST_RESULTS :=
# A testbench's runs are <tb>_RUNS in every configuration plus <tb>_RUNS_<cfg> in that one.
$(foreach t,$(SEL_TBS),$(foreach c,$(filter $(CFG),$($(t)_CFGS)), \
  $(eval $(call tb_build_rule,$(t),$(c))) \
  $(foreach r,$($(t)_RUNS) $($(t)_RUNS_$(c)),$(eval $(call tb_run_rule,$(t),$(c),$(r))))))

test:
	@rm -f $(TEST_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) test-run || true
	@dv/summarize.sh $(TEST_RESULTS)

# Order of the runs for make -j. The runs a testbench lists in <tb>_FIRST (as <cfg>/<run>:
# its longest runs) should start as soon as their build is done: make -j starts the
# prerequisites of test-run in their order, but a run met while its build was still going is
# taken up again only in make's next pass over the list, after the runs met for the first time.
# So the builds of those runs come first, then every other run, then the listed runs and
# right after them the other runs of their builds.
TEST_FIRST := $(foreach t,$(SEL_TBS),$(foreach r,$($(t)_FIRST), \
  $(filter $(BUILD)/test/$(t)_$(r).result,$(TEST_RESULTS))))
TEST_FIRST_DIRS := $(sort $(dir $(TEST_FIRST)))
TEST_FIRST_BINS := $(foreach t,$(SEL_TBS),$(foreach c,$($(t)_CFGS), \
  $(if $(filter $(BUILD)/test/$(t)_$(c)/,$(TEST_FIRST_DIRS)), \
  $(BUILD)/test/$(t)_$(c)/V$($(t)_TOP))))
TEST_LATE := $(filter $(addsuffix %,$(TEST_FIRST_DIRS)),$(TEST_RESULTS))

.PHONY: test-run
test-run: $(TEST_FIRST_BINS) \
  $(filter-out $(TEST_LATE),$(TEST_RESULTS)) $(TEST_FIRST) $(filter-out $(TEST_FIRST),$(TEST_LATE))

# cover-points: the bins hit by the top-level runs' covergroups (after make test TB=top)
cover-points:
	dv/tb/top/cov_report.sh $(BUILD)/test/top_edge $(BUILD)/test/top_lab

# coverage: after make test COV=1 with the same BUILD, TB and CFG, the line and branch coverage
# of the RTL (rtl/) merged over those runs, per unit and whole, against 90 % with the
# exclusions of dv/coverage/exclusions.txt and the known shortfalls of
# dv/coverage/shortfalls.txt (dv/coverage/cov_rtl.sh), and the test plan's cover points, each
# hit by some top-level run (dv/coverage/cov_points.sh). Fails on a missing data file (but for
# a known failing run, which writes none when it ends on an error), a line it cannot read, a
# figure below 90 % that is not a listed shortfall or is below its listed figure, or a cover
# point not hit.
.PHONY: coverage
coverage:
	@st=0; \
	dv/coverage/cov_rtl.sh $(BUILD)/coverage dv/coverage/exclusions.txt \
	  dv/coverage/shortfalls.txt dv/known_failures.txt $(TEST_RESULTS) || st=1; \
	dv/coverage/cov_points.sh doc/testplan_top.rst \
	  $(sort $(dir $(filter $(BUILD)/test/top_%,$(TEST_RESULTS)))) || st=1; \
	if [ $$st -ne 0 ]; then echo "coverage: FAILED"; exit 1; fi; echo "coverage: PASS"

# ---------------------------------------------------------------------------------------------
# sw: the C driver and register header (sw/) compiled with warnings as errors, as C99 and as
# C++ (the top-level test "driver" links it into the simulation through DPI-C)
# ---------------------------------------------------------------------------------------------
SW_CC ?= gcc
SW_CXX ?= g++
SW_WARN := -Wall -Wextra -Werror
.PHONY: sw
sw:
	@mkdir -p $(BUILD)/sw
	$(SW_CC) -std=c99 -pedantic -O2 $(SW_WARN) -c sw/ita_esw_drv.c -o $(BUILD)/sw/ita_esw_drv.o
	$(SW_CXX) -x c++ -std=c++17 -O2 $(SW_WARN) -c sw/ita_esw_drv.c -o $(BUILD)/sw/ita_esw_drv_cxx.o
	@echo "sw: sw/ita_esw_drv.c compiled as C99 and C++ without warnings"

# ---------------------------------------------------------------------------------------------
# formal: SymbiYosys proofs of the small control cells (dv/formal); every task must end PASS
# ---------------------------------------------------------------------------------------------
formal:
	dv/formal/run_formal.sh $(BUILD)

# ---------------------------------------------------------------------------------------------
# mutants: the deliberate test bugs of dv/mutants/mutants.tsv, each applied to a copy of the
# project under $(BUILD)/mutants and run against its test; needs the results of make test in
# the same BUILD (the unmutated baseline of every test named there)
# ---------------------------------------------------------------------------------------------
MUTANT_JOBS ?= $(shell echo $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )))
mutants:
	dv/mutants/run_mutants.sh $(BUILD) $(MUTANT_JOBS)

# ---------------------------------------------------------------------------------------------
# corpus: the scapy-built directed cases in tests/cases/
# ---------------------------------------------------------------------------------------------
corpus:
	$(PYTHON) -m pip install --quiet -r dv/corpus/requirements.txt
	$(PYTHON) dv/corpus/gen_corpus.py --out tests/cases

# The committed corpus must equal what its generator writes now.
corpus-check:
	@rm -rf $(BUILD)/corpus && mkdir -p $(BUILD)/corpus
	$(PYTHON) dv/corpus/gen_corpus.py --out $(BUILD)/corpus
	diff -r $(BUILD)/corpus tests/cases
	@echo "corpus-check: tests/cases matches its generator"

# ---------------------------------------------------------------------------------------------
# synth / pnr: the OpenROAD flow on ASAP7 (outside the per-landing CI)
# ---------------------------------------------------------------------------------------------
# FLOW_HOME is the OpenROAD-flow-scripts flow folder, taken from the environment.
# $(1): settings folder under syn/; $(2): work folder under $(BUILD)/flow (default $(1)).
FLOW = $(if $(FLOW_HOME),,$(error FLOW_HOME is not set: the OpenROAD flow folder))$(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile NUM_CORES=$(JOBS) \
  FLOW_VARIANT=ita WORK_HOME=$(abspath $(BUILD))/flow/$(or $(2),$(1)) DESIGN_CONFIG=$(abspath syn/$(1)/config.mk)
STA ?= sta
# Endpoints whose worst paths make synth searches for paths that cross units.
SYNTH_NPATHS ?= 5000
# Cells after synthesis up to which a unit of Lab-min can be laid out alone on the flow
# machine (the architecture's closure decisions: at most 60,000, 40,000 aimed at).
UNIT_CELLS_MAX := 60000
UNIT_CELLS_AIM := 40000

# Per-unit table of a whole-design synthesis: $(1) settings folder, $(2) top module.
define UNIT_TABLE
	@d=$(abspath $(BUILD))/flow/$(1); \
	syn/unit_table.sh $$d/reports/asap7/$(2)/ita/synth_stat.txt > $$d/units.txt \
	  || { echo "$@: FAILED: no per-unit table"; exit 1; }; \
	cat $$d/units.txt
endef

# Slow-corner setup timing of a whole-design netlist with the paths that cross units
# (syn/synth_sta.tcl, OpenSTA): $(1) settings folder, $(2) top module. Fails on a missing
# report and on a negative worst slack. $(3): the netlists to read (default: the flow's
# synthesized netlist of the design).
define SYNTH_STA
	@command -v $(STA) >/dev/null || { echo "$@: FAILED: OpenSTA ($(STA)) not found"; exit 1; }
	@d=$(abspath $(BUILD))/flow/$(1); r=$$d/results/asap7/$(2)/ita; \
	rm -rf $$d/sta; \
	libs=$$($(call FLOW,$(1)) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
	[ -n "$$libs" ] || { echo "$@: FAILED: the flow gave no library list"; exit 1; }; \
	ITA_LIBS="$$libs" ITA_NETLIST="$(or $(3),$$r/1_2_yosys.v)" ITA_TOP=$(2) \
	  ITA_SDC=$(abspath syn/ita_esw.sdc) ITA_OUT=$$d/sta ITA_NPATHS=$(SYNTH_NPATHS) \
	  $(STA) -no_init -no_splash -exit syn/synth_sta.tcl > $$d/sta.log 2>&1; \
	for f in timing.rpt cross.rpt summary.txt; do \
	  [ -s $$d/sta/$$f ] || { echo "$@: FAILED: $$d/sta/$$f missing (see $$d/sta.log)"; exit 1; }; \
	done; \
	cat $$d/sta/summary.txt; echo "$@: reports in $$d/sta"; \
	ws=$$(awk '$$1 == "worst_slack_ps" { print $$2 }' $$d/sta/summary.txt); \
	[ -n "$$ws" ] || { echo "$@: FAILED: worst slack not reported"; exit 1; }; \
	awk -v ws=$$ws 'BEGIN { exit !(ws + 0 < 0) }' && { echo "$@: negative worst slack"; exit 1; }; true
endef

# make synth: the Edge-switch synthesized hierarchically (the architecture's closure
# decisions): each unit of SYNTH_UNITS in its own flow run (syn/unit/config.mk with ITA_CFG =
# edge, the unit's wrapper as top, work folder $(BUILD)/flow/edge_units), the top level in
# one more run with every unit a black box (syn/edge/config.mk, work folder
# $(BUILD)/flow/edge), then the per-unit table (syn/hier_table.sh) and one OpenSTA run
# (syn/synth_sta.tcl) that links the top netlist with every unit's netlist and times the
# assembled switch against syn/ita_esw.sdc at the slow corner. The flow runs are separate
# targets, so make -j2 synth runs two of them side by side; a unit whose sources did not
# change is not synthesized again. Fails on a missing netlist, a missing report section and
# a negative worst slack.
SYNTH_UNITS := ctl ing prs rsv lpm em bm mcr qm sch ped obs
EDGE_UNIT_WORK = $(abspath $(BUILD))/flow/edge_units
EDGE_UNIT_NET = $(EDGE_UNIT_WORK)/results/asap7/ita_unit_$(1)/ita/1_2_yosys.v
EDGE_TOP_DIR = $(abspath $(BUILD))/flow/edge
EDGE_TOP_NET = $(EDGE_TOP_DIR)/results/asap7/ita_esw_edge/ita/1_2_yosys.v

synth-edge-top:
	$(call FLOW,edge) $(EDGE_TOP_NET)

synth-edge-unit-%:
	$(call FLOW,unit,edge_units) UNIT=$* ITA_CFG=edge $(call EDGE_UNIT_NET,$*)

synth: synth-edge-top $(addprefix synth-edge-unit-,$(SYNTH_UNITS))
	$(MAKE) --no-print-directory synth-sta

# The table and the timing step of make synth alone, on the netlists that the flow runs
# left. Each unit's netlist is copied with its wrapper's module (ita_unit_<unit>, whose
# ports are the unit's) renamed to the unit's module (ita_<unit>), the cell type of the
# unit's instance in the top netlist.
synth-sta:
	@syn/hier_table.sh $(EDGE_UNIT_WORK) \
	  $(EDGE_TOP_DIR)/reports/asap7/ita_esw_edge/ita/synth_stat.txt \
	  $(SYNTH_UNITS) > $(EDGE_TOP_DIR)/units.txt || { cat $(EDGE_TOP_DIR)/units.txt; \
	  echo "$@: FAILED: per-unit table"; exit 1; }; cat $(EDGE_TOP_DIR)/units.txt
	@rm -rf $(EDGE_TOP_DIR)/netlists && mkdir -p $(EDGE_TOP_DIR)/netlists; \
	for u in $(SYNTH_UNITS); do \
	  n=$(call EDGE_UNIT_NET,$$u); \
	  [ -s $$n ] || { echo "$@: FAILED: $$n missing"; exit 1; }; \
	  sed "s/^module ita_unit_$$u(/module ita_$$u(/" $$n > $(EDGE_TOP_DIR)/netlists/ita_$$u.v; \
	  grep -q "^module ita_$$u(" $(EDGE_TOP_DIR)/netlists/ita_$$u.v \
	    || { echo "$@: FAILED: no module ita_unit_$$u in $$n"; exit 1; }; \
	done; \
	[ -s $(EDGE_TOP_NET) ] || { echo "$@: FAILED: $(EDGE_TOP_NET) missing"; exit 1; }; \
	cp $(EDGE_TOP_NET) $(EDGE_TOP_DIR)/netlists/ita_esw_edge.v
	$(call SYNTH_STA,edge,ita_esw_edge,$(EDGE_TOP_DIR)/netlists/ita_*.v)

# make synth-lab: Lab-min whole design through synthesis, its per-unit table and its timing
# (as make synth); fails when a unit is past $(UNIT_CELLS_MAX) cells, the size up to which
# the layout takes it alone.
synth-lab:
	$(call FLOW,lab) synth
	$(call UNIT_TABLE,lab,ita_esw_lab)
	@awk -v max=$(UNIT_CELLS_MAX) -v aim=$(UNIT_CELLS_AIM) \
	  'NR > 1 && $$1 != "all" && $$1 != "top" && $$2 > max { \
	  printf "synth-lab: %s has %d cells, past %d\n", $$1, $$2, max; bad = 1; next } \
	  NR > 1 && $$1 != "all" && $$1 != "top" && $$2 > aim { \
	  printf "synth-lab: note: %s has %d cells, past the %d aimed at\n", $$1, $$2, aim } \
	  END { exit bad }' $(abspath $(BUILD))/flow/lab/units.txt; st=$$?; \
	$(MAKE) --no-print-directory synth-lab-sta; exit $$(( st | $$? ))

synth-lab-sta:
	$(call SYNTH_STA,lab,ita_esw_lab)

# make gls: the gate-level test of Lab-min (dv/gls/ita_gls_tb.sv): the netlist that make
# synth-lab leaves in its result folder, the project's RAM macro models (syn/ram/models) and
# the platform's standard-cell models (verilog/stdcell: the RVT files and empty.v) in Icarus
# Verilog, from X through reset, the init sweep, table writes and bridged frames. Icarus 13
# or later: the platform's sequential cells connect their data and clock through the delayed
# signals of their timing checks, which Icarus drives from version 13 on (version 12, the
# Debian package, leaves them undriven and every flip-flop at X). The target installs the
# Debian package when no iverilog is found and fails on an older version, a missing netlist
# or model, and a run without "gls: PASS" as its last line. It does not run synthesis itself
# (make synth-lab first).
IVERILOG ?= iverilog
VVP ?= vvp
GLS_NETLIST = $(abspath $(BUILD))/flow/lab/results/asap7/ita_esw_lab/ita/1_2_yosys.v
GLS_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
gls:
	@command -v $(IVERILOG) >/dev/null || { echo "gls: no $(IVERILOG): installing iverilog"; \
	  apt-get update -qq && apt-get install -y -qq iverilog >/dev/null; } \
	  || { echo "gls: FAILED: iverilog missing"; exit 1; }
	@v=$$($(IVERILOG) -V 2>&1 | sed -n 's/^Icarus Verilog version \([0-9]*\)\..*/\1/p'); \
	[ -n "$$v" ] && [ "$$v" -ge 13 ] || { echo "gls: FAILED: Icarus Verilog 13 or later needed" \
	  "(found: $$($(IVERILOG) -V 2>&1 | head -n 1))"; exit 1; }
	@[ -n "$(FLOW_HOME)" ] || { echo "gls: FAILED: FLOW_HOME is not set"; exit 1; }
	@[ -s $(GLS_NETLIST) ] || { echo "gls: FAILED: $(GLS_NETLIST) missing (make synth-lab)"; \
	  exit 1; }
	@for f in $(wildcard $(GLS_CELLS)/*RVT*.v) $(GLS_CELLS)/empty.v \
	  $(wildcard syn/ram/models/*.v); do \
	  [ -s $$f ] || { echo "gls: FAILED: $$f missing"; exit 1; }; done; \
	ls $(GLS_CELLS)/*RVT*.v >/dev/null && ls syn/ram/models/*.v >/dev/null \
	  || { echo "gls: FAILED: cell or RAM models missing"; exit 1; }
	@mkdir -p $(BUILD)/gls
	$(IVERILOG) -g2012 -s ita_gls_tb -o $(BUILD)/gls/ita_gls_tb.vvp dv/gls/ita_gls_tb.sv \
	  $(GLS_NETLIST) syn/ram/models/*.v $(GLS_CELLS)/*RVT*.v $(GLS_CELLS)/empty.v \
	  > $(BUILD)/gls/compile.log 2>&1 || { tail -n 20 $(BUILD)/gls/compile.log; \
	  echo "gls: FAILED: compile"; exit 1; }
	@s=$$(date +%s); $(VVP) -n $(BUILD)/gls/ita_gls_tb.vvp > $(BUILD)/gls/run.log 2>&1; \
	rc=$$?; grep '^gls:' $(BUILD)/gls/run.log; \
	echo "gls: run time $$(( $$(date +%s) - s )) s"; \
	[ $$rc -eq 0 ] && [ "$$(grep '^gls:' $(BUILD)/gls/run.log | tail -n 1)" = "gls: PASS" ] \
	  || { echo "gls: FAILED (log $(BUILD)/gls/run.log)"; exit 1; }

# make pnr: the unit-by-unit layout of Lab-min, one settings file (syn/unit/config.mk with
# ITA_CFG = lab) and one SDC (syn/unit/ita_unit.sdc) for every unit, each through detailed
# routing and the final report, then syn/unit/pnr_check.tcl per unit: every net routed, no
# router DRC violation, no negative setup or hold slack at the slow and fast corners.
# PNR_UNITS selects the units (default: all of them).
PNR_UNITS ?= prs em lpm rsv qm sch ing bm ped obs mcr ctl
pnr:
	@set -e; for u in $(PNR_UNITS); do \
	  echo "pnr: unit $$u"; \
	  $(call FLOW,unit,pnr) UNIT=$$u ITA_CFG=lab finish; \
	  r=$(abspath $(BUILD))/flow/pnr/reports/asap7/ita_unit_$$u/ita/pnr_check.txt; rm -f $$r; \
	  $(call FLOW,unit,pnr) UNIT=$$u ITA_CFG=lab run RUN_SCRIPT=$(abspath syn/unit/pnr_check.tcl) \
	    RUN_LOG_NAME_STEM=pnr_check; \
	  [ -f $$r ] || { echo "pnr: FAILED: $$u: $$r missing"; exit 1; }; \
	  tail -n 1 $$r | grep -qx "pnr_check: PASS" || { echo "pnr: FAILED: unit $$u"; exit 1; }; \
	done; echo "pnr: PASS: $(PNR_UNITS)"

# synth-unit: one unit alone, Edge-switch configuration (Lab-min with ITA_CFG=lab), ASAP7
# slow corner, through flow step UNIT_STEP (synth, floorplan, place, cts or grt); UNIT = prs
# em lpm rsv qm sch ing bm ped obs mcr ctl. syn/unit/summary.sh prints the synthesis figures
# (UNIT_STEP=synth) or the setup figures and fails on a missing report or a negative worst
# slack.
UNIT_STEP ?= floorplan
synth-unit:
	$(call FLOW,unit) UNIT=$(UNIT) $(UNIT_STEP)
	syn/unit/summary.sh $(abspath $(BUILD))/flow/unit $(UNIT_STEP) $(UNIT)

clean:
	rm -rf $(BUILD)
