# Slice layout on ASAP7

# The make target gives the variant (ZF_VARIANT, c or u), the synthesized
# netlist (SYNTH_NETLIST_FILES) and, for a layout unit by unit, the unit's
# module in that netlist (ZF_TOP). The number of sets is set when the netlist
# is synthesized, so this file serves every size.
ZF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ZF_VARIANT ?= c
ZF_TOP ?= zf_slice

export DESIGN_NAME = $(ZF_TOP)
export DESIGN_NICKNAME = $(ZF_TOP)_$(ZF_VARIANT)
export PLATFORM = asap7

export SDC_FILE = $(ZF_ROOT)/syn/zf_slice.sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# RAM macros of the wrappers' catalogue
ZF_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(ZF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ZF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, each with the macro models
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement. A block whose ports need more die edge than its
# cells give gets a square die of ZF_DIE_SIDE um, which the make target
# reads from the block plan.
ifneq ($(ZF_DIE_SIDE),)
export DIE_AREA = 0 0 $(ZF_DIE_SIDE) $(ZF_DIE_SIDE)
export CORE_AREA = 2 2 $(shell expr $(ZF_DIE_SIDE) - 2) $(shell expr $(ZF_DIE_SIDE) - 2)
else
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
# Shift each placed macro by less than half a track pitch so that the via
# into each of its pins lands clear of the macro's own supply rails
export POST_MACRO_PLACE_TCL = $(ZF_ROOT)/syn/pnr/macro_tracks.tcl
# Block the track just inside each pin column, whose vias would hit the
# macro's rails, before the detailed router runs
export PRE_DETAIL_ROUTE_TCL = $(ZF_ROOT)/syn/pnr/macro_pin_keepout.tcl

# Pins on two layers each way, because a unit laid out alone has thousands
# of ports on a small die. Keep a free track between pins to leave the router
# room at the die edge.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks

# Bound the clock skew of the blocks listed. Left free, the tree builder
# clocked the miss engine's RAM macros about 270 ps ahead of its registers,
# which it reached only about 480 ps after the clock port. That cost setup
# into the macros, at the outputs, and at the inputs through hold buffers.
# The data array's tree of 14 levels reached its registers 520 to 560 ps
# after the clock port, with the same cost at its ports.
ZF_BOUNDED_SKEW_BLOCKS ?= zf_miss zf_data_array
ifneq ($(filter $(ZF_TOP),$(ZF_BOUNDED_SKEW_BLOCKS)),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 70
endif

# Repair every failing end, not only the worst share
export TNS_END_PERCENT = 100

# Keep 100 ps of setup slack through the repairs of the tag pipeline. Its
# data port inputs need long hold buffer chains, and without a margin the hold
# repair puts them on input nets that the decompressor's long paths share, so
# detailed routing later pushes those paths past the period.
ifeq ($(ZF_TOP),zf_tag_pipe)
export SETUP_SLACK_MARGIN = 100
endif

# Time the reset once placement has buffered it
export PRE_CTS_TCL = $(ZF_ROOT)/syn/pnr/time_reset.tcl

# Write the sign-off figures of both corners
export POST_FINAL_REPORT_TCL = $(ZF_ROOT)/syn/pnr/signoff.tcl
