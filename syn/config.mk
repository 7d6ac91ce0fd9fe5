# Mangaia-ISL layout settings for the asap7 platform

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Top and its synthesized netlist, named by the Makefile
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(SYN_DIR)/mg_modem.sdc

# Memory macros that the netlist instantiates
PNR_MACROS := $(sort $(shell grep -o -w -E 'fake(ram7|regfile)_[0-9]+x[0-9]+' $(PNR_NETLIST) 2>/dev/null))
export ADDITIONAL_LEFS = $(PNR_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(PNR_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)

# The macros have no layout of their own, only their abstracts
export GDS_ALLOW_EMPTY = fake.*

# Time setup, hold, recovery and removal at both corners, the slow one first
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 10 2

# Stack the register files so that no pin edge faces another macro
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl

# Time data pins only in the floorplan repair and the global placement,
# because the reset net is buffered after them
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/untime_clears.tcl
export POST_FLOORPLAN_TCL = $(SYN_DIR)/time_clears.tcl
export PRE_GLOBAL_PLACE_TCL = $(SYN_DIR)/untime_clears.tcl
