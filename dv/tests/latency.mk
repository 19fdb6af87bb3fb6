# ============================================================================
# latency.mk : ring command latency of the quarantine registers
# ============================================================================

LATENCY_TESTS := t_cmd_latency
LATENCY_SIM   := $(LATENCY_TESTS:%=latency-%)
LATENCY_VL    := $(LATENCY_TESTS:%=latency-vl-%)
LATENCY_FULL  := $(LATENCY_TESTS:%=latency16-%)
LATENCY_BUILD ?= build/lat

# ============================================================================
# One cluster, in the simulator and in Verilator
# ============================================================================

test-latency: $(LATENCY_SIM)

test-latency-vl: $(LATENCY_VL)

$(LATENCY_SIM): latency-%: images
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) dv/tests/$*.sv $(SIM_TOP) $* $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=1 +lib=$(TB_LIB); \
	  status=$$?; grep "^cmd_latency:" $(TB_LOGS)/$@.log; exit $$status

$(LATENCY_VL): latency-vl-%: images
	@mkdir -p $(LATENCY_BUILD)/vl1/$*
	@$(CHECK) $@ bash -c '$(TB_VLT) $(TB_FILES) dv/tests/$*.sv --top-module $* \
	  -GNUM_CLUSTERS=1 -Mdir $(LATENCY_BUILD)/vl1/$* -o sim && $(LATENCY_BUILD)/vl1/$*/sim +lib=$(TB_LIB)'; \
	  status=$$?; grep "^cmd_latency:" $(TB_LOGS)/$@.log; exit $$status

TOP_TESTS    += test-latency
TOP_TESTS_VL += test-latency-vl

# ============================================================================
# Full size, sixteen clusters
# ============================================================================

# The worst latencies are printed whether the test passes or not
$(LATENCY_FULL): latency16-%: images
	@CHECK_TIMEOUT=$(TB_FULL_TIMEOUT) $(CHECK) $@ $(SIM_RUN) $(TB_FILES) dv/tests/$*.sv \
	  $(SIM_TOP) $* $(SIM_SEED) 1 $(SIM_PARAM)NUM_CLUSTERS=16 +lib=$(TB_LIB); \
	  status=$$?; grep "^cmd_latency:" $(TB_LOGS)/$@.log; exit $$status

cmd-latency: latency16-t_cmd_latency

.PHONY: test-latency test-latency-vl cmd-latency $(LATENCY_SIM) $(LATENCY_VL) $(LATENCY_FULL)
