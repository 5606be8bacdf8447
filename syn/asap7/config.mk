# OpenROAD-flow-scripts design config for vetiver-dmc on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= vt_dmc_small
export DESIGN_NICKNAME = $(DESIGN_NAME)

VT_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
VT_ROOT := $(abspath $(VT_SYN_DIR)/../..)

# Expand a .f file list, nested -f lists included
vt_file_list = $(if $(1),$(foreach entry,$(shell cat $(VT_ROOT)/$(1)),$(if $(filter %.f,$(entry)),$(call vt_file_list,$(entry)),$(if $(filter -f,$(entry)),,$(VT_ROOT)/$(entry)))))

# A build's file list, unless the caller hands over its own netlist. A
# large-build unit reads the common list.
VT_FILE_LIST ?= rtl/$(DESIGN_NAME).f
ifeq ($(origin VERILOG_FILES),undefined)
export VERILOG_FILES := $(call vt_file_list,$(VT_FILE_LIST))
endif
export SDC_FILE = $(VT_SYN_DIR)/constraint.sdc

# Front end
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES = -D VT_ASAP7
export SYNTH_ARGS = -noabc
export SYNTH_SLANG_ARGS ?= --unroll-limit=65536

# abc's speed script ran for over 50 minutes on the small build without
# finishing, so we map with the area script.
export ABC_AREA = 1

# Adders mapped by abc
export ADDER_MAP_FILE :=

# Register file macros behind vt_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout of one unit at a time (syn/pnr.mk sets the unit's utilization)
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10
export TNS_END_PERCENT = 100

# Hold is repaired at the fast corner with 10 ps to spare, so the margin
# survives the move from global-route parasitics to extracted ones.
export HOLD_SLACK_MARGIN = 10

# Units have thousands of pins, so pins go on every track of M4 and M5
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
