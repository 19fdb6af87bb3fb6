# ============================================================================
# tb.mk : logic BIST top-level tests
# ============================================================================
# Each test is a top module dv/lbist/tests/t_lbist_NAME.sv, run by the checks
# lbist-NAME in the simulator and lbist-NAME-vl in Verilator, on fixed seeds.

LBIST_TB_TESTS := signature faults xcells snapshots pops registers abort resets release

LBIST_TB_CHK_F := dv/lbist/chk/cist_lbist_chk.f
LBIST_TB_FILES := -f rtl/cist_lbist_top.f -f dv/macros/macros.f \
                  $(if $(wildcard $(LBIST_TB_CHK_F)),-f $(LBIST_TB_CHK_F)) -f dv/lbist/tb/cist_lbist_tb.f
LBIST_TB_VL    := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                  --timescale 1ns/1ps --x-assign unique --x-initial unique -j 2
LBIST_TB_VLRUN := +verilator+rand+reset+2 +verilator+seed+1 +verilator+error+limit+100

# Smallest shipped size
LBIST_TB_SMALL    := NUM_CHAINS=16 NUM_CHANNELS=4 NUM_DOMAINS=1 CHAIN_LEN_W=4 SNAP_DEPTH=2

# Tests that also start the design from a random state in the simulator
LBIST_TB_RANDOM   := resets

# ============================================================================
# One check per test and simulator
# ============================================================================
define lbist_tb_rules
lbist-$(1):
	@$$(CHECK) $$@ $$(SIM_RUN) $$(LBIST_TB_FILES) dv/lbist/tests/t_lbist_$(1).sv \
	  $$(SIM_TOP) t_lbist_$(1) $$(SIM_SEED) 1 \
	  $$(if $$(filter $(1),$$(LBIST_TB_RANDOM)),$$(call SIM_RANDOM_START,1,cist_lbist_top))

lbist-$(1)-vl:
	@mkdir -p build/vl/lbist_$(1)
	@$$(CHECK) $$@ bash -c '$$(LBIST_TB_VL) $$(LBIST_TB_FILES) dv/lbist/tests/t_lbist_$(1).sv \
	  --top-module t_lbist_$(1) -Mdir build/vl/lbist_$(1) -o sim && build/vl/lbist_$(1)/sim $$(LBIST_TB_VLRUN)'
endef

$(foreach t,$(LBIST_TB_TESTS),$(eval $(call lbist_tb_rules,$(t))))

# ============================================================================
# Tests also run at the smallest size
# ============================================================================
LBIST_TB_SMALL_TESTS := signature registers resets snapshots

define lbist_tb_small_rules
lbist-$(1)-small:
	@$$(CHECK) $$@ $$(SIM_RUN) $$(LBIST_TB_FILES) dv/lbist/tests/t_lbist_$(1).sv \
	  $$(SIM_TOP) t_lbist_$(1) $$(SIM_SEED) 2 $$(addprefix $$(SIM_PARAM),$$(LBIST_TB_SMALL)) \
	  $$(if $$(filter $(1),$$(LBIST_TB_RANDOM)),$$(call SIM_RANDOM_START,2,cist_lbist_top))

lbist-$(1)-small-vl:
	@mkdir -p build/vl/lbist_$(1)_small
	@$$(CHECK) $$@ bash -c '$$(LBIST_TB_VL) $$(LBIST_TB_FILES) dv/lbist/tests/t_lbist_$(1).sv \
	  --top-module t_lbist_$(1) $$(addprefix -G,$$(LBIST_TB_SMALL)) \
	  -Mdir build/vl/lbist_$(1)_small -o sim && build/vl/lbist_$(1)_small/sim $$(LBIST_TB_VLRUN)'
endef

$(foreach t,$(LBIST_TB_SMALL_TESTS),$(eval $(call lbist_tb_small_rules,$(t))))

LBIST_TB_CHECKS := $(foreach t,$(LBIST_TB_TESTS) \
                      $(addsuffix -small,$(LBIST_TB_SMALL_TESTS)),lbist-$(t) lbist-$(t)-vl)

lbist-tests: $(LBIST_TB_CHECKS)

# Worst release time of the release test
lbist-release-worst: lbist-release
	@grep "^MEASURE release_worst" build/logs/lbist-release.log

TOP_TESTS += $(LBIST_TB_CHECKS)

.PHONY: lbist-tests lbist-release-worst $(LBIST_TB_CHECKS)
