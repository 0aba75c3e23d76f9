export PLATFORM = asap7

ACG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ACG_TOP ?= acg_link_endpoint
ACG_FILELIST ?= $(ACG_ROOT)/build/syn/$(ACG_TOP)/sources.f

export DESIGN_NAME = $(ACG_TOP)
export DESIGN_NICKNAME = $(ACG_TOP)

# a flat list of absolute paths, as written by synth.sh
export VERILOG_FILES = $(shell cat $(ACG_FILELIST)) $(ACG_ROOT)/syn/macros_bb.v
export VERILOG_DEFINES = -D ACG_MACROS
export SDC_FILE = $(ACG_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 0
export ADDER_MAP_FILE =
export TMPDIR = /tmp

# ram macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# timing corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export POST_FLOORPLAN_TCL = $(ACG_ROOT)/syn/time_reset.tcl
export PRE_CTS_TCL = $(ACG_ROOT)/syn/io_latency.tcl

# The macro placer spreads the replay buffer's 16 macros over the die with their clock pins at
# its edges, and the clock pin lands in a gap between two of them. Both trees were then 450 to
# 680 ps deep, three times a neighbour's 150 ps, and the inputs into the write-data register
# could not be held. The reorder unit's data bank failed hold on its inputs the same way.
ifneq ($(filter $(ACG_TOP),acg_dll_replay acg_rob_bank),)
export MACRO_PLACEMENT_TCL = $(ACG_ROOT)/syn/ram_macros.tcl
export IO_CONSTRAINTS = $(ACG_ROOT)/syn/clock_pin.tcl
export CTS_CLUSTER_SIZE = 40
export CTS_CLUSTER_DIAMETER = 60
export ACG_HOLD_CELLS = HB4xp67_ASAP7_75t_R
endif
