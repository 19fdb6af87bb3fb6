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
