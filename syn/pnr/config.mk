# Layout of one unit of Giessen-PTP for ASAP7 in the stock flow. The unit's top and its
# gate netlist come from the command line (DESIGN_NAME, SYNTH_NETLIST_FILES).

PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(PNR_CONFIG_DIR)gi_unit.sdc

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every macro that the RAM wrappers can choose. Their Liberty models are at one corner only.
PNR_MACROS = fakeram_32x46 fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 fakeram_256x64 fakeram_256x128 \
  fakeram7_256x256 fakeram_512x8 fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.62

# Units have up to 9,700 port bits. The edges of a core sized by its cells hold too few pin places
# on one layer each way, so the pins take two layers in each direction.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# The register file macros of the tracker carry a dense row of M4 pins on one side. With rows up to
# 2 um from that side the router left 690 violations there, so the tracker gets a looser core and
# keeps rows 5 um away from its macros.
ifeq ($(DESIGN_NAME),gi_trk)
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_ROWS_HALO_X = 5
endif

# Reset timing after placement, and the figures of the report
export PRE_CTS_TCL = $(PNR_CONFIG_DIR)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)unit_figures.tcl
