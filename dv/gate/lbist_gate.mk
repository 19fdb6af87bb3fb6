# ============================================================================
# lbist_gate.mk : logic BIST subsystem tests on its routed netlist
# ============================================================================

LBIST_GATE_NETLIST ?= build/pnr/cist_lbist_top/results/asap7/cist_lbist_top/base/6_final.v
LBIST_GATE_TIMEOUT ?= 1800

# Harness without the unit checkers, which bind to unit internals that a
# netlist does not keep. Both port checkers stay in at the default size.
LBIST_GATE_TB := $(shell awk '$$1 == "-f" { while ((getline line < $$2) > 0) print line; next } \
                   { print }' dv/lbist/tb/cist_lbist_tb.f)

# No macro models. The only one the subsystem uses is the clock gate cell,
# which the kit's cell models already hold.
lbist_gate_files = $(GATE_SIM_FLAGS) -DCIST_NETLIST $(GATE_CELLS) $(LBIST_GATE_NETLIST) \
                   rtl/lbist/cist_lbist_taps_pkg.sv $(LBIST_GATE_TB) +incdir+dv/lbist/tests

# One LBIST test and two compression tests at the default size
LBIST_GATE_TESTS := t_lbist_signature t_cmp_stalls t_cmp_cube

# ============================================================================
# Netlist and cell models
# ============================================================================

gate-lbist-inputs:
	@test -d "$(GATE_CELL_DIR)" || { echo "$@: no ASAP7 cell models in '$(GATE_CELL_DIR)'"; exit 1; }
	@test -f "$(LBIST_GATE_NETLIST)" || { echo "$@: no netlist '$(LBIST_GATE_NETLIST)'." \
	  "Lay out the subsystem first, or set LBIST_GATE_NETLIST (make synth-lbist writes" \
	  "build/synth-lbist/cist_lbist_top.v)"; exit 1; }
	@echo "netlist $(LBIST_GATE_NETLIST)"

# ============================================================================
# Tests
# ============================================================================

# Each test with the flip-flops of the cells starting at random values
define lbist_gate_rules
gate-lbist-$(1): gate-lbist-inputs
	@CHECK_TIMEOUT=$$(LBIST_GATE_TIMEOUT) $$(CHECK) $$@ $$(SIM_RUN) $$(lbist_gate_files) \
	  dv/lbist/tests/$(1).sv $$(SIM_TOP) $(1) $$(SIM_SEED) 1 $$(call GATE_RANDOM_START,1)
endef

$(foreach t,$(LBIST_GATE_TESTS),$(eval $(call lbist_gate_rules,$(t))))

gate-lbist-smoke: $(LBIST_GATE_TESTS:%=gate-lbist-%)

# Every control output known after both resets, from X, through idle
# stretches, register accesses, an LBIST run, a compression run and a bypass
# run
gate-lbist-xreset: gate-lbist-inputs
	@CHECK_TIMEOUT=$(LBIST_GATE_TIMEOUT) $(CHECK) $@ $(SIM_RUN) $(lbist_gate_files) \
	  dv/gate/t_lbist_gate_xreset.sv $(SIM_TOP) t_lbist_gate_xreset $(SIM_SEED) 1

.PHONY: gate-lbist-inputs gate-lbist-smoke gate-lbist-xreset $(LBIST_GATE_TESTS:%=gate-lbist-%)
