# ============================================================================
# formal.mk : SymbiYosys proofs and their assertions in simulation
# ============================================================================

SHELL := /bin/bash

ifeq ($(origin SIM_RUN),undefined)
include tools/tools.mk
endif

CHECK          ?= scripts/check.sh
FORMAL_BUILD   := build/formal
FORMAL_JOBS    ?= $(shell nproc)
FORMAL_TIMEOUT ?= 540
SBY            := sby -f
FORMAL_VL      := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                  --timescale 1ns/1ps

FORMAL_CHECKS :=

# ============================================================================
# Proofs
# ============================================================================

# A proof passes only when every assertion is proved. A counterexample, an
# undecided engine or the time limit is a failure.
define formal_proof
FORMAL_CHECKS += formal-$(1)
formal-$(1):
	@CHECK_TIMEOUT=$$(FORMAL_TIMEOUT) $$(CHECK) formal-$(1) \
	  $$(SBY) -d $$(FORMAL_BUILD)/$(1) $(2) $(3)
endef

$(eval $(call formal_proof,core-iso-pulse3,formal/core_iso/cist_core_iso.sby,pulse3))
$(eval $(call formal_proof,core-iso-pulse32,formal/core_iso/cist_core_iso.sby,pulse32))
$(eval $(call formal_proof,core-iso-pulse1,formal/core_iso/cist_core_iso.sby,pulse1))
$(eval $(call formal_proof,core-iso-cover,formal/core_iso/cist_core_iso.sby,cover))
$(eval $(call formal_proof,ring-head-safety,formal/ring_head/cist_ring_head.sby,safety))
$(eval $(call formal_proof,ring-head-progress,formal/ring_head/cist_ring_head.sby,progress))
$(eval $(call formal_proof,ring-head-cover,formal/ring_head/cist_ring_head.sby,cover))
$(eval $(call formal_proof,fifo-depth1,formal/fifo/cist_fifo.sby,depth1))
$(eval $(call formal_proof,fifo-depth3,formal/fifo/cist_fifo.sby,depth3))
$(eval $(call formal_proof,fifo-depth8,formal/fifo/cist_fifo.sby,depth8))
$(eval $(call formal_proof,fifo-cover,formal/fifo/cist_fifo.sby,cover))
$(eval $(call formal_proof,async-fifo-depth2,formal/async_fifo/cist_async_fifo.sby,depth2))
$(eval $(call formal_proof,async-fifo-depth4,formal/async_fifo/cist_async_fifo.sby,depth4))
$(eval $(call formal_proof,async-fifo-depth8,formal/async_fifo/cist_async_fifo.sby,depth8))
$(eval $(call formal_proof,async-fifo-cover,formal/async_fifo/cist_async_fifo.sby,cover))
$(eval $(call formal_proof,fault-mgr-prove,formal/fault_mgr/cist_fault_mgr.sby,prove))
$(eval $(call formal_proof,wrapper-cdc-order,formal/wrapper_cdc/cist_wrapper_cdc.sby,prove))
$(eval $(call formal_proof,wrapper-cdc-pointer,formal/wrapper_cdc/cist_wrapper_cdc.sby,pointer))
$(eval $(call formal_proof,wrapper-cdc-cover,formal/wrapper_cdc/cist_wrapper_cdc.sby,cover))

# The pass map clears take LIB_ENTRIES cycles, too deep for a cover search.
# The bounded search must instead break an assertion that rules out a second
# pass of the marked bit, which shows the recording path can be reached. It
# runs with a library of 16 entries, for the reason given in the .sby file.
FORMAL_CHECKS += formal-fault-mgr-reach

formal-fault-mgr-reach:
	@CHECK_TIMEOUT=$(FORMAL_TIMEOUT) $(CHECK) $@ bash -c '$(SBY) -d $(FORMAL_BUILD)/fault-mgr-reach \
	  formal/fault_mgr/cist_fault_mgr.sby reach; test $$? -eq 2 \
	  && grep -q "failed assertion .*a_no_second_pass" $(FORMAL_BUILD)/fault-mgr-reach/logfile.txt'

