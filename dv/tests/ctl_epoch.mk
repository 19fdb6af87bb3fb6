# ============================================================================
# ctl_epoch.mk : window rotation and epoch tests of cist_top
# ============================================================================

EPOCH_TESTS := t_rotation t_epochs t_rotate_bind
EPOCH_BUILD ?= build/v3b

# ============================================================================
# One cluster, in the simulator and in Verilator
# ============================================================================

test-epoch: $(EPOCH_TESTS:%=epoch-%)

test-epoch-vl: $(EPOCH_TESTS:%=epoch-vl-%)

epoch-%: images
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) dv/tests/$*.sv $(SIM_TOP) $* $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=1 +lib=$(TB_LIB)

epoch-vl-%: images
	@mkdir -p $(EPOCH_BUILD)/vl1/$*
	@$(CHECK) $@ bash -c '$(TB_VLT) $(TB_FILES) dv/tests/$*.sv --top-module $* \
	  -GNUM_CLUSTERS=1 -Mdir $(EPOCH_BUILD)/vl1/$* -o sim && \
	  $(EPOCH_BUILD)/vl1/$*/sim +lib=$(TB_LIB)'

# ============================================================================
# Two clusters, for the cases that need a second stop on the ring
# ============================================================================

test-epoch2: epoch2-t_rotation

test-epoch2-vl: epoch2-vl-t_rotation

epoch2-%: images
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) dv/tests/$*.sv $(SIM_TOP) $* $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=2 +lib=$(TB_LIB)

epoch2-vl-%: images
	@mkdir -p $(EPOCH_BUILD)/vl2/$*
	@$(CHECK) $@ bash -c '$(TB_VLT) $(TB_FILES) dv/tests/$*.sv --top-module $* \
	  -GNUM_CLUSTERS=2 -Mdir $(EPOCH_BUILD)/vl2/$* -o sim && \
	  $(EPOCH_BUILD)/vl2/$*/sim +lib=$(TB_LIB)'

TOP_TESTS    += test-epoch test-epoch2
TOP_TESTS_VL += test-epoch-vl test-epoch2-vl

.PHONY: test-epoch test-epoch2
