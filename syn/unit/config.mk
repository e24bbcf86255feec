# OpenROAD flow settings for one Itasca-ESW unit alone: the Edge-switch configuration for
# make synth-unit UNIT=<unit>, Lab-min (ITA_CFG = lab) for the unit-by-unit layout of make
# pnr; unit one of prs em lpm rsv qm sch ing bm ped obs mcr ctl acl fhash. One config for every
# unit and both uses:
# the top is the unit's wrapper syn/unit/ita_unit_<unit>.sv, which instantiates the unit with
# CFG = CFG_EDGE, or CFG_LAB when its parameter LAB is set; the constraints are
# syn/unit/ita_unit.sdc. Settings otherwise as syn/edge/config.mk.
ITA_UNITS = prs em lpm rsv qm sch ing bm ped obs mcr ctl acl fhash
ifeq ($(filter $(UNIT),$(ITA_UNITS)),)
$(error UNIT must be one of: $(ITA_UNITS))
endif
ITA_CFG ?= edge
ifeq ($(filter $(ITA_CFG),edge lab),)
$(error ITA_CFG must be edge or lab)
endif
ifeq ($(ITA_CFG),lab)
export VERILOG_TOP_PARAMS = LAB 1
endif

export PLATFORM = asap7
export DESIGN_NAME = ita_unit_$(UNIT)
export DESIGN_NICKNAME = ita_unit_$(UNIT)
export ITA_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# The ACL and the flow hash are not in the top level's file list yet: their own lists follow.
export VERILOG_FILES = $(shell $(ITA_ROOT)/syn/flist.sh $(ITA_ROOT)/rtl/ita_esw.f) \
  $(if $(filter acl fhash,$(UNIT)),$(shell $(ITA_ROOT)/syn/flist.sh $(ITA_ROOT)/rtl/$(UNIT)/$(UNIT).f)) \
  $(ITA_ROOT)/syn/ram/ita_ram_map_pkg.sv $(ITA_ROOT)/syn/ram/ita_ram_1p_asap7.sv \
  $(ITA_ROOT)/syn/ram/ita_ram_rf_asap7.sv \
  $(ITA_ROOT)/syn/unit/ita_unit_$(UNIT).sv
export VERILOG_DEFINES = -DITA_ASAP7 -DSYNTHESIS
export SDC_FILE = $(ITA_ROOT)/syn/unit/ita_unit.sdc
export SYNTH_HDL_FRONTEND = slang
# -noabc leaves out only the generic ABC pass inside Yosys' synth script; the flow's own ABC
# mapping to the ASAP7 cells (speed script, delay target from the SDC) runs all the same.
export SYNTH_ARGS = -noabc
# The flow already reads with --ignore-assertions (concurrent assertions are for simulation).
export ADDER_MAP_FILE :=

# The platform's RAM macros that the RAM map uses.
ITA_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_128x64 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(ITA_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ITA_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
# The platform has no GDS for its RAM and register-file macros: the final stream-out keeps
# both kinds as empty cells (the platform's own setting covers the RAM macros only).
export GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*

# Slow corner for setup timing; the fast corner is read too.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
# A unit with many ports for its cells gets a die sized for its pins instead
# (syn/unit/floorplan_pins.tcl lowers the utilization before the floorplan is made).
export PRE_FLOORPLAN_TCL = $(ITA_ROOT)/syn/unit/floorplan_pins.tcl
# Hold repair with room for the delay buffers that the ports' minimum delay of 0 asks for
# (syn/unit/hold_repair.tcl).
export PRE_CTS_TCL = $(ITA_ROOT)/syn/unit/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ITA_ROOT)/syn/unit/hold_repair.tcl
# A unit with more than 64 RAM macros gets them placed in a regular array
# (syn/unit/macro_grid.tcl); the macro placer places those of the other units.
export MACRO_PLACEMENT_TCL = $(ITA_ROOT)/syn/unit/macro_grid.tcl