# ============================================================================
# Assertions in simulation
# ============================================================================

# The claim assertions ride on the core slice test. One run of three seeds
# feeds two results, so that a failure of one assertion does not hide the
# other.
ISO_SVA_LOG := $(FORMAL_BUILD)/sva_core_iso.log

FORMAL_CHECKS += formal-sva-core-iso-quiet formal-sva-core-iso-abort

$(ISO_SVA_LOG):
	@mkdir -p $(FORMAL_BUILD)
	@for seed in 1 2 3; do \
	  $(SIM_RUN) -f dv/unit/core_slice/cist_core_slice_tb.f dv/chk/cist_core_iso_fv_sva.sv \
	    $(SIM_TOP) cist_core_slice_tb $(SIM_SEED) $$seed; \
	done >$@ 2>&1 || true

formal-sva-core-iso-quiet: $(ISO_SVA_LOG)
	@$(CHECK) $@ bash -c 'test $$(grep -c "^PASS core_slice" $<) -eq 3 \
	  && ! grep -q "u_fv_sva.a_reset_quiet" $<'

formal-sva-core-iso-abort: $(ISO_SVA_LOG)
	@$(CHECK) $@ bash -c 'test $$(grep -c "^PASS core_slice" $<) -eq 3 \
	  && ! grep -q "u_fv_sva.a_abort_pulse" $<'

FORMAL_CHECKS += formal-sva-ring-head

formal-sva-ring-head:
	@$(CHECK) $@ bash -c 'for seed in 1 2 3; do \
	  $(SIM_RUN) -f dv/unit/lib_fetch/cist_lib_fetch_tb.f dv/chk/cist_ring_head_fv_sva.sv \
	    $(SIM_TOP) cist_ring_head_tb $(SIM_SEED) $$seed || exit 1; done'

FORMAL_CHECKS += formal-sva-fault-mgr

formal-sva-fault-mgr:
	@$(CHECK) $@ bash -c 'for seed in 1 2 3; do \
	  $(SIM_RUN) -f dv/unit/seq_fm/seq_fm.f dv/chk/cist_fault_mgr_fv_sva.sv \
	    $(SIM_TOP) tb_seq_fm $(SIM_SEED) $$seed || exit 1; done'

FIFO_SVA_FILES  := rtl/common/cist_fifo.sv dv/chk/cist_common_chk.sv \
                   dv/chk/cist_fifo_fv_sva.sv formal/fifo/cist_fifo_sva_tb.sv
AFIFO_SVA_FILES := rtl/common/cist_sync.sv rtl/common/cist_async_fifo.sv \
                   dv/chk/cist_async_fifo_fv_sva.sv formal/async_fifo/cist_async_fifo_sva_tb.sv

FORMAL_CHECKS += formal-sva-fifo formal-sva-fifo-vl formal-sva-async-fifo formal-sva-async-fifo-vl

formal-sva-fifo:
	@$(CHECK) $@ $(SIM_RUN) $(FIFO_SVA_FILES) $(SIM_TOP) cist_fifo_sva_tb $(SIM_SEED) 1

formal-sva-fifo-vl:
	@$(CHECK) $@ bash -c 'mkdir -p $(FORMAL_BUILD)/vl_fifo \
	  && $(FORMAL_VL) $(FIFO_SVA_FILES) --top-module cist_fifo_sva_tb \
	       -Mdir $(FORMAL_BUILD)/vl_fifo -o tb -j 4 \
	  && $(FORMAL_BUILD)/vl_fifo/tb'

formal-sva-async-fifo:
	@$(CHECK) $@ $(SIM_RUN) $(AFIFO_SVA_FILES) $(SIM_TOP) cist_async_fifo_sva_tb $(SIM_SEED) 1

formal-sva-async-fifo-vl:
	@$(CHECK) $@ bash -c 'mkdir -p $(FORMAL_BUILD)/vl_afifo \
	  && $(FORMAL_VL) $(AFIFO_SVA_FILES) --top-module cist_async_fifo_sva_tb \
	       -Mdir $(FORMAL_BUILD)/vl_afifo -o tb -j 4 \
	  && $(FORMAL_BUILD)/vl_afifo/tb'

