# ============================================================================
# pnr.mk : synthesis and layout of each unit under the stock flow
# ============================================================================

include tools/pnr.mk

PNR_UNITS := cist_core_slice cist_cluster_tester cist_regfile cist_sequencer \
             cist_lib_fetch cist_ring_head cist_fault_mgr cist_wrapper

# The subsystem is laid out whole, with a flow config of its own
PNR_LBIST                 := cist_lbist_top
PNR_CONFIG_cist_lbist_top := pnr/lbist_config.mk

PNR_DIR    := build/pnr
PNR_CORES  ?= 3
PNR_REPORT := python3 scripts/pnr_report.py

# Folders of one unit, as the flow lays them out under its WORK_HOME
pnr_work    = $(CURDIR)/$(PNR_DIR)/$(1)
pnr_results = $(call pnr_work,$(1))/results/asap7/$(1)/base
pnr_logs    = $(call pnr_work,$(1))/logs/asap7/$(1)/base

# The flow is not built for parallel or keep-going make, so it gets none of
# the flags of this make.
pnr_flow = MAKEFLAGS= make --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/$(or $(PNR_CONFIG_$(1)),pnr/config.mk) \
             WORK_HOME=$(call pnr_work,$(1)) \
             PNR_UNIT=$(1) \
             NUM_CORES=$(PNR_CORES) \
             $(PNR_ROUTER_VARS)

# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------

# The flow starts from empty folders, because the synthesis step does not
# clear the results of an earlier run.
define pnr_unit_rule
pnr-$(1):
	@test -d "$$(FLOW_HOME)/platforms/asap7" || { echo "pnr-$(1): no flow scripts in '$$(FLOW_HOME)'"; exit 1; }
	@rm -rf $(call pnr_work,$(1))
	@mkdir -p $(call pnr_logs,$(1))
	@echo "pnr-$(1): synthesis"
	@start=$$$$(date +%s); \
	 $(call pnr_flow,$(1)) $(call PNR_SYNTH_VARS,$(call pnr_results,$(1))/1_0_synth.v,$(call pnr_results,$(1))/1_0_stages) \
	   $(PNR_SYNTH_TARGET) > $(call pnr_logs,$(1))/1_0_synth.log 2>&1 \
	   || { tail -n 20 $(call pnr_logs,$(1))/1_0_synth.log; exit 1; }; \
	 echo "synthesis $$$$(( $$$$(date +%s) - start ))" > $(call pnr_work,$(1))/run_time.txt
	@echo "pnr-$(1): layout"
	@start=$$$$(date +%s); \
	 $(call pnr_flow,$(1)) SYNTH_NETLIST_FILES=$(call pnr_results,$(1))/1_0_synth.v finish \
	   > $(call pnr_work,$(1))/flow.log 2>&1; status=$$$$?; \
	 echo "layout $$$$(( $$$$(date +%s) - start ))" >> $(call pnr_work,$(1))/run_time.txt; \
	 if [ $$$$status -ne 0 ]; then tail -n 20 $(call pnr_work,$(1))/flow.log; exit 1; fi
	@$(PNR_REPORT) $(PNR_DIR) $(1)

.PHONY: pnr-$(1)
endef

$(foreach unit,$(PNR_UNITS) $(PNR_LBIST),$(eval $(call pnr_unit_rule,$(unit))))

# ----------------------------------------------------------------------------
# All units
# ----------------------------------------------------------------------------

# Every unit is laid out even if one fails, then the table covers them all.
pnr-layout:
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)); status=$$?; \
	 $(PNR_REPORT) $(PNR_DIR) $(PNR_UNITS) && exit $$status

.PHONY: pnr-layout

# ----------------------------------------------------------------------------
# Logic BIST subsystem
# ----------------------------------------------------------------------------

pnr-lbist: pnr-$(PNR_LBIST)

.PHONY: pnr-lbist
