# ============================================================================
# cov.mk : line, branch and cover point coverage
# ============================================================================

COVERAGE_DIR     := build/cov
COVERAGE_JOBS    ?= $(shell nproc)
COVERAGE_TIMEOUT ?= 3600
COVERAGE_FLAGS   := --coverage-line --coverage-user dv/cov/cist_cov.vlt
COVERAGE_POINTS  := dv/cov/cist_cover.sv
COVERAGE_REPORT  := python3 dv/cov/cov_report.py

include dv/cov/lbist_cov.mk

# ============================================================================
# Unit tests
# ============================================================================

# Sources and runs of each unit test. A run is one word, its plusargs joined
# by commas.
COVERAGE_UNITS := seq_fm seq_close cluster core_slice regfile lib_fetch ring_head wrapper

COVERAGE_SRC_seq_fm      := -f dv/unit/seq_fm/seq_fm.f --top-module tb_seq_fm
COVERAGE_RUNS_seq_fm     := +verilator+seed+1 +verilator+seed+2 +verilator+seed+3

COVERAGE_SRC_seq_close   := -f dv/unit/seq_fm/seq_fm.f --top-module tb_seq_close
COVERAGE_RUNS_seq_close  := +verilator+seed+1

COVERAGE_SRC_cluster     := -f dv/unit/cluster/cist_cluster_tb.f --top-module cist_cluster_tb
COVERAGE_RUNS_cluster    := +verilator+seed+1 +verilator+seed+2 +verilator+seed+3

COVERAGE_SRC_core_slice  := -f dv/unit/core_slice/cist_core_slice_tb.f \
                            --top-module cist_core_slice_tb
COVERAGE_RUNS_core_slice := +verilator+seed+1 +verilator+seed+2 +verilator+seed+3

COVERAGE_SRC_regfile     := $(REGFILE_F) --top-module cist_regfile_tb \
                            -CFLAGS -I$(CURDIR)/sw/include
COVERAGE_RUNS_regfile    := +seed=1

COVERAGE_SRC_lib_fetch   := -f dv/unit/lib_fetch/cist_lib_fetch_tb.f \
                            --top-module cist_lib_fetch_tb
COVERAGE_RUNS_lib_fetch  := +verilator+seed+1 +verilator+seed+2 +verilator+seed+3

COVERAGE_SRC_ring_head   := -f dv/unit/lib_fetch/cist_lib_fetch_tb.f \
                            --top-module cist_ring_head_tb
COVERAGE_RUNS_ring_head  := +verilator+seed+1 +verilator+seed+2 +verilator+seed+3

COVERAGE_SRC_wrapper     := --x-initial unique -f dv/unit/wrapper/files.f \
                            --top-module cist_wrapper_tb
COVERAGE_RUNS_wrapper    := +verilator+seed+1,+seed=1 +verilator+seed+2,+seed=2 \
                            +verilator+seed+3,+seed=3,+WRCK_PS=1800 \
                            +verilator+rand+reset+2,+verilator+seed+1,+seed=1,+test=powerup

$(COVERAGE_DIR)/unit-%.done:
	@mkdir -p $(COVERAGE_DIR)/unit/$* $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs
	@rm -f $(COVERAGE_DIR)/data/unit-$*-*.dat
	@$(VL_UNIT) -j 2 $(COVERAGE_FLAGS) $(COVERAGE_SRC_$*) $(COVERAGE_POINTS) \
	  -Mdir $(COVERAGE_DIR)/unit/$* -o tb >$(COVERAGE_DIR)/logs/unit-$*.build.log 2>&1 \
	  || { echo "FAIL build unit-$*"; exit 1; }
	@index=0; status=0; \
	for run in $(COVERAGE_RUNS_$*); do \
	  index=$$((index + 1)); \
	  $(COVERAGE_DIR)/unit/$*/tb $$(echo $$run | tr , ' ') +verilator+error+limit+1000 \
	    +verilator+coverage+file+$(COVERAGE_DIR)/data/unit-$*-$$index.dat \
	    >$(COVERAGE_DIR)/logs/unit-$*-$$index.log 2>&1 \
	    && ! grep -q "%Error" $(COVERAGE_DIR)/logs/unit-$*-$$index.log \
	    || { echo "FAIL run unit-$* $$run"; status=1; }; \
	done; \
	[ $$status -eq 0 ] && touch $@

# ============================================================================
# Top-level tests, one cluster
# ============================================================================

