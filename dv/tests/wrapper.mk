# ============================================================================
# wrapper.mk : top-level tests of the test-access wrapper
# ============================================================================

WRAPPER_TESTS := t_wrapper_flow t_wrapper_resets t_nowrapper
WRAPPER_SIM   := $(WRAPPER_TESTS:%=wrapper-%)
WRAPPER_VL    := $(WRAPPER_TESTS:%=wrapper-vl-%)

# ============================================================================
# One cluster, in the simulator and in Verilator
# ============================================================================

test-wrapper: $(WRAPPER_SIM)

test-wrapper-vl: $(WRAPPER_VL)

$(WRAPPER_SIM): wrapper-%: images
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) +incdir+dv/tests dv/tests/$*.sv $(SIM_TOP) $* $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=1 +lib=$(TB_LIB)

$(WRAPPER_VL): wrapper-vl-%: images
	@mkdir -p $(TB_BUILD)/vl1/$*
	@$(CHECK) $@ bash -c '$(TB_VLT) $(TB_FILES) +incdir+dv/tests dv/tests/$*.sv --top-module $* \
	  -GNUM_CLUSTERS=1 -Mdir $(TB_BUILD)/vl1/$* -o sim && $(TB_BUILD)/vl1/$*/sim +lib=$(TB_LIB)'

TOP_TESTS    += test-wrapper
TOP_TESTS_VL += test-wrapper-vl

.PHONY: test-wrapper $(WRAPPER_SIM) $(WRAPPER_VL)
