export PLATFORM = asap7
export DESIGN_NAME = amb_top

# Build number, 0 for the default build (see amb_build in the package)
BUILD ?= 0
export DESIGN_NICKNAME = amb_top_b$(BUILD)
export VERILOG_TOP_PARAMS = BUILD $(BUILD)

# SOURCES
# syn/synth.sh expands rtl/amb.f into this list before it calls the flow.
AMB_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
AMB_FILE_LIST ?= $(WORK_HOME)/amb_files.txt
ifeq ($(wildcard $(AMB_FILE_LIST)),)
  $(error $(AMB_FILE_LIST) is missing, run syn/synth.sh)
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
# One-read one-write register files that amb_ram_1r1w tiles large arrays onto
AMB_REGFILES = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(AMB_REGFILES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AMB_REGFILES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
