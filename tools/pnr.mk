# ============================================================================
# pnr.mk : house synthesis and router under the stock flow
# ============================================================================

# ----------------------------------------------------------------------------
# Router
# ----------------------------------------------------------------------------

# laypnr takes the command line and Tcl of openroad. The stock flow does not
# read PNR_ALIGN_VIRTUAL_CLOCKS, so a hook after synthesis has the virtual
# clocks of the port delays follow the clock tree.
PNR_ROUTER_VARS = OPENROAD_EXE=$(shell command -v laypnr) PNR_TOOL=laypnr \
                  POST_SYNTH_TCL=$(CURDIR)/tools/pnr_follow.tcl

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# gatesyn runs on the flow's variables through the flow's own run-yosys
# target, so it reads the same libraries, parameters and constraints.
# $(1) is the netlist, $(2) the folder of the synthesis stages.
PNR_SYNTH_VARS = YOSYS_EXE=gatesyn \
                 RUN_YOSYS_ARGS='--orfs -o $(1)' \
                 SYNTH_GATESYN_TCL=$(CURDIR)/tools/pnr_synth.tcl \
                 SYNTH_GATESYN_ARGS='-effort high' \
                 SYNTH_GATESYN_STAGES=$(2)

PNR_SYNTH_TARGET = run-yosys
