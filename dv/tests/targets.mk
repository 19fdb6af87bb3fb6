# ============================================================================
# targets.mk : job loss, pair coverage and contention stretch
# ============================================================================

SYS_TESTS       := t_jobloss t_coverage t_stretch
SYS_LIB         := $(IMAGE_DIR)/coverage.lst
SYS_DIR         := build/t
SYS_WINDOW      := 8000
STRETCH_FIGURES := $(SYS_DIR)/stretch.txt

# Half the full-size span keeps the one-cluster job trace short enough for CI
SYS_ARGS_t_jobloss := +span=500000

# ============================================================================
# One cluster, in the simulator and in Verilator
# ============================================================================

test-sys: $(SYS_TESTS:%=sys-%)

test-sys-vl: $(SYS_TESTS:%=sys-vl-%)

sys-%: images-cov
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) dv/tests/$*.sv $(SIM_TOP) $* $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=1 +lib=$(SYS_LIB) $(SYS_ARGS_$*)

sys-vl-%: images-cov
	@mkdir -p $(SYS_DIR)/vl1/$*
	@$(CHECK) $@ bash -c '$(TB_VLT) $(TB_FILES) dv/tests/$*.sv --top-module $* \
	  -GNUM_CLUSTERS=1 -Mdir $(SYS_DIR)/vl1/$* -o sim && $(SYS_DIR)/vl1/$*/sim +lib=$(SYS_LIB) $(SYS_ARGS_$*)'

TOP_TESTS    += test-sys
TOP_TESTS_VL += test-sys-vl

# ============================================================================
# Full size, sixteen clusters, each printing its figure
# ============================================================================

# The figures are printed whether the test passes or not, and the target
# fails with the test.
sys16-%: images-cov
	@mkdir -p $(SYS_DIR)
	@CHECK_TIMEOUT=$(TB_FULL_TIMEOUT) $(CHECK) $@ $(SIM_RUN) $(TB_FILES) dv/tests/$*.sv \
	  $(SIM_TOP) $* $(SIM_SEED) 1 $(SIM_PARAM)NUM_CLUSTERS=16 +lib=$(SYS_LIB); \
	  status=$$?; grep -E "^(jobloss|coverage|stretch):" $(TB_LOGS)/$@.log; exit $$status

jobloss: sys16-t_jobloss

stretch: sys16-t_stretch
	@grep "^stretch:" $(TB_LOGS)/sys16-t_stretch.log >$(STRETCH_FIGURES)

$(STRETCH_FIGURES):
	@$(MAKE) --no-print-directory stretch

# Measured coverage, then the stochastic model on the measured lengths,
# stretch and claim overhead at the default window
coverage-target: $(STRETCH_FIGURES)
	@$(MAKE) --no-print-directory sys16-t_coverage; status=$$?; \
	  echo "model: lengths, stretch and overhead from $(STRETCH_FIGURES)"; \
	  $(MAKE) --no-print-directory -f model/stochastic/stoch.mk stoch \
	    STOCH_BUILD=$(SYS_DIR)/stoch STOCH_WINDOW=$(SYS_WINDOW) \
	    STOCH_LENGTHS=$$(sed -n 's/^stretch: alone lengths //p' $(STRETCH_FIGURES)) \
	    STOCH_STRETCH=$$(sed -n 's/^stretch: overall \([0-9.]*\).*/\1/p' $(STRETCH_FIGURES)) \
	    STOCH_OVERHEAD=$$(sed -n 's/^stretch: overhead \([0-9]*\).*/\1/p' $(STRETCH_FIGURES)) \
	    || status=1; \
	  exit $$status

.PHONY: test-sys test-sys-vl jobloss stretch coverage-target
