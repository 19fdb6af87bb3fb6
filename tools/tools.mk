# ============================================================================
# tools.mk : commands of the house simulator and synthesis tools
# ============================================================================

# Simulation: compile and run in one call, exits nonzero on $error or a failed assertion
SIM_RUN       = poppy sim --timescale 1ns/1ps
SIM_SEED      = --seed
SIM_PARAM     = -G
SIM_TOP       = --top

# Structural check: no unintended latch, loop, undriven or multiply driven net
ELAB_CHECK    = gatesyn lint --rules chip --no-latches $(foreach m,$(MACRO_MODELS),--ours $(m))

# The same with the clock gate cell left as a black box
ELAB_CHECK_GATED = gatesyn lint --rules chip --no-latches --blackbox cist_clock_gate $(foreach m,$(MACRO_MODELS),--ours $(m))

# Full synthesis (script in tools/)
SYNTH_RUN     = gatesyn tools/synth.tcl

# Random start state of one module: $(call SIM_RANDOM_START,SEED,MODULE)
SIM_RANDOM_START = --two-state=random:$(1) --two-state-module $(2)

# Equivalence of a unit netlist with its RTL (script in tools/)
EQV_RUN       = tools/eqv.sh

# Gate-level simulation with the cell models: no timing, no timing checks
GATE_SIM_FLAGS = -nospecify

# Random start state of the cell flip-flops: $(call GATE_RANDOM_START,SEED)
GATE_RANDOM_START = -initreg random:$(1)
