# Layout of one unit or top on ASAP7 with the stock OpenROAD flow
#
#   make pnr UNIT=grd_engine SIZE=small
#
# The flow starts from the synthesized netlist of the unit (NETLIST), so this
# file holds settings only. The sources and each unit's build parameters are in
# the build's file list and in syn/units.list.

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

UNIT ?= grd_gnss_small
SIZE ?= small

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_$(SIZE)
export SYNTH_NETLIST_FILES = $(NETLIST)
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# Corners
# The slow corner sets the clock and the fast corner hold. The macros have one
# Liberty file each, read at both corners. Each corner is timed in a mode of its
# own, so that the virtual clock of the core ports can take the latency of that
# corner's clock tree. CORNERS would put both corners in one mode, so it is left
# unset: the flow reads the libraries of CORNER, and the layout hook adds a mode
# and a scene for each of TIMING_CORNERS, the first of which must be CORNER.
export CORNER = WC
export TIMING_CORNERS = WC BC
MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
	fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
	fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
	fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Arrays over 4,096 bits are macros behind the RAM wrappers
export SYNTH_MEMORY_MAX_BITS = 4096

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# grd_chan's context macros are placed in one column at the die edge, and with
# a 2 um halo the nets between them could not reach the core (global routing
# overflowed at 40% and 35% utilization). A 5 um halo leaves them the tracks.
ifeq ($(UNIT),grd_chan)
export MACRO_PLACE_HALO = 5 5
endif

# Units have thousands of ports on a small die, so pins take every track
export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks

# Hold is repaired to 20 ps, because the routed wires differ from the
# estimates that repair works on, and grd_chan's ports then missed hold by up
# to 6 ps.
export HOLD_SLACK_MARGIN = 20