# Every top-level test but the long job-loss, pair coverage and stretch
# measurements. The longest runs are started first, so that none of them is
# left running alone at the end.
COVERAGE_LONG := t_passthru t_axi_lat t_fault_campaign t_reset_first_cycle t_wrapper_flow
COVERAGE_ALL  := $(filter-out $(SYS_TESTS),$(basename $(notdir $(wildcard dv/tests/t_*.sv))))
COVERAGE_TOPS := $(filter $(COVERAGE_LONG),$(COVERAGE_ALL)) \
                 $(filter-out $(COVERAGE_LONG),$(COVERAGE_ALL))

$(COVERAGE_DIR)/top-%.done:
	@mkdir -p $(COVERAGE_DIR)/top/$* $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs
	@rm -f $(COVERAGE_DIR)/data/top-$*.dat
	@$(TB_VLT) $(COVERAGE_FLAGS) -Idv/tests $(TB_FILES) $(COVERAGE_POINTS) dv/tests/$*.sv \
	  --top-module $* -GNUM_CLUSTERS=1 -Mdir $(COVERAGE_DIR)/top/$* -o sim \
	  >$(COVERAGE_DIR)/logs/top-$*.build.log 2>&1 \
	  || { echo "FAIL build top-$*"; exit 1; }
	@$(COVERAGE_DIR)/top/$*/sim +lib=$(TB_LIB) \
	  +verilator+coverage+file+$(COVERAGE_DIR)/data/top-$*.dat \
	  >$(COVERAGE_DIR)/logs/top-$*.log 2>&1 \
	  && ! grep -q "%Error" $(COVERAGE_DIR)/logs/top-$*.log \
	  || { echo "FAIL run top-$*"; exit 1; }
	@touch $@

# ============================================================================
# Merge and report
# ============================================================================

COVERAGE_DONE := $(COVERAGE_TOPS:%=$(COVERAGE_DIR)/top-%.done) \
                 $(COVERAGE_UNITS:%=$(COVERAGE_DIR)/unit-%.done)

coverage-runs: $(COVERAGE_DONE)

coverage-manager-report:
	@verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat
	@verilator_coverage --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat
	@rm -rf $(COVERAGE_DIR)/annotated
	@verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(COVERAGE_DIR)/merged.dat >/dev/null
	@$(COVERAGE_REPORT) --data $(COVERAGE_DIR)/merged.dat --exclude dv/cov/exclusions.txt \
	  --points $(COVERAGE_POINTS) --holes $(COVERAGE_DIR)/holes.txt \
	  --out $(COVERAGE_DIR)/manager.txt

# Each block is reported and judged on its own data, so the subsystem's runs
# never change the manager's figures. A block without a report fails.
COVERAGE_BLOCKS := manager:$(COVERAGE_DIR)/manager.txt lbist:$(LBIST_COVERAGE_DIR)/summary.txt

coverage-report:
	@rm -f $(COVERAGE_DIR)/manager.txt $(LBIST_COVERAGE_DIR)/summary.txt
	@status=0; \
	 $(MAKE) --no-print-directory coverage-manager-report >/dev/null || status=1; \
	 $(MAKE) --no-print-directory coverage-lbist-report >/dev/null || status=1; \
	 for block in $(COVERAGE_BLOCKS); do \
	   file=$${block#*:}; \
	   if [ -s $$file ]; then cat $$file; else echo "Block: $${block%%:*}"; \
	     echo "Error: no report"; echo "FAIL coverage $${block%%:*}"; status=1; fi; \
	   echo; \
	 done >$(COVERAGE_DIR)/summary.txt; \
	 if [ $$status -eq 0 ]; then echo "PASS coverage"; else echo "FAIL coverage"; fi \
	   >>$(COVERAGE_DIR)/summary.txt; \
	 cat $(COVERAGE_DIR)/summary.txt; \
	 [ $$status -eq 0 ]

# Every run is kept even when one fails, so the report shows what the others
# reached, and the target still fails.
coverage: images
	@rm -rf $(COVERAGE_DONE) $(COVERAGE_DIR)/summary.txt $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs \
	  $(LBIST_COVERAGE_DIR)/*.done $(LBIST_COVERAGE_DIR)/data $(LBIST_COVERAGE_DIR)/logs
	@CHECK_TIMEOUT=$(COVERAGE_TIMEOUT) $(CHECK) coverage bash -c \
	  '$(MAKE) --no-print-directory -k -j$(COVERAGE_JOBS) coverage-runs coverage-lbist-runs; runs=$$?; \
	   $(MAKE) --no-print-directory coverage-report && [ $$runs -eq 0 ]'; \
	  status=$$?; cat $(COVERAGE_DIR)/summary.txt 2>/dev/null; exit $$status

.PHONY: coverage coverage-runs coverage-report coverage-manager-report
