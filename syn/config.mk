# Layout configuration for the stock OpenROAD flow on ASAP7
#
# BUILD picks the small or large build and UNIT one module of it. A unit is
# sized for its build: the build parameters it declares get that build's values.
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk BUILD=small UNIT=grd_engine

GRD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

BUILD ?= small
UNIT ?= grd_gnss_$(BUILD)

ifeq ($(filter small large,$(BUILD)),)
$(error BUILD must be small or large, not '$(BUILD)')
endif

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_$(BUILD)

# Sources from the build's file list
# A nested list that does not exist yet is left out with a warning, so a unit
# can be built while other areas are still missing.
grd_list_words = $(if $(strip $(1)),$(if $(wildcard $(GRD_ROOT)/$(1)),$(file <$(GRD_ROOT)/$(1)),$(warning file list $(1) is missing, left out)))
grd_expand = $(if $(1),$(if $(filter -f,$(firstword $(1))),$(call grd_flatten,$(word 2,$(1))) $(call grd_expand,$(wordlist 3,$(words $(1)),$(1))),$(filter-out +incdir+%,$(firstword $(1))) $(call grd_expand,$(wordlist 2,$(words $(1)),$(1)))))
grd_flatten = $(call grd_expand,$(call grd_list_words,$(1)))

GRD_FILE_LIST = rtl/grd_gnss_$(BUILD).f
export VERILOG_FILES := $(addprefix $(GRD_ROOT)/,$(strip $(call grd_flatten,$(GRD_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(GRD_ROOT)/rtl
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(GRD_ROOT)/syn/constraints.sdc

# Build parameters of a unit, with the values that grd_pkg gives the build
GRD_SIZE = $(if $(filter small,$(BUILD)),SMALL,LARGE)
grd_pkg_value = $(shell sed -n 's/^ *localparam int $(1) = \([0-9][0-9]*\);.*/\1/p' $(GRD_ROOT)/rtl/grd_pkg.sv)
GRD_BUILD_PARAMS := NUM_PORTS $(call grd_pkg_value,$(GRD_SIZE)_PORTS) \
	NUM_CHANNELS $(call grd_pkg_value,$(GRD_SIZE)_CHANNELS) \
	NUM_ENGINES $(call grd_pkg_value,$(GRD_SIZE)_ENGINES) \
	FFT_POINTS $(call grd_pkg_value,$(GRD_SIZE)_FFT_POINTS)
GRD_HEADER_END = /^ *[)] *;/
GRD_UNIT_PARAMS := $(shell sed -n '/^module $(UNIT)\b/,$(GRD_HEADER_END)p' $(VERILOG_FILES) | grep -oE '\bparameter +int +[A-Z_]+' | awk '{print $$3}')
grd_pairs = $(if $(2),$(if $(filter $(firstword $(2)),$(1)),$(wordlist 1,2,$(2)) )$(call grd_pairs,$(1),$(wordlist 3,$(words $(2)),$(2))))
export VERILOG_TOP_PARAMS := $(strip $(call grd_pairs,$(GRD_UNIT_PARAMS),$(GRD_BUILD_PARAMS)))

# Corners
# The slow corner sets timing and the fast corner hold. The macros have one
# Liberty file each, read at both corners, and come last.
export CORNER = WC
export CORNERS = WC BC
GRD_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
	fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
	fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
	fakeram_64x22 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(GRD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GRD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Arrays over 4,096 bits are macros behind the RAM wrappers, so none reaches
# the limit of flop-built memories.
export SYNTH_MEMORY_MAX_BITS = 4096

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Units have thousands of ports on a small die, so pins take every track
export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks
