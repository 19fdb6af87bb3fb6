# ============================================================================
# lbist.mk : lint and structural check of the logic BIST subsystem
# ============================================================================

LBIST_F     := rtl/cist_lbist_top.f
LBIST_VLT   := rtl/lbist/lint.vlt

# Default size, and the smallest chain count with one channel per domain pair
LBIST_SMALL := -GNUM_CHAINS=16 -GNUM_CHANNELS=4 -GNUM_DOMAINS=1 -GCHAIN_LEN_W=4 -GSNAP_DEPTH=2

LINT_BUILDS += lbist lbist_small
ELAB_BUILDS += lbist

lint-vl-lbist:
	@$(CHECK) $@ verilator --lint-only -Wall $(LBIST_VLT) -f $(LBIST_F) -f $(MACRO_F) --top-module cist_lbist_top

lint-vl-lbist_small:
	@$(CHECK) $@ verilator --lint-only -Wall $(LBIST_VLT) -f $(LBIST_F) -f $(MACRO_F) --top-module cist_lbist_top $(LBIST_SMALL)

lint-slang-lbist:
	@$(CHECK) $@ slang -f $(LBIST_F) -f $(MACRO_F) --top cist_lbist_top

lint-slang-lbist_small:
	@$(CHECK) $@ slang -f $(LBIST_F) -f $(MACRO_F) --top cist_lbist_top $(subst -G,-G ,$(LBIST_SMALL))

# The clock gate holds the one intended latch, so it is left out as a black box
elab-lbist:
	@$(CHECK) $@ $(ELAB_CHECK_GATED) --top cist_lbist_top -f $(LBIST_F)

.PHONY: lint-vl-lbist lint-vl-lbist_small lint-slang-lbist lint-slang-lbist_small elab-lbist

# ============================================================================
# Top-level suite in one check
# ============================================================================

# Every top-level test of the subsystem in the simulator at the default size,
# seed 1, stopping at the first failure. The longest bypass run stays out
# because it takes longer than all the others together. The mutants of every
# unit outside the partition domain run against this check.
LBIST_SUITE = $(addprefix t_lbist_,$(LBIST_TB_TESTS)) $(addprefix t_,$(filter-out byp_long,$(STREAM_TESTS)))

lbist-top:
	@$(CHECK) $@ bash -c 'for test in $(LBIST_SUITE); do \
	  echo "== $$test"; \
	  $(SIM_RUN) $(STREAM_FILES) dv/lbist/tests/$$test.sv $(SIM_TOP) $$test $(SIM_SEED) 1 || exit 1; \
	done'

MUTANT_TESTS += unit-lbist-own lbist-top

.PHONY: lbist-top

# ============================================================================
# Mutant equivalence
# ============================================================================

# Clock controller and stream port rows in the whole subsystem against the
# RTL, under the APB4 requester rules with every other input free, both
# resets included, at the default and the smallest size. m39 and m62 must be
# proved equal. m40 and m63 pass only when the miter shows them different at
# both sizes, which shows that the miter can fail.
LBIST_EQV_TIMEOUT ?= 1800

mutant-eqv-m39 mutant-eqv-m62:
	@CHECK_TIMEOUT=$(LBIST_EQV_TIMEOUT) $(CHECK) $@ bash -c 'for task in pdr_small pdr; do \
	  scripts/mutants/eqv_lbist.sh $(@:mutant-eqv-%=%) $$task || exit 1; done'

mutant-eqv-m40 mutant-eqv-m63:
	@CHECK_TIMEOUT=$(LBIST_EQV_TIMEOUT) $(CHECK) $@ bash -c 'for task in pdr_small pdr; do \
	  scripts/mutants/eqv_lbist.sh $(@:mutant-eqv-%=%) $$task; test $$? -eq 2 \
	  && grep -q "failed assertion" build/mutants/$(@:mutant-eqv-%=%)-eqv/$$task/logfile.txt || exit 1; done'

.PHONY: mutant-eqv-m39 mutant-eqv-m40 mutant-eqv-m62 mutant-eqv-m63
