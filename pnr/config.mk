# ============================================================================
# config.mk : flow settings for laying out one unit on ASAP7
# ============================================================================

PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

# Sources of the whole design, with the unit as the top
export VERILOG_FILES = $(addprefix $(PNR_ROOT)/,$(shell cd $(PNR_ROOT) && \
                         awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' rtl/cist_top.f))

include $(PNR_ROOT)/syn/units.mk

export VERILOG_TOP_PARAMS = $(subst =, ,$(UNIT_PARAMS_$(PNR_UNIT)))
export PNR_RESET_PORTS    = $(UNIT_RESETS_$(PNR_UNIT))

export SDC_FILE = $(PNR_ROOT)/pnr/cist_unit.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

# The fakeram shapes that the RAM wrappers map to
MACROS = fakeram7_64x256 fakeram7_128x64 fakeram_256x128 fakeram_256x64 \
         fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Units whose macros are fenced one halo inside the core and then aligned
# with the M5 power straps, because the placer left supply pin ends of the
# banks partly under a strap and the power grid dropped those vias
MACRO_ALIGN_UNITS = cist_cluster_tester

# Each bank carries all 521 signal pins on one side edge, and the placer puts
# the side halo on that edge. With 2 um it set two banks with their pin edges
# facing across a 4 um channel, where the pin escapes outnumbered the tracks
# and the router left a short on M4. A 4 um side halo keeps facing pin edges
# at least 8 um apart.
ifneq ($(filter $(PNR_UNIT),$(MACRO_ALIGN_UNITS)),)
export PRE_MACRO_PLACE_TCL  = $(PNR_ROOT)/pnr/macro_fence.tcl
export POST_MACRO_PLACE_TCL = $(PNR_ROOT)/pnr/macro_align.tcl
export MACRO_PLACE_HALO     = 4 2
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

UTILIZATION_DEFAULT = 45

export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(PNR_UNIT)),$(UTILIZATION_DEFAULT))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/signoff.tcl
