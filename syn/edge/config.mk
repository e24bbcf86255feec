# OpenROAD flow settings for Itasca-ESW, Edge-switch configuration (make synth).
export PLATFORM = asap7
export DESIGN_NAME = ita_esw_edge
export DESIGN_NICKNAME = ita_esw_edge
export ITA_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export VERILOG_FILES = $(shell $(ITA_ROOT)/syn/flist.sh $(ITA_ROOT)/rtl/ita_esw.f) \
  $(ITA_ROOT)/syn/ram/ita_ram_map_pkg.sv $(ITA_ROOT)/syn/ram/ita_ram_1p_asap7.sv \
  $(ITA_ROOT)/syn/ram/ita_ram_rf_asap7.sv
export VERILOG_DEFINES = -DITA_ASAP7 -DSYNTHESIS
export SDC_FILE = $(ITA_ROOT)/syn/ita_esw.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Each unit stays its own module for the per-unit table (syn/keep_units.tcl).
export SYNTH_CANONICALIZE_TCL = $(ITA_ROOT)/syn/keep_units.tcl
# Run time: each unit flattened whole, the largest units (dispatcher, aggregator, queue and
# buffer managers: 120,000 to 270,000 cells each) are single netlists for every pass, ABC
# included, and the synthesis took 2 h 42 min. Hierarchical synthesis keeps, inside each
# unit, every submodule estimated at more than SYNTH_MINIMUM_KEEP_SIZE gates of its own as a
# module of its own and flattens the smaller ones into their parents, so each pass works on
# smaller modules (the setting the flow gives for the trade of quality against run time):
# logic is not optimized across the kept boundaries; none is left out. syn/unit_table.sh
# adds the kept submodules to their unit.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 10000
# The flow already reads with --ignore-assertions (concurrent assertions are for simulation).
export ADDER_MAP_FILE :=

# The platform's RAM macros that the RAM map uses.
ITA_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_128x64 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(ITA_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ITA_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Slow and fast corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
