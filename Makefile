# Itasca-ESW build: lint, test, elab (the CI targets), and the corpus generator.
#
#   make lint test elab          what CI runs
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

.PHONY: all lint lint-verilator lint-slang lint-format test elab formal corpus corpus-check \
  clean synth synth-lab synth-unit pnr cover-points
all: lint test elab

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

VFLAGS_TEST := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 --build-jobs 2 \
  -CFLAGS -O1 lint/verilator.vlt

# $(1) testbench, $(2) configuration
define tb_build_rule
$(BUILD)/test/$(1)_$(2)/V$($(1)_TOP): $$(shell find rtl dv -type f -name '*.sv' -o -name '*.f' -o -name '*.svh')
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
	  $($(1)_ARGS_$(3)) $($(1)_ARGS_$(3)_$(2))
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

.PHONY: test-run
test-run: $(TEST_RESULTS)

# cover-points: the bins hit by the top-level runs' covergroups (after make test TB=top); not
# the line and branch coverage target of the requirements, which is not built
cover-points:
	dv/tb/top/cov_report.sh $(BUILD)/test/top_edge $(BUILD)/test/top_lab

# ---------------------------------------------------------------------------------------------
# formal: SymbiYosys proofs of the small control cells (dv/formal); every task must end PASS
# ---------------------------------------------------------------------------------------------
formal:
	dv/formal/run_formal.sh $(BUILD)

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
FLOW = $(if $(FLOW_HOME),,$(error FLOW_HOME is not set: the OpenROAD flow folder))$(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile NUM_CORES=$(JOBS) \
  FLOW_VARIANT=ita WORK_HOME=$(abspath $(BUILD))/flow/$(1) DESIGN_CONFIG=$(abspath syn/$(1)/config.mk)

synth:
	$(call FLOW,edge) synth

synth-lab:
	$(call FLOW,lab) synth

# The smallest configuration synthesizes to far more than 40,000 cells, so the release
# layout is to run unit by unit; that flow is not built yet, and the target says so and fails.
pnr:
	@echo "pnr: FAILED: the unit-by-unit layout flow of Lab-min is not built (README, Known issues)"
	@exit 1

# synth-unit: one core unit alone, Edge-switch configuration, ASAP7 slow corner, through
# flow step UNIT_STEP (floorplan, place, cts or grt); UNIT = prs em rsv qm sch ing bm ped.
# syn/unit/summary.sh prints the setup figures and fails on a missing report or a
# negative worst slack.
UNIT_STEP ?= floorplan
synth-unit:
	$(call FLOW,unit) UNIT=$(UNIT) $(UNIT_STEP)
	syn/unit/summary.sh $(abspath $(BUILD))/flow/unit $(UNIT_STEP) $(UNIT)

clean:
	rm -rf $(BUILD)
