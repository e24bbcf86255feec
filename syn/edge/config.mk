# OpenROAD flow settings for Itasca-ESW, Edge-switch configuration (make synth, top level).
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
# Hierarchical synthesis (make synth): this run is the top level alone, every unit a black
# box (each unit is synthesized in its own run, syn/unit/config.mk with ITA_CFG = edge, and
# the static timing analysis reads the top netlist with every unit's netlist). What remains
# here is the logic of the top levels outside the units: reset synchronizers, the tracer
# gathering, init-done and response gathering.
# The parameters are taken off the unit instances (syn/edge/top_units.tcl).
export SYNTH_CANONICALIZE_TCL = $(ITA_ROOT)/syn/edge/top_units.tcl
export SYNTH_BLACKBOXES = ita_ctl ita_ing ita_prs ita_rsv ita_lpm ita_em ita_bm ita_mcr \
  ita_qm ita_sch ita_ped ita_obs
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
