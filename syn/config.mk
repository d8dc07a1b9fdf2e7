# OpenROAD flow configuration for one top at one build size

CBD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= cbd_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
CBD_BUILD ?= large

# Build sizes
ifeq ($(CBD_BUILD),small)
  CBD_SIZES = NUM_LINKS 8 WINDOW_DEPTH 16 DELAY_DEPTH 64
else ifeq ($(CBD_BUILD),reduced)
  CBD_SIZES = NUM_LINKS 4 WINDOW_DEPTH 4 DELAY_DEPTH 16
else ifeq ($(CBD_BUILD),large)
  CBD_SIZES = NUM_LINKS 32 WINDOW_DEPTH 32 DELAY_DEPTH 128
else
  $(error CBD_BUILD must be small, reduced or large, not '$(CBD_BUILD)')
endif

# A top without one of these parameters ignores it
export VERILOG_TOP_PARAMS = $(CBD_SIZES)

# Sources
# Every variable that runs a shell is expanded once. Make 4.4 expands an exported variable again for
# each command it starts, its own shells included, which made the flow take minutes to start.
CBD_PACKAGES := $(addprefix $(CBD_ROOT)/rtl/,cbd_pkg.sv cbd_merge_pkg.sv cbd_sorter_pkg.sv \
  cbd_decay_tables.sv)
CBD_LISTED := $(addprefix $(CBD_ROOT)/,$(filter %.sv,$(shell sed 's|//.*||' \
  $(CBD_ROOT)/rtl/cbd_common.f)))
CBD_UNITS := $(sort $(wildcard $(CBD_ROOT)/rtl/cbd_*.sv))
export VERILOG_FILES := $(CBD_PACKAGES) $(filter-out $(CBD_PACKAGES),$(CBD_LISTED)) \
  $(filter-out $(CBD_PACKAGES) $(CBD_LISTED),$(CBD_UNITS))
export SDC_FILE = $(CBD_ROOT)/syn/constraint.sdc

# Front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D CBD_ASAP7_MACROS

# Adders go through yosys and abc
export ADDER_MAP_FILE =

# The speed script spends half an hour of abc on a counter bank, the area script a few minutes.
export ABC_AREA ?= 1

# RAM macros that the wrappers can pick
CBD_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(CBD_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CBD_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The flow reports slack over both corners together, so we add one line per corner.
export POST_FINAL_REPORT_TCL = $(CBD_ROOT)/syn/corner_report.tcl

# Whole-block runs keep the unit tops apart through synthesis, so abc maps one unit at a time. Flat,
# abc passed 11 GB on the large build. Keeping every module above 2,000 cells instead cost the small
# build 36% more cells and its sorter path 325 ps.
ifeq ($(DESIGN_NAME),cbd_top)
  CBD_ALL_LINKS := 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20 21 22 23 24 25 26 27 28 29 30 31
  CBD_LINKS := $(wordlist 1,$(word 2,$(CBD_SIZES)),$(CBD_ALL_LINKS))
  export SYNTH_KEEP_MODULES := cbd_merge$$cbd_top.u_merge cbd_sorter$$cbd_top.u_sorter \
    cbd_acct$$cbd_top.u_acct cbd_frame_stats$$cbd_top.u_stats cbd_decay$$cbd_top.u_decay \
    cbd_dma$$cbd_top.u_dma cbd_ctrl$$cbd_top.u_ctrl \
    $(foreach link,$(CBD_LINKS),cbd_link_ingress$$cbd_top.g_link[$(link)].u_ingress)
endif

# The multiplier of decay is dense in XOR cells: at 40% the router began with 12,417 violations, and
# with this density and two sites of padding on each side of every cell with 7,923.
ifeq ($(DESIGN_NAME),cbd_decay)
  export CORE_UTILIZATION ?= 28
  export PLACE_DENSITY ?= 0.45
  export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 2
  export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 2
endif

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Hold repair aims 20 ps past zero. With no margin, routing left ingress 7.7 ps short of hold at
# BC on the address pins of its FIFO macro.
# Repair times the clock tree with the wire estimate, which puts the tree up to 58 ps later at BC
# than extraction after routing does. A flop that drives an output then launches earlier than
# repair assumed, which took frame_stats and decay below zero on their output ports at 20 ps, so
# repair there aims 70 ps past zero.
ifneq ($(filter $(DESIGN_NAME),cbd_frame_stats cbd_decay),)
  export HOLD_SLACK_MARGIN ?= 70
endif
export HOLD_SLACK_MARGIN ?= 20

ifndef NUM_CORES
  export NUM_CORES := $(shell nproc)
endif
export TMPDIR = /tmp
