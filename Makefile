# ============================================================================
# Makefile : lint, tests, structural check, models and synthesis
# ============================================================================

SHELL := /bin/bash
.DEFAULT_GOAL := help

include tools/tools.mk

CHECK     := scripts/check.sh
RTL_F     := rtl/cist_top.f
CHK_F     := dv/chk/cist_chk.f
MACRO_F   := dv/macros/macros.f
VLT_FLAGS := -Wall --timing --assert -Wno-fatal
VL_LINT   := verilator --lint-only -Wall rtl/lint.vlt
MACRO_MODELS := $(shell cat $(MACRO_F))

# ============================================================================
# Help
# ============================================================================

help:
	@echo "make lint      Verilator -Wall and slang on each shipped build"
	@echo "make test      unit and top-level tests"
	@echo "make elab      structural check of the whole design"
	@echo "make test-vl   top-level tests in Verilator"
	@echo "make coverage  line, branch and cover-point coverage in Verilator"
	@echo "make formal    formal proofs and their assertions in simulation"
	@echo "make mutants   the deliberate test bugs of the mutant table"
	@echo "make mutant-eqv-m35  wrapper mutant m35 proved equal on free clocks"
	@echo "make mutant-eqv-m36  wrapper mutant m36 proved equal on free clocks"
	@echo "make synth     full-size synthesis and timing"
	@echo "make synth-lbist  logic BIST subsystem synthesis and timing"
	@echo "make pnr       layout of every unit, equivalence and gate-level runs"
	@echo "make pnr-layout  layout of every unit with the sign-off table"
	@echo "make pnr-eqv   routed unit netlists proved equal to their RTL"
	@echo "make pnr-lbist logic BIST subsystem layout with its sign-off table"
	@echo "make pnr-eqv-lbist  routed subsystem netlist proved equal to its RTL"
	@echo "make synth-eqv unit netlists synthesized alone proved equal to their RTL"
	@echo "make gate-smoke, gate-xreset"
	@echo "               one-cluster netlist: top-level tests, outputs known after reset"
	@echo "make gate-lbist-smoke, gate-lbist-xreset"
	@echo "               logic BIST netlist: top-level tests, outputs known after reset"
	@echo "make mutant-eqv-m39, -m62  logic BIST mutants proved equal"
	@echo "make model     Murphi models of the claim protocol, buffer handoff and partition handshake"
	@echo "make ci        lint, test, elab, mutants, coverage and formal, with a summary"

# ============================================================================
# Lint
# ============================================================================

# Builds B of lint-vl-B and lint-slang-B; lint takes them after the fragments
# are included (Tests, below)
LINT_BUILDS := wrap1 wrap0

lint-vl-wrap1:
	@$(CHECK) $@ $(VL_LINT) -f $(RTL_F) -f $(MACRO_F) --top-module cist_top -GWRAPPER_EN=1

lint-vl-wrap0:
	@$(CHECK) $@ $(VL_LINT) -f $(RTL_F) -f $(MACRO_F) --top-module cist_top -GWRAPPER_EN=0

lint-slang-wrap1:
	@$(CHECK) $@ slang -f $(RTL_F) -f $(MACRO_F) --top cist_top -G WRAPPER_EN=1

lint-slang-wrap0:
	@$(CHECK) $@ slang -f $(RTL_F) -f $(MACRO_F) --top cist_top -G WRAPPER_EN=0

# ============================================================================
# Structural check
# ============================================================================

# Builds B of elab-B; elab takes them after the fragments are included
ELAB_BUILDS := wrap1

elab-wrap1:
	@$(CHECK) $@ $(ELAB_CHECK) --top cist_top -f $(RTL_F)

# ============================================================================
# Tests
# ============================================================================

UNIT_TESTS   :=
TOP_TESTS    :=
TOP_TESTS_VL :=

-include dv/unit/unit.mk
-include dv/ref/ref.mk
-include dv/tb/tb.mk
-include $(wildcard dv/tests/*.mk)
-include dv/cov/cov.mk
-include formal/formal.mk
-include model/model.mk
-include model/stochastic/stoch.mk
-include $(wildcard dv/lbist/*.mk dv/lbist/unit/*/*.mk)

# The one-cluster top-level tests run in Verilator under make coverage, which
# builds them with coverage and fails on any failed run. test-vl runs them
# without coverage.
test: $(UNIT_TESTS) $(TOP_TESTS)

test-vl: $(TOP_TESTS_VL)

# Lint and structural check of each build, with those that fragments add
lint: $(LINT_BUILDS:%=lint-vl-%) $(LINT_BUILDS:%=lint-slang-%)

elab: $(ELAB_BUILDS:%=elab-%)

# ============================================================================
# CI
# ============================================================================

# Like .ci/run, without its installs and its separate image build: fails when
# the make call fails or the summary does. CI's check wrapper records each
# result as check.sh does, but a failing known issue does not fail its target.
ci:
	@rm -rf build/results
	@status=0; \
	 CI_TOP=$(CURDIR) $(MAKE) --no-print-directory -k CHECK=scripts/ci_check.sh \
	   lint test elab mutants coverage formal || { status=1; echo "ci: the make call failed"; }; \
	 scripts/summary.sh || status=1; \
	 exit $$status

