# ============================================================================
# defects.mk : quarantine release, tag wrap and epoch close tests
# ============================================================================

DEFECT_TESTS := t_quar_clr_claimed t_tag_wrap t_close_wrapper_wait
DEFECT_BUILD ?= build/d

# ============================================================================
# One cluster, in the simulator and in Verilator
# ============================================================================

test-defects: $(DEFECT_TESTS:%=defects-%)

test-defects-vl: $(DEFECT_TESTS:%=defects-vl-%)

defects-%: images
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) +incdir+dv/tests dv/tests/$*.sv $(SIM_TOP) $* $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=1 +lib=$(TB_LIB)

defects-vl-%: images
	@mkdir -p $(DEFECT_BUILD)/vl1/$*
	@$(CHECK) $@ bash -c '$(TB_VLT) $(TB_FILES) +incdir+dv/tests dv/tests/$*.sv --top-module $* \
	  -GNUM_CLUSTERS=1 -Mdir $(DEFECT_BUILD)/vl1/$* -o sim && $(DEFECT_BUILD)/vl1/$*/sim +lib=$(TB_LIB)'

TOP_TESTS    += test-defects
TOP_TESTS_VL += test-defects-vl

.PHONY: test-defects test-defects-vl
