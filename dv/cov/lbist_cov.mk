# ============================================================================
# lbist_cov.mk : logic BIST subsystem coverage
# ============================================================================

LBIST_COVERAGE_DIR      := $(COVERAGE_DIR)/lbist
LBIST_COVERAGE_FLAGS    := --coverage-line --coverage-user dv/cov/cist_lbist_cov.vlt
LBIST_COVERAGE_POINTS   := dv/cov/cist_lbist_cover.sv
LBIST_COVERAGE_CHECKERS := dv/lbist/tb/cist_lbist_top_chk.sv dv/lbist/tb/cist_lbist_stream_port_chk.sv
LBIST_COVERAGE_SCOPE    := rtl/cist_lbist_top.f

# The test lists come from fragments included after this one, so every list
# below is expanded only when a recipe runs.

# ============================================================================
# Unit tests
# ============================================================================

LBIST_COVERAGE_UNITS        := own regfile

LBIST_COVERAGE_SRC_own       = -f $(OWN_F) --top-module cist_lbist_own_tb
LBIST_COVERAGE_RUNS_own     := +verilator+seed+1 +verilator+seed+2 +verilator+seed+3

LBIST_COVERAGE_SRC_regfile   = --top-module cist_lbist_regfile_tb $(LBIST_REGFILE_F) \
                               -CFLAGS -I$(CURDIR)/sw/include
LBIST_COVERAGE_RUNS_regfile := +seed=1 +seed=2 +seed=3

$(LBIST_COVERAGE_DIR)/unit-%.done:
	@mkdir -p $(LBIST_COVERAGE_DIR)/unit/$* $(LBIST_COVERAGE_DIR)/data $(LBIST_COVERAGE_DIR)/logs
	@rm -f $(LBIST_COVERAGE_DIR)/data/unit-$*-*.dat
	@$(VL_UNIT) -j 2 $(LBIST_COVERAGE_FLAGS) $(LBIST_COVERAGE_SRC_$*) $(LBIST_COVERAGE_POINTS) \
	  -Mdir $(LBIST_COVERAGE_DIR)/unit/$* -o tb >$(LBIST_COVERAGE_DIR)/logs/unit-$*.build.log 2>&1 \
	  || { echo "FAIL build lbist unit-$*"; exit 1; }
	@index=0; status=0; \
	for run in $(LBIST_COVERAGE_RUNS_$*); do \
	  index=$$((index + 1)); \
	  $(LBIST_COVERAGE_DIR)/unit/$*/tb $$(echo $$run | tr , ' ') +verilator+error+limit+1000 \
	    +verilator+coverage+file+$(LBIST_COVERAGE_DIR)/data/unit-$*-$$index.dat \
	    >$(LBIST_COVERAGE_DIR)/logs/unit-$*-$$index.log 2>&1 \
	    && ! grep -q "%Error\|^FAIL " $(LBIST_COVERAGE_DIR)/logs/unit-$*-$$index.log \
	    || { echo "FAIL run lbist unit-$* $$run"; status=1; }; \
	done; \
	[ $$status -eq 0 ] && touch $@

# ============================================================================
# Top-level tests
# ============================================================================

# Every test of both lists at the default size, the longest first. The
# smallest-size runs are left out, because they reached no line, branch or
# cover point that the default size misses and would add six builds.
LBIST_COVERAGE_LONG   = t_byp_long t_lbist_release t_lbist_abort t_cmp_cube
LBIST_COVERAGE_ALL    = $(addprefix t_lbist_,$(LBIST_TB_TESTS)) $(addprefix t_,$(STREAM_TESTS))
LBIST_COVERAGE_TOPS   = $(filter $(LBIST_COVERAGE_LONG),$(LBIST_COVERAGE_ALL)) \
                        $(filter-out $(LBIST_COVERAGE_LONG),$(LBIST_COVERAGE_ALL))

# File list and run arguments of the test's own Verilator check. A failed
# assertion prints %Error and still exits 0 under an error limit, so the log
# is read as well.
lbist_coverage_files = $(if $(filter t_lbist_%,$(1)),$(LBIST_TB_FILES),$(STREAM_FILES))
lbist_coverage_args  = $(if $(filter t_lbist_%,$(1)),$(LBIST_TB_VLRUN),$(STREAM_VLRUN) \
                         $(STREAM_ARGS_$(patsubst t_%,%,$(1))))

$(LBIST_COVERAGE_DIR)/top-%.done:
	@mkdir -p $(LBIST_COVERAGE_DIR)/top/$* $(LBIST_COVERAGE_DIR)/data $(LBIST_COVERAGE_DIR)/logs
	@rm -f $(LBIST_COVERAGE_DIR)/data/top-$*.dat
	@$(LBIST_TB_VL) $(LBIST_COVERAGE_FLAGS) $(call lbist_coverage_files,$*) $(LBIST_COVERAGE_POINTS) \
	  dv/lbist/tests/$*.sv --top-module $* -Mdir $(LBIST_COVERAGE_DIR)/top/$* -o sim \
	  >$(LBIST_COVERAGE_DIR)/logs/top-$*.build.log 2>&1 \
	  || { echo "FAIL build lbist top-$*"; exit 1; }
	@$(LBIST_COVERAGE_DIR)/top/$*/sim $(call lbist_coverage_args,$*) \
	  +verilator+coverage+file+$(LBIST_COVERAGE_DIR)/data/top-$*.dat \
	  >$(LBIST_COVERAGE_DIR)/logs/top-$*.log 2>&1 \
	  && ! grep -q "%Error\|^FAIL " $(LBIST_COVERAGE_DIR)/logs/top-$*.log \
	  || { echo "FAIL run lbist top-$*"; exit 1; }
	@touch $@

# ============================================================================
# Runs and report
# ============================================================================

LBIST_COVERAGE_DONE = $(LBIST_COVERAGE_TOPS:%=$(LBIST_COVERAGE_DIR)/top-%.done) \
                      $(LBIST_COVERAGE_UNITS:%=$(LBIST_COVERAGE_DIR)/unit-%.done)

# A sub-make, because the prerequisites of a rule here would be expanded
# before the test lists are defined
coverage-lbist-runs:
	@$(MAKE) --no-print-directory $(LBIST_COVERAGE_DONE)

coverage-lbist-report:
	@verilator_coverage --write $(LBIST_COVERAGE_DIR)/merged.dat $(LBIST_COVERAGE_DIR)/data/*.dat
	@verilator_coverage --write-info $(LBIST_COVERAGE_DIR)/merged.info $(LBIST_COVERAGE_DIR)/merged.dat
	@rm -rf $(LBIST_COVERAGE_DIR)/annotated
	@verilator_coverage --annotate $(LBIST_COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(LBIST_COVERAGE_DIR)/merged.dat >/dev/null
	@$(COVERAGE_REPORT) --block lbist --data $(LBIST_COVERAGE_DIR)/merged.dat \
	  --exclude dv/cov/exclusions.txt --scope $(LBIST_COVERAGE_SCOPE) \
	  --points $(LBIST_COVERAGE_POINTS) $(LBIST_COVERAGE_CHECKERS) \
	  --holes $(LBIST_COVERAGE_DIR)/holes.txt --out $(LBIST_COVERAGE_DIR)/summary.txt

.PHONY: coverage-lbist-runs coverage-lbist-report
