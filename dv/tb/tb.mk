# ============================================================================
# tb.mk : top-level tests of cist_top
# ============================================================================

TB_TESTS   := t_smoke t_passthru t_axi_lat t_img_errors t_reset_first_cycle t_img_delivery \
              t_abort t_faults

RTL_F      ?= rtl/cist_top.f
MACRO_F    ?= dv/macros/macros.f
CHK_F      ?= dv/chk/cist_chk.f
CHECK      ?= scripts/check.sh
IMAGE_DIR  ?= build/images

TB_BUILD   ?= build/tb
TB_LOGS    ?= build/logs
TB_LIB     ?= $(IMAGE_DIR)/library.lst
TB_FILES   := -f $(RTL_F) -f $(MACRO_F) $(if $(wildcard $(CHK_F)),-f $(CHK_F)) -f dv/tests/tb.f
TB_VLT     := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --timescale 1ns/1ps -j 4

# Full-size runs need more time than the default check limit
TB_FULL_TIMEOUT ?= 7200

# ============================================================================
# One cluster, in the simulator and in Verilator
# ============================================================================

test-top: $(TB_TESTS:%=top-%)

test-top-vl: $(TB_TESTS:%=top-vl-%)

top-%: images
	@$(CHECK) $@ $(SIM_RUN) $(TB_FILES) dv/tests/$*.sv $(SIM_TOP) $* $(SIM_SEED) 1 \
	  $(SIM_PARAM)NUM_CLUSTERS=1 +lib=$(TB_LIB)

top-vl-%: images
	@mkdir -p $(TB_BUILD)/vl1/$*
	@$(CHECK) $@ bash -c '$(TB_VLT) $(TB_FILES) dv/tests/$*.sv --top-module $* \
	  -GNUM_CLUSTERS=1 -Mdir $(TB_BUILD)/vl1/$* -o sim && $(TB_BUILD)/vl1/$*/sim +lib=$(TB_LIB)'

# ============================================================================
# Full size, sixteen clusters
# ============================================================================

test-full: $(TB_TESTS:%=full-%)

full-%: images
	@CHECK_TIMEOUT=$(TB_FULL_TIMEOUT) $(CHECK) $@ $(SIM_RUN) $(TB_FILES) dv/tests/$*.sv \
	  $(SIM_TOP) $* $(SIM_SEED) 1 $(SIM_PARAM)NUM_CLUSTERS=16 +lib=$(TB_LIB)

# Image delivery figure at full size
delivery: full-t_img_delivery
	@grep "^delivery:" $(TB_LOGS)/full-t_img_delivery.log

TOP_TESTS    += test-top
TOP_TESTS_VL += test-top-vl

.PHONY: test-top test-top-vl test-full delivery
