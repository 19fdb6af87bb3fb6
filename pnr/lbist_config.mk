# ============================================================================
# lbist_config.mk : flow settings for the logic BIST subsystem on ASAP7
# ============================================================================

PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM        = asap7
export DESIGN_NAME     = cist_lbist_top
export DESIGN_NICKNAME = cist_lbist_top

# Default size, laid out whole
export VERILOG_FILES = $(addprefix $(PNR_ROOT)/,$(shell cd $(PNR_ROOT) && \
                         awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } { print }' rtl/cist_lbist_top.f))

export PNR_RESET_PORTS = sys_rst_ni rst_ni

# The same constraints as synthesis
export SDC_FILE = $(PNR_ROOT)/syn/cist_lbist_top.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/signoff.tcl