# The token order assertions ride on the wrapper unit test, with a slow
# wrapper clock on the third seed as in the unit target
WRAPPER_SVA_FILES := -f dv/unit/wrapper/files.f dv/chk/cist_wrapper_fv_sva.sv

FORMAL_CHECKS += formal-sva-wrapper formal-sva-wrapper-vl

formal-sva-wrapper:
	@$(CHECK) $@ bash -c 'for seed in 1 2; do \
	  $(SIM_RUN) $(WRAPPER_SVA_FILES) $(SIM_TOP) cist_wrapper_tb $(SIM_SEED) $$seed +seed=$$seed || exit 1; done \
	  && $(SIM_RUN) $(WRAPPER_SVA_FILES) $(SIM_TOP) cist_wrapper_tb $(SIM_SEED) 3 +seed=3 +WRCK_PS=1800'

formal-sva-wrapper-vl:
	@$(CHECK) $@ bash -c 'mkdir -p $(FORMAL_BUILD)/vl_wrapper \
	  && $(FORMAL_VL) --x-initial unique $(WRAPPER_SVA_FILES) --top-module cist_wrapper_tb \
	       -Mdir $(FORMAL_BUILD)/vl_wrapper -o tb -j 4 \
	  && $(FORMAL_BUILD)/vl_wrapper/tb +verilator+quiet +verilator+seed+1 +seed=1'

# ============================================================================
# Logic BIST stream port
# ============================================================================

$(eval $(call formal_proof,lbist-stream-order,formal/lbist_stream/cist_lbist_stream.sby,order))
$(eval $(call formal_proof,lbist-stream-reserve,formal/lbist_stream/cist_lbist_stream.sby,reserve))
$(eval $(call formal_proof,lbist-stream-flush,formal/lbist_stream/cist_lbist_stream.sby,flush))
$(eval $(call formal_proof,lbist-stream-quiet,formal/lbist_stream/cist_lbist_stream.sby,quiet))
$(eval $(call formal_proof,lbist-stream-cover,formal/lbist_stream/cist_lbist_stream.sby,cover))

# The same properties ride on four top-level stream tests. Every test must
# pass, and no assertion of the bound checker may fire.
LBIST_STREAM_SVA_LOG   := $(FORMAL_BUILD)/sva_lbist_stream.log
LBIST_STREAM_SVA_TESTS := cmp_stalls cmp_abort cmp_reset cmp_throughput
LBIST_STREAM_SVA_FILES := -f rtl/cist_lbist_top.f -f dv/macros/macros.f -f dv/lbist/chk/cist_lbist_chk.f \
                          -f dv/lbist/tb/cist_lbist_tb.f +incdir+dv/lbist/tests \
                          dv/lbist/chk/cist_lbist_stream_fv_sva.sv

FORMAL_CHECKS += formal-sva-lbist-stream

formal-sva-lbist-stream:
	@mkdir -p $(FORMAL_BUILD)
	@$(CHECK) $@ bash -c 'status=0; \
	  for test in $(LBIST_STREAM_SVA_TESTS); do \
	    $(SIM_RUN) $(LBIST_STREAM_SVA_FILES) dv/lbist/tests/t_$$test.sv \
	      $(SIM_TOP) t_$$test $(SIM_SEED) 1 || status=1; \
	  done >$(LBIST_STREAM_SVA_LOG) 2>&1; \
	  grep "^PASS t_\|^FAIL t_" $(LBIST_STREAM_SVA_LOG); \
	  echo "checker messages: $$(grep -c "u_fv_sva" $(LBIST_STREAM_SVA_LOG))"; \
	  test $$status -eq 0 \
	  && test $$(grep -c "^PASS t_" $(LBIST_STREAM_SVA_LOG)) -eq $(words $(LBIST_STREAM_SVA_TESTS)) \
	  && ! grep -q "u_fv_sva" $(LBIST_STREAM_SVA_LOG)'

# ============================================================================
# Logic BIST partition ownership
# ============================================================================

