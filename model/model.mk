# ============================================================================
# model.mk : Murphi model checks of the claim, buffer and partition protocols
# ============================================================================

SHELL := /bin/bash

MODEL_DIR     := model
MODEL_BUILD   := build/model
MODEL_RUMUR   := rumur --deadlock-detection stuck
MODEL_CC      := cc -O2 -mcx16
MODEL_LIMIT   := 300
MODEL_NAMES   := cist_claim cist_buffer cist_lbist_own

# ============================================================================
# Models as written
# ============================================================================

# A model passes when the verifier explores every state without an error and
# proves its liveness properties within the time limit.
define model_run
model-$(1): | $(MODEL_BUILD)
	@$(MODEL_RUMUR) --quiet --output $(MODEL_BUILD)/$(1).c $(MODEL_DIR)/$(1).m
	@$(MODEL_CC) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	@start=$$$$(date +%s); \
	timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; \
	rc=$$$$?; \
	secs=$$$$(( $$$$(date +%s) - start )); \
	summary=$$$$(grep -oE '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' $(MODEL_BUILD)/$(1).log); \
	if [ $$$$rc -eq 0 ] && grep -q 'No error found' $(MODEL_BUILD)/$(1).log; then \
	  echo "PASS model-$(1): $$$$summary (wall $$$${secs}s)"; \
	else \
	  echo "FAIL model-$(1) (exit $$$$rc, log $(MODEL_BUILD)/$(1).log)"; \
	  exit 1; \
	fi
endef

$(foreach name,$(MODEL_NAMES),$(eval $(call model_run,$(name))))

# ============================================================================
# Variants
# ============================================================================

# Each variant sets constants of a model (NAME=value, space separated) and
# expects a line of the verifier log: the error that a rule under test
# prevents, or "No error found" where a variant must still pass. The log
# keeps the trace that a directed test repeats.
MODEL_VARIANTS :=

model_sed = $(foreach setting,$(1),-e 's/^\(  $(word 1,$(subst =, ,$(setting))) *: \)[0-9a-z]*;/\1$(word 2,$(subst =, ,$(setting)));/')

define model_variant
MODEL_VARIANTS += model-variant-$(1)
model-variant-$(1): | $(MODEL_BUILD)
	@sed $(call model_sed,$(3)) $(MODEL_DIR)/$(2).m > $(MODEL_BUILD)/$(1).m
	@$(foreach setting,$(3),grep -q '^  $(word 1,$(subst =, ,$(setting))) *: $(word 2,$(subst =, ,$(setting)));' $(MODEL_BUILD)/$(1).m && ) true
	@$(MODEL_RUMUR) --threads 1 --quiet --output $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m
	@$(MODEL_CC) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	@timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; \
	if grep -q '$(4)' $(MODEL_BUILD)/$(1).log; then \
	  echo "PASS model-variant-$(1): $(3) gives \"$(4)\""; \
	else \
	  echo "FAIL model-variant-$(1): expected \"$(4)\" (log $(MODEL_BUILD)/$(1).log)"; \
	  exit 1; \
	fi
endef

$(eval $(call model_variant,abort-waits,cist_claim,RELEASE_ON_ABORT=false,abort bound exceeded))
$(eval $(call model_variant,abort-bound-tight,cist_claim,ABORT_BOUND=1,abort bound exceeded))
$(eval $(call model_variant,drain-presented,cist_claim,DRAIN_PRESENTED=false,presented VALID withdrawn))
$(eval $(call model_variant,w-grant-cycle,cist_claim,W_IN_GRANT_CYCLE=false,presented VALID withdrawn))
$(eval $(call model_variant,aw-taken-w,cist_claim,AW_FOR_TAKEN_W=false,core reset with network traffic))
$(eval $(call model_variant,early-release,cist_claim,GATE_TO_GRANT=false,grant while request is low))
$(eval $(call model_variant,drain-limit,cist_claim,LIMIT_KEEPS_CORE=false,presented VALID withdrawn))
$(eval $(call model_variant,no-guard,cist_buffer,STALE_GUARD=false,buffer written under a bound core))
$(eval $(call model_variant,no-refresh,cist_buffer,REFRESH_CYCLES=0,buffer written under a bound core))
$(eval $(call model_variant,empty-report,cist_buffer,STALE_GUARD=false FREE_IF_EMPTY=true,No error found))
$(eval $(call model_variant,late-grant,cist_lbist_own,IGNORE_LATE_GRANT=false,live traffic on an isolated))
$(eval $(call model_variant,old-grant,cist_lbist_own,REQUEST_AFTER_LOW=false,new request meets the grant))
$(eval $(call model_variant,early-free,cist_lbist_own,HOLD_UNTIL_LOW=false,isolation dropped while grant is high))

# ============================================================================
# Targets
# ============================================================================

$(MODEL_BUILD):
	@mkdir -p $@

model: $(addprefix model-,$(MODEL_NAMES)) $(MODEL_VARIANTS)

.PHONY: model $(addprefix model-,$(MODEL_NAMES)) $(MODEL_VARIANTS)
