# ============================================================================
# ctl_abort.mk : ownership, abort and reset tests of cist_top
# ============================================================================

CTL_TESTS     := t_abort_corners t_resets t_short_resets
CTL_BUILD     ?= build/v3a
CTL_FULL_TEST ?= t_abort_corners

# ============================================================================
# One cluster, in the simulator and in Verilator
# ============================================================================

test-ctl: $(CTL_TESTS:%=ctl-%) ctl-rand-t_resets

test-ctl-vl: $(CTL_TESTS:%=ctl-vl-%) ctl-vl-rand-t_resets

ctl-%: images
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) dv/tests/$*.sv $(SIM_TOP) $* $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=1 +lib=$(TB_LIB)

ctl-vl-%: images
	@mkdir -p $(CTL_BUILD)/vl1/$*
	@$(CHECK) $@ bash -c '$(TB_VLT) $(TB_FILES) dv/tests/$*.sv --top-module $* \
	  -GNUM_CLUSTERS=1 -Mdir $(CTL_BUILD)/vl1/$* -o sim && $(CTL_BUILD)/vl1/$*/sim +lib=$(TB_LIB)'

# ============================================================================
# Random start state of the design
# ============================================================================

ctl-rand-%: images
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) dv/tests/$*.sv $(SIM_TOP) $* $(SIM_SEED) 7 \
	  $(call SIM_RANDOM_START,7,cist_top) $(SIM_PARAM)NUM_CLUSTERS=1 +lib=$(TB_LIB)

ctl-vl-rand-%: images
	@mkdir -p $(CTL_BUILD)/vlr/$*
	@$(CHECK) $@ bash -c '$(TB_VLT) --x-initial unique $(TB_FILES) dv/tests/$*.sv \
	  --top-module $* -GNUM_CLUSTERS=1 -Mdir $(CTL_BUILD)/vlr/$* -o sim && \
	  $(CTL_BUILD)/vlr/$*/sim +verilator+rand+reset+2 +verilator+seed+7 +lib=$(TB_LIB)'

# ============================================================================
# Abort figure at full size
# ============================================================================

abort-full: images
	@CHECK_TIMEOUT=$(TB_FULL_TIMEOUT) $(CHECK) full-$(CTL_FULL_TEST) $(SIM_RUN) $(TB_FILES) \
	  dv/tests/$(CTL_FULL_TEST).sv $(SIM_TOP) $(CTL_FULL_TEST) $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=16 +lib=$(TB_LIB)
	@grep -m1 "^abort: worst" $(TB_LOGS)/full-$(CTL_FULL_TEST).log

TOP_TESTS    += test-ctl
TOP_TESTS_VL += test-ctl-vl

.PHONY: test-ctl test-ctl-vl abort-full
