# ============================================================================
# stream.mk : compression and bypass top-level tests
# ============================================================================
# Each test is a top module dv/lbist/tests/t_NAME.sv on the harness and file
# list of tb.mk, run by the checks lbist-NAME in the simulator and
# lbist-NAME-vl in Verilator (underscores of NAME become dashes), on fixed
# seeds.

STREAM_TESTS := cmp_model cmp_stalls cmp_cube cmp_xmask cmp_capture cmp_abort cmp_abort_phases \
                cmp_late_revoke cmp_reset cmp_modes cmp_nofc cmp_throughput byp_stuck byp_long

# Tests also run at the smallest size
STREAM_SMALL_TESTS := cmp_stalls byp_stuck

STREAM_FILES = $(LBIST_TB_FILES) +incdir+dv/lbist/tests
STREAM_SMALL = NUM_CHAINS=16 NUM_CHANNELS=4 NUM_DOMAINS=1 CHAIN_LEN_W=4 SNAP_DEPTH=2
STREAM_VL    = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --timescale 1ns/1ps --x-assign unique --x-initial unique -j 2
STREAM_VLRUN = +verilator+rand+reset+2 +verilator+seed+1 +verilator+error+limit+100

# ============================================================================
# One check per test and simulator
# ============================================================================
define stream_rules
lbist-$(subst _,-,$(1)):
	@$$(CHECK) $$@ $$(SIM_RUN) $$(STREAM_FILES) dv/lbist/tests/t_$(1).sv \
	  $$(SIM_TOP) t_$(1) $$(SIM_SEED) 1 $$(STREAM_ARGS_$(1))

lbist-$(subst _,-,$(1))-vl:
	@mkdir -p build/vl/lbist_v2_$(1)
	@$$(CHECK) $$@ bash -c '$$(STREAM_VL) $$(STREAM_FILES) dv/lbist/tests/t_$(1).sv \
	  --top-module t_$(1) -Mdir build/vl/lbist_v2_$(1) -o sim \
	  && build/vl/lbist_v2_$(1)/sim $$(STREAM_VLRUN) $$(STREAM_ARGS_$(1))'
endef

define stream_small_rules
lbist-$(subst _,-,$(1))-small:
	@$$(CHECK) $$@ $$(SIM_RUN) $$(STREAM_FILES) dv/lbist/tests/t_$(1).sv \
	  $$(SIM_TOP) t_$(1) $$(SIM_SEED) 2 $$(addprefix $$(SIM_PARAM),$$(STREAM_SMALL))

lbist-$(subst _,-,$(1))-small-vl:
	@mkdir -p build/vl/lbist_v2_$(1)_small
	@$$(CHECK) $$@ bash -c '$$(STREAM_VL) $$(STREAM_FILES) dv/lbist/tests/t_$(1).sv \
	  --top-module t_$(1) $$(addprefix -G,$$(STREAM_SMALL)) -Mdir build/vl/lbist_v2_$(1)_small \
	  -o sim && build/vl/lbist_v2_$(1)_small/sim $$(STREAM_VLRUN)'
endef

$(foreach t,$(STREAM_TESTS),$(eval $(call stream_rules,$(t))))
$(foreach t,$(STREAM_SMALL_TESTS),$(eval $(call stream_small_rules,$(t))))

STREAM_CHECKS := $(foreach t,$(STREAM_TESTS),lbist-$(subst _,-,$(t)) lbist-$(subst _,-,$(t))-vl) \
                 $(foreach t,$(STREAM_SMALL_TESTS),lbist-$(subst _,-,$(t))-small \
                   lbist-$(subst _,-,$(t))-small-vl)

lbist-stream-tests: $(STREAM_CHECKS)

# Port throughput of the throughput test
lbist-throughput: lbist-cmp-throughput
	@grep "^MEASURE throughput" build/logs/lbist-cmp-throughput.log

TOP_TESTS += $(STREAM_CHECKS)

.PHONY: lbist-stream-tests lbist-throughput $(STREAM_CHECKS)
