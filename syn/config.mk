export PLATFORM = asap7
export DESIGN_NAME ?= hps_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# SOURCES
HPS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
HPS_FILE_LIST ?= $(HPS_ROOT)/rtl/hps.f
export VERILOG_FILES = $(addprefix $(HPS_ROOT)/,$(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*\#' -e '^[[:space:]]*//' $(HPS_FILE_LIST)))
export VERILOG_DEFINES = -DHPS_RAM_MACROS
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(HPS_ROOT)/syn/hps.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Every shape that the RAM wrappers can pick is listed, so one config serves
# the whole design and each unit.
HPS_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
             fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(HPS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HPS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# hps_slot holds 14 register-file macros since the descriptor kind took two
# bits, and with a halo of 2 um the router left two end-of-line faults on M5
# between the wires of two tied write-mask pins of a payload tile.
# Its macros also get their pin edges moved onto the nearest M5 track after
# macro placement. A payload tile placed with its pin edge 9 nm beside a track
# left 350 router faults between its pin wires and its own supply pins.
ifeq ($(DESIGN_NAME),hps_slot)
export MACRO_PLACE_HALO = 4 4
export POST_MACRO_PLACE_TCL = $(HPS_ROOT)/syn/macro_tracks.tcl
else
export MACRO_PLACE_HALO = 2 2
endif
export GDS_ALLOW_EMPTY = fake.*

# HOLD
# Hold is last repaired at global route, and routed wires move early arrivals
# by a few ps, so the repair leaves 10 ps of margin.
export HOLD_SLACK_MARGIN = 10

# REPORTS
export POST_FINAL_REPORT_TCL = $(HPS_ROOT)/syn/corner_slack.tcl

# FLOORPLAN
# A unit carries its interface buses as pins, so pins take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# hps_rr carries the decode command in and out as pins, over 7,000 of them,
# which do not fit the edge of a die at 40 percent.
ifeq ($(DESIGN_NAME),hps_rr)
export CORE_UTILIZATION ?= 28
endif
# hps_scl_ctrl takes the decode command in and passes it on, 4,553 pins around
# about 7,000 cells.
ifeq ($(DESIGN_NAME),hps_scl_ctrl)
export CORE_UTILIZATION ?= 34
endif
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60
