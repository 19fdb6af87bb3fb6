# ============================================================================
# gate.mk : top-level tests on the one-cluster netlist
# ============================================================================

GATE_CLUSTERS := 1
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_RTL      := $(shell awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } \
                   { print }' $(SYN_FILE_LIST))

# t_smoke expects the build without the wrapper (PARAMS bit 16 clear), so it
# runs on a netlist of its own. The build with the wrapper is the one that
# make synth SYN_CLUSTERS=1 writes, and the wrapper tests expect it.
GATE_NETLIST        := build/synth/clusters$(GATE_CLUSTERS)/cist_top.v
GATE_NETLIST_NOWRAP := build/synth/clusters$(GATE_CLUSTERS)-nowrapper/cist_top.v

GATE_TIMEOUT ?= 1800

# The kit's cell models already hold the clock gate cell, so our own model of
# it stays out
gate_files = $(GATE_SIM_FLAGS) -DCIST_NETLIST $(GATE_CELLS) $(1) \
             $(filter-out %/ICGx1_ASAP7_75t_R.sv,$(MACRO_MODELS)) -f dv/tests/tb.f

# ============================================================================
# Netlists
# ============================================================================

$(GATE_NETLIST): $(GATE_RTL) $(SYN_SDC) syn/synth.mk
	@$(MAKE) --no-print-directory synth SYN_CLUSTERS=$(GATE_CLUSTERS) SYN_WRAPPER=1 \
	  SYN_THREADS=$(or $(GATE_THREADS),3)

$(GATE_NETLIST_NOWRAP): $(GATE_RTL) $(SYN_SDC) syn/synth.mk
	@$(MAKE) --no-print-directory synth SYN_CLUSTERS=$(GATE_CLUSTERS) SYN_WRAPPER=0 \
	  SYN_THREADS=$(or $(GATE_THREADS),3)

# ============================================================================
# Tests
# ============================================================================

# Both builds pass a top-level test, with the flip-flops of the cells
# starting at random values as in silicon: t_smoke without the wrapper, and
# production test through the serial port with it.
gate-smoke: gate-t_smoke gate-t_wrapper_flow

gate-t_smoke: $(GATE_NETLIST_NOWRAP) images
	@test -d "$(GATE_CELL_DIR)" || { echo "$@: no ASAP7 cell models in '$(GATE_CELL_DIR)'"; exit 1; }
	@CHECK_TIMEOUT=$(GATE_TIMEOUT) $(CHECK) $@ $(SIM_RUN) $(call gate_files,$(GATE_NETLIST_NOWRAP)) \
	  dv/tests/t_smoke.sv $(SIM_TOP) t_smoke $(SIM_SEED) 1 $(SIM_PARAM)NUM_CLUSTERS=$(GATE_CLUSTERS) \
	  $(call GATE_RANDOM_START,1) +lib=$(TB_LIB)

gate-t_wrapper_flow: $(GATE_NETLIST) images
	@test -d "$(GATE_CELL_DIR)" || { echo "$@: no ASAP7 cell models in '$(GATE_CELL_DIR)'"; exit 1; }
	@CHECK_TIMEOUT=$(GATE_TIMEOUT) $(CHECK) $@ $(SIM_RUN) $(call gate_files,$(GATE_NETLIST)) \
	  +incdir+dv/tests dv/tests/t_wrapper_flow.sv $(SIM_TOP) t_wrapper_flow $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=$(GATE_CLUSTERS) $(call GATE_RANDOM_START,1) +lib=$(TB_LIB)

# Every control output known after the reset sequence, from X
gate-xreset: $(GATE_NETLIST)
	@test -d "$(GATE_CELL_DIR)" || { echo "$@: no ASAP7 cell models in '$(GATE_CELL_DIR)'"; exit 1; }
	@CHECK_TIMEOUT=$(GATE_TIMEOUT) $(CHECK) $@ $(SIM_RUN) $(call gate_files,$(GATE_NETLIST)) dv/gate/t_gate_xreset.sv \
	  $(SIM_TOP) t_gate_xreset $(SIM_SEED) 1 $(SIM_PARAM)NUM_CLUSTERS=$(GATE_CLUSTERS)

.PHONY: gate-smoke gate-t_smoke gate-t_wrapper_flow gate-xreset
