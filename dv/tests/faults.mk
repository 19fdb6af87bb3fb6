# ============================================================================
# faults.mk : fault manager tests and the fault-injection campaign
# ============================================================================

FAULT_TESTS  := t_transient t_retry_bad t_log_full t_image_mid_epoch t_fault_campaign
FAULT_BUILD  ?= build/v4
FAULT_INC    := +incdir+dv/tests
FAULT_LOGS   ?= build/logs

# ============================================================================
# One cluster, in the simulator and in Verilator
# ============================================================================

faults-%: images
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) $(FAULT_INC) dv/tests/$*.sv $(SIM_TOP) $* $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=1 +lib=$(TB_LIB)

faults-vl-%: images
	@mkdir -p $(FAULT_BUILD)/vl1/$*
	@$(CHECK) $@ bash -c '$(TB_VLT) $(TB_FILES) $(FAULT_INC) dv/tests/$*.sv --top-module $* \
	  -GNUM_CLUSTERS=1 -Mdir $(FAULT_BUILD)/vl1/$* -o sim && $(FAULT_BUILD)/vl1/$*/sim +lib=$(TB_LIB)'

# The campaign again with no fault injected, on the same seed
faults-free: images
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) $(FAULT_INC) dv/tests/t_fault_campaign.sv \
	  $(SIM_TOP) t_fault_campaign $(SIM_SEED) 1 $(SIM_PARAM)NUM_CLUSTERS=1 +lib=$(TB_LIB) +fault_free

faults-vl-free: images
	@mkdir -p $(FAULT_BUILD)/vl1/free
	@$(CHECK) $@ bash -c '$(TB_VLT) $(TB_FILES) $(FAULT_INC) dv/tests/t_fault_campaign.sv \
	  --top-module t_fault_campaign -GNUM_CLUSTERS=1 -Mdir $(FAULT_BUILD)/vl1/free -o sim && \
	  $(FAULT_BUILD)/vl1/free/sim +lib=$(TB_LIB) +fault_free'

test-faults: $(FAULT_TESTS:%=faults-%) faults-free

test-faults-vl: $(FAULT_TESTS:%=faults-vl-%) faults-vl-free

TOP_TESTS    += test-faults
TOP_TESTS_VL += test-faults-vl

# ============================================================================
# Campaign at full size, with its table
# ============================================================================

campaign: images
	@status=0; start=$$SECONDS; \
	for run in faults free; do \
	  CHECK_TIMEOUT=$(TB_FULL_TIMEOUT) $(CHECK) campaign-$$run $(SIM_RUN) $(TB_FILES) $(FAULT_INC) \
	    dv/tests/t_fault_campaign.sv $(SIM_TOP) t_fault_campaign $(SIM_SEED) 1 \
	    $(SIM_PARAM)NUM_CLUSTERS=16 +lib=$(TB_LIB) $$([ $$run = free ] && echo +fault_free) \
	    || status=1; \
	done; \
	grep -h "^campaign:" $(FAULT_LOGS)/campaign-faults.log $(FAULT_LOGS)/campaign-free.log | cut -c11-; \
	echo "wall time of both runs: $$((SECONDS - start)) s"; \
	exit $$status

.PHONY: test-faults test-faults-vl faults-free faults-vl-free campaign
