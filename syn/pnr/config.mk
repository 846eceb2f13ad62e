PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# DESIGN
# The run script sets DESIGN_NAME, DESIGN_NICKNAME, SYNTH_NETLIST_FILES,
# WORK_HOME and NUM_CORES, and a line of syn/pnr/runs may override the
# settings marked ?=.
export PLATFORM = asap7
export DESIGN_NAME ?= amu_cfg
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(PNR_DIR)/amu_pnr.sdc

# MACROS
# Every SRAM that the RAM wrappers can place. A run that places none of them
# only loads their views.
PNR_MACROS = fakeram7_128x64 fakeram7_256x32 fakeram7_64x256 fakeram7_256x256 \
  fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# The macros have one Liberty view, which both corners share.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60

# TIMING
# Recovery and removal are timed once placement has buffered the reset nets.
export PRE_CTS_TCL = $(PNR_DIR)/time_resets.tcl
export POST_CTS_TCL = $(PNR_DIR)/repair_hold.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_figures.tcl
export SKIP_INCREMENTAL_REPAIR ?= 0

# Hold is repaired to 20 ps above zero before routing, because the routed
# wires shift early paths at the fast corner by a few ps.
export HOLD_SLACK_MARGIN ?= 20

# RUN SETTINGS
# A run with more to set than its line of syn/pnr/runs can carry has a file
# of its own, syn/pnr/<run>.mk, read last.
-include $(PNR_DIR)/$(DESIGN_NICKNAME).mk
