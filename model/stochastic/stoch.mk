# ============================================================================
# stoch.mk : stochastic coverage model of the test windows
# ============================================================================

SHELL          := /bin/bash

PYTHON         ?= python3
STOCH_MODEL    := model/stochastic/coverage_model.py
STOCH_BUILD    := build/stoch

STOCH_WINDOW   ?= 20000
STOCH_CORES    ?= 64
STOCH_LENGTHS  ?= 2000:6000:16
STOCH_STRETCH  ?= 1.1
STOCH_OVERHEAD ?= 150
STOCH_HORIZON  ?= 3000000
STOCH_RUNS     ?= 20
STOCH_SEED     ?= 1
STOCH_BUSY     ?= queue
STOCH_SWEEP    ?= 2000,4000,6000,8000,10000,12000,15000,20000,30000,40000,50000,60000

STOCH_ARGS      = --cores $(STOCH_CORES) --lengths $(STOCH_LENGTHS) --stretch $(STOCH_STRETCH) \
                  --overhead $(STOCH_OVERHEAD) --horizon $(STOCH_HORIZON) \
                  --runs $(STOCH_RUNS) --seed $(STOCH_SEED) --busy-periods $(STOCH_BUSY)

.PHONY: stoch stoch-sweep stoch-passthru

# ============================================================================
# Prediction at one window length
# ============================================================================

stoch: | $(STOCH_BUILD)
	@set -o pipefail; $(PYTHON) $(STOCH_MODEL) --window $(STOCH_WINDOW) $(STOCH_ARGS) \
	  | tee $(STOCH_BUILD)/stoch.txt

# ============================================================================
# Table against window length
# ============================================================================

stoch-sweep: | $(STOCH_BUILD)
	@set -o pipefail; $(PYTHON) $(STOCH_MODEL) --sweep $(STOCH_SWEEP) $(STOCH_ARGS) \
	  | tee $(STOCH_BUILD)/sweep.txt

# ============================================================================
# Time to the last pair of t_passthru at full size
# ============================================================================

# Run lengths alone, stretch and claim overhead of the test's library from
# t_stretch on that library at one cluster. The job queues start empty when
# the test sets its load, 364 cycles before the epoch opens. Idle gaps are
# the mean job gap at 70% load with a mean job of 87,560 cycles, and the image
# takes the full-size delivery time.
PASSTHRU_ARGS  := --window 4000 --cores 64 --lengths 4473,21414,4231,5552,11151,428 \
                  --stretch 0.999 --overhead 138 --image-cycles 545 --idle-mean 125086 \
                  --start empty --lead 364 --horizon 10000000 --runs 10000 --seed 1

stoch-passthru: | $(STOCH_BUILD)
	@set -o pipefail; $(PYTHON) $(STOCH_MODEL) --complete $(PASSTHRU_ARGS) \
	  | tee $(STOCH_BUILD)/passthru.txt

$(STOCH_BUILD):
	@mkdir -p $@
