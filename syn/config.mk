HBF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export HBF_SYN_DIR = $(HBF_ROOT)/syn

# HBF_UNIT synthesizes one unit alone, HBF_REDUCED_DEFINES the reduced layout build
ifneq ($(strip $(HBF_UNIT)),)
export DESIGN_NAME = $(HBF_UNIT)
export DESIGN_NICKNAME = $(HBF_UNIT)
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SDC_FILE = $(HBF_ROOT)/syn/unit.sdc
else
export DESIGN_NAME = hbf_top
export DESIGN_NICKNAME = hbf_top
export SDC_FILE = $(HBF_ROOT)/syn/constraint.sdc
endif

ifneq ($(strip $(HBF_REDUCED_DEFINES)),)
export DESIGN_NICKNAME := $(DESIGN_NICKNAME)_reduced
endif

# sources in the order of rtl/hbf_rtl.f, one level of nested lists
HBF_SOURCES := $(shell cd $(HBF_ROOT) && while read -r word list; do \
  if [ "$$word" = "-f" ]; then cat "$$list"; else echo "$$word"; fi; done < rtl/hbf_rtl.f)

export VERILOG_FILES = $(addprefix $(HBF_ROOT)/,$(HBF_SOURCES))
export VERILOG_INCLUDE_DIRS = $(HBF_ROOT)/rtl/pkg
export VERILOG_DEFINES = -DHBF_ASAP7_MACROS $(HBF_REDUCED_DEFINES)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# platform macros that the RAM wrappers can choose
HBF_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram7_64x256 \
  fakeram7_256x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(HBF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HBF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# The store's banks are placed in arrays, and at a halo of 2 um the row cuts
# of neighbouring macros meet, so no row is left between them and detailed
# placement finds no site for the leaf clock buffers among the macros. A halo
# of 4 um leaves 4 um of rows in every channel. The macros and their halos
# then need 56% of the core at a utilization of 20%, and at 25% the macro
# placer could not fit its clusters.
#
# The banks also spread the store's clock tree over the whole core. In its
# first layout the tree reached the bank macros at least 600 ps after the
# clock port, about 450 ps past the insertion budget of unit.sdc. Hold failed
# by 403.9 ps at write data pins fed straight from row.data, and setup by
# 203.5 ps at the registered ring.rsp_valid output. The block's balanced tree
# delays the store's neighbours as much, so its ports are timed 450 ps later.
ifeq ($(HBF_UNIT),hbf_store)
export MACRO_PLACE_HALO = 4 4
export CORE_UTILIZATION = 20
export HBF_TREE_LAG = 450
endif

# In the first layout of hbf_out the tree reached its 5,722 sinks among the
# 28 macros 382 to 558 ps after the clock port at WC, and setup failed by
# 50.6 ps at the registered ctl.out_read_error output. Its ports are timed
# 150 ps later, which leaves that output about 100 ps. A lag near the middle
# of the tree (270 ps) would ask every registered output to hold about
# 200 ps past its launch at BC, where the tree is about half as long, and
# each hold buffer takes twice its BC delay from the setup slack at WC.
ifeq ($(HBF_UNIT),hbf_out)
export HBF_TREE_LAG = 150
endif

# hbf_timebase has 14 registers, and its whole tree is 63 to 69 ps at WC.
# Against the insertion of 200 ps, every registered output had to hold 135 ps
# longer than on the block's tree, and the hold repair stopped at its buffer
# limit. The block's tree reaches this unit's clock pin that much later, so
# its ports are timed 135 ps sooner.
ifeq ($(HBF_UNIT),hbf_timebase)
export HBF_TREE_LAG = -135
endif

# Hold is repaired 50 ps past zero. The routed clock tree is about 30 ps
# faster at the fast corner than the estimate from global routing, and a
# registered output is launched on the tree but checked against an ideal
# clock, so its hold slack drops by as much after detailed routing.
export HOLD_SLACK_MARGIN = 50

# A unit alone registers most of its input bits straight from the port, and
# each needs a few hold buffers once its tree is built, which can pass the
# resizer's default limit of a fifth of the instance count (RSZ-0060). The
# cts step's own repair is skipped and run again from the hook with the same
# arguments and a limit of one buffer per instance.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(HBF_ROOT)/syn/cts_repair.tcl
export HBF_HOLD_BUFFER_PERCENT = 100

# a unit laid out alone has its whole interface as pins on a small die, so
# pins use two layer pairs at one track apart to fit the perimeter
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