# One harness holds the ownership, handshake and release properties. It is
# proved at three small sizes with the settle time and reset width free.
$(eval $(call formal_proof,lbist-own-c1d1,formal/lbist/cist_lbist_own.sby,c1d1))
$(eval $(call formal_proof,lbist-own-c4d1,formal/lbist/cist_lbist_own.sby,c4d1))
$(eval $(call formal_proof,lbist-own-c4d2,formal/lbist/cist_lbist_own.sby,c4d2))
$(eval $(call formal_proof,lbist-own-cover,formal/lbist/cist_lbist_own.sby,cover))

# The same properties ride on top-level tests. A check passes when its test
# passes, no assertion of the bound checker fires, and the checker has seen
# at least one release after a test pulse.
LBIST_OWN_SVA_DIR   := $(FORMAL_BUILD)/sva_lbist_own
LBIST_OWN_SVA_FILES := -f rtl/cist_lbist_top.f -f dv/macros/macros.f -f dv/lbist/chk/cist_lbist_chk.f \
                       -f dv/lbist/tb/cist_lbist_tb.f +incdir+dv/lbist/tests \
                       dv/lbist/chk/cist_lbist_own_fv_sva.sv

define lbist_own_verdict
  grep "^PASS t_\|^FAIL t_\|^OWN_FV" $(1); \
  test $$$$status -eq 0 && grep -q "^PASS t_$(2)" $(1) && ! grep -q "u_own_fv_sva" $(1) \
  && test $$$$(sed -n "s/^OWN_FV releases [0-9]* pulsed //p" $(1)) -gt 0
endef

define lbist_own_sva
FORMAL_CHECKS += formal-sva-lbist-own-$(1)
formal-sva-lbist-own-$(1):
	@mkdir -p $$(LBIST_OWN_SVA_DIR)
	@$$(CHECK) $$@ bash -c 'status=0; \
	  $$(SIM_RUN) $$(LBIST_OWN_SVA_FILES) dv/lbist/tests/t_$(2).sv $$(SIM_TOP) t_$(2) $$(SIM_SEED) 1 \
	    >$$(LBIST_OWN_SVA_DIR)/$(1).log 2>&1 || status=1; \
	  $(call lbist_own_verdict,$$(LBIST_OWN_SVA_DIR)/$(1).log,$(2))'
endef

define lbist_own_sva_vl
FORMAL_CHECKS += formal-sva-lbist-own-$(1)-vl
formal-sva-lbist-own-$(1)-vl:
	@mkdir -p $$(LBIST_OWN_SVA_DIR)/vl_$(1)
	@$$(CHECK) $$@ bash -c 'status=0; \
	  { $$(FORMAL_VL) --x-assign unique --x-initial unique $$(LBIST_OWN_SVA_FILES) dv/lbist/tests/t_$(2).sv \
	      --top-module t_$(2) -Mdir $$(LBIST_OWN_SVA_DIR)/vl_$(1) -o sim -j 2 \
	    && $$(LBIST_OWN_SVA_DIR)/vl_$(1)/sim +verilator+rand+reset+2 +verilator+seed+1 \
	         +verilator+error+limit+100; } >$$(LBIST_OWN_SVA_DIR)/$(1)-vl.log 2>&1 || status=1; \
	  $(call lbist_own_verdict,$$(LBIST_OWN_SVA_DIR)/$(1)-vl.log,$(2))'
endef

$(eval $(call lbist_own_sva,abort,lbist_abort))
$(eval $(call lbist_own_sva,release,lbist_release))
$(eval $(call lbist_own_sva,resets,lbist_resets))
$(eval $(call lbist_own_sva,cmp-abort,cmp_abort))
$(eval $(call lbist_own_sva,cmp-reset,cmp_reset))
$(eval $(call lbist_own_sva_vl,abort,lbist_abort))
$(eval $(call lbist_own_sva_vl,cmp-abort,cmp_abort))

# ============================================================================
# Target
# ============================================================================

formal:
	@$(MAKE) --no-print-directory -f formal/formal.mk -j $(FORMAL_JOBS) -k $(FORMAL_CHECKS)

.PHONY: formal $(FORMAL_CHECKS) $(ISO_SVA_LOG)
