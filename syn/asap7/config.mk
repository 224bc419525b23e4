export PLATFORM = asap7

# TOP
# make synth builds amb_top of build BUILD (0 for the default build, see amb_build in the
# package), or with SYNTH_UNIT=hub the hub and with SYNTH_UNIT=collar<n> collar n of that build
# alone. make pnr sets AMB_UNIT to lay out the layout build, whole (top) or unit by unit (hub,
# collar0 to collar3).
BUILD ?= 0
SYNTH_UNIT ?= top
AMB_UNIT ?=
ifeq ($(AMB_UNIT),)
  ifeq ($(SYNTH_UNIT),top)
    export DESIGN_NAME = amb_top
    export DESIGN_NICKNAME = amb_top_b$(BUILD)
    export VERILOG_TOP_PARAMS = BUILD $(BUILD)
  else ifeq ($(SYNTH_UNIT),hub)
    export DESIGN_NAME = amb_pnr_hub
    export DESIGN_NICKNAME = amb_hub_b$(BUILD)
    export VERILOG_TOP_PARAMS = BUILD $(BUILD)
  else ifneq ($(filter collar%,$(SYNTH_UNIT)),)
    export DESIGN_NAME = amb_synth_collar
    export DESIGN_NICKNAME = amb_$(SYNTH_UNIT)_b$(BUILD)
    export VERILOG_TOP_PARAMS = BUILD $(BUILD) COLLAR_ID $(patsubst collar%,%,$(SYNTH_UNIT))
  else
    $(error SYNTH_UNIT=$(SYNTH_UNIT) is none of top, hub, collar<n>)
  endif
else ifeq ($(AMB_UNIT),top)
  export DESIGN_NAME = amb_pnr_top
  export DESIGN_NICKNAME = amb_pnr_top
else ifeq ($(AMB_UNIT),hub)
  export DESIGN_NAME = amb_pnr_hub
  export DESIGN_NICKNAME = amb_pnr_hub
else ifneq ($(filter collar%,$(AMB_UNIT)),)
  export DESIGN_NAME = amb_pnr_collar
  export DESIGN_NICKNAME = amb_pnr_$(AMB_UNIT)
  export VERILOG_TOP_PARAMS = COLLAR_ID $(patsubst collar%,%,$(AMB_UNIT))
else
  $(error AMB_UNIT=$(AMB_UNIT) is none of top, hub, collar0, collar1, collar2, collar3)
endif

# SOURCES
# syn/synth.sh and syn/pnr.sh expand the RTL file list into this list before they call the flow.
AMB_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
AMB_FILE_LIST ?= $(WORK_HOME)/amb_files.txt
ifeq ($(wildcard $(AMB_FILE_LIST)),)
  $(error $(AMB_FILE_LIST) is missing, run syn/synth.sh or syn/pnr.sh)
endif
export VERILOG_FILES = $(shell cat $(AMB_FILE_LIST))
export SDC_FILE = $(AMB_CONFIG_DIR)/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Arrays over the flow's memory limit go to platform macros inside amb_ram_1r1w.
export VERILOG_DEFINES = -D AMB_RAM_MACROS

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# One-read one-write register files that amb_ram_1r1w tiles large arrays onto, and the
# single-port RAMs of the layout build's collars (amb_pnr_macros)
AMB_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x34 \
  fakeram_32x46 fakeram_512x8 fakeram_64x22
export ADDITIONAL_LEFS = $(foreach macro,$(AMB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AMB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# TIMING REPAIR
# The flow repairs hold at both corners after clock tree synthesis and after global routing, on
# estimated parasitics, and stops at this margin. Repaired to zero, the hub's register-file
# write-data pins (50 ps library hold, clock pins late on a long macro clock net) are left within
# a picosecond of zero at the fast corner, and one layout signed off with them at -15.8 ps after
# detailed routing and extraction. Hold is therefore repaired to 30 ps at every endpoint
# (picoseconds).
export HOLD_SLACK_MARGIN = 30

# SIGN-OFF REPORT
# Per-corner slack, routing and port-delay sections for syn/pnr.sh, written in the final report
# step after extraction.
export POST_FINAL_REPORT_TCL = $(AMB_CONFIG_DIR)/signoff.tcl