# Every check that `make lint test elab mutants coverage formal` records in
# build/results/NAME, one a line. scripts/summary.sh fails on each one without
# a result. The list is read from the variables of those targets, so a make
# fragment's checks are expected as soon as it appends them to:
#   LINT_BUILDS   build B, with rules lint-vl-B and lint-slang-B
#   ELAB_BUILDS   build B, with a rule elab-B
#   UNIT_TESTS    check names, or names of targets whose prerequisites are
#   TOP_TESTS     checks (or again such targets), expanded through make's
#                 database
#   MUTANT_TESTS  unit tests whose rows of dv/mutants/mutants.tsv run as the
#                 checks mutant-ID (scripts/mutants/run.sh must know the unit)
# plus the check coverage, and FORMAL_CHECKS, which the formal target runs
# from formal/formal.mk alone. Include a fragment with the -include lines of
# Tests, before the rules of test, lint and elab read these lists; a check
# appended too late is listed but not run, and so fails.
list-checks:
	@{ printf '%s\n' $(LINT_BUILDS:%=lint-vl-%) $(LINT_BUILDS:%=lint-slang-%) $(ELAB_BUILDS:%=elab-%); \
	   $(MAKE) --no-print-directory -pq list-checks-db 2>/dev/null \
	     | awk -f scripts/leaf_checks.awk -v goals='$(UNIT_TESTS) $(TOP_TESTS)'; \
	   printf '%s\n' coverage $(FORMAL_CHECKS); \
	   grep -v '^#' dv/mutants/mutants.tsv | tail -n +2 \
	     | awk -F'\t' -v tests=' $(MUTANT_TESTS) ' 'index(tests, " " $$8 " ") { print "mutant-" $$1 }'; \
	 } | awk '!seen[$$0]++'

# A goal with nothing to do, for the database that list-checks reads
list-checks-db:

clean:
	rm -rf build

.PHONY: help lint elab test ci list-checks list-checks-db clean $(addprefix lint-vl-,$(LINT_BUILDS)) \
        $(addprefix lint-slang-,$(LINT_BUILDS)) $(ELAB_BUILDS:%=elab-%)

# ============================================================================
# Synthesis
# ============================================================================

include syn/synth.mk
-include syn/lbist.mk
-include syn/eqv.mk
-include dv/gate/gate.mk
-include dv/gate/lbist_gate.mk

synth:
	@test -d "$(SYN_LIB_DIR)" || { echo "synth: no ASAP7 libraries in '$(SYN_LIB_DIR)' (set FLOW_HOME)"; exit 1; }
	@mkdir -p $(SYN_DIR)
	@$(SYNTH_RUN) $(SYN_SETTINGS) 2>$(SYN_DIR)/synth.log || { tail -n 20 $(SYN_DIR)/synth.log; exit 1; }

.PHONY: synth

# ============================================================================
# Layout
# ============================================================================

include pnr/pnr.mk

# Sign-off: every unit of the manager and the logic BIST subsystem laid out,
# each routed netlist proved equal to its RTL, and the manager's one-cluster
# netlist and the subsystem's netlist run from a random state and from X. The
# equivalence and gate-level steps run even when a layout fails.
pnr:
	@$(MAKE) --no-print-directory -k pnr-layout pnr-lbist; layout=$$?; \
	 $(MAKE) --no-print-directory -k pnr-eqv pnr-eqv-lbist gate-smoke gate-xreset \
	   gate-lbist-smoke gate-lbist-xreset; rest=$$?; \
	 [ $$layout -eq 0 ] && [ $$rest -eq 0 ]

.PHONY: pnr

# ============================================================================
# Mutants
# ============================================================================

# Units whose own tests pass, so that their share of the mutants runs in CI
MUTANT_TESTS += unit-seq-fm unit-cluster unit-core-slice unit-regfile unit-wrapper \
                unit-lib-fetch unit-ring-head

mutants:
	@MUTANT_TESTS='$(MUTANT_TESTS)' scripts/mutants/run.sh

# Wrapper rows against the RTL on free clocks. m35 and m36 must be proved
# equal, m35 with its cover points reached. m34 passes only when the miter
# shows it different at the wrapper ports.
mutant-eqv-m35:
	@$(CHECK) $@ bash -c 'scripts/mutants/eqv.sh m35 induction && scripts/mutants/eqv.sh m35 cover'

mutant-eqv-m36:
	@$(CHECK) $@ scripts/mutants/eqv.sh m36 down

mutant-eqv-m34:
	@$(CHECK) $@ bash -c 'scripts/mutants/eqv.sh $(@:mutant-eqv-%=%) pdr; test $$? -eq 2 \
	  && grep -q "failed assertion" build/mutants/$(@:mutant-eqv-%=%)-eqv/pdr/logfile.txt'

.PHONY: mutants mutant-eqv-m34 mutant-eqv-m35 mutant-eqv-m36
