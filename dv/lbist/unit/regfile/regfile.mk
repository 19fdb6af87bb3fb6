# ============================================================================
# regfile.mk : logic BIST register file and header unit test
# ============================================================================
# The default size and two corner sizes in the simulator, the default size in
# Verilator

LBIST_REGFILE_F   := -f dv/lbist/unit/regfile/cist_lbist_regfile_tb.f dv/lbist/unit/regfile/cist_lbist_regs_dpi.c
LBIST_REGFILE_MIN := $(SIM_PARAM) NUM_CHAINS=16 $(SIM_PARAM) NUM_CHANNELS=4 $(SIM_PARAM) NUM_DOMAINS=1 $(SIM_PARAM) CHAIN_LEN_W=4 $(SIM_PARAM) SNAP_DEPTH=1
LBIST_REGFILE_MAX := $(SIM_PARAM) NUM_CHAINS=256 $(SIM_PARAM) NUM_CHANNELS=32 $(SIM_PARAM) NUM_DOMAINS=8 $(SIM_PARAM) SNAP_DEPTH=15

UNIT_TESTS += unit-lbist-regfile unit-lbist-regfile-vl

unit-lbist-regfile:
	@$(CHECK) $@ bash -c '$(SIM_RUN) $(LBIST_REGFILE_F) -Isw/include $(SIM_TOP) cist_lbist_regfile_tb $(SIM_SEED) 1 +seed=1 && $(SIM_RUN) $(LBIST_REGFILE_F) -Isw/include $(SIM_TOP) cist_lbist_regfile_tb $(SIM_SEED) 2 +seed=2 $(LBIST_REGFILE_MIN) && $(SIM_RUN) $(LBIST_REGFILE_F) -Isw/include $(SIM_TOP) cist_lbist_regfile_tb $(SIM_SEED) 3 +seed=3 $(LBIST_REGFILE_MAX)'

unit-lbist-regfile-vl:
	@$(CHECK) $@ bash -c 'mkdir -p build/lbist_ctrl/vl_regfile && $(VL_UNIT) --top-module cist_lbist_regfile_tb $(LBIST_REGFILE_F) -CFLAGS -I$(CURDIR)/sw/include -Mdir build/lbist_ctrl/vl_regfile -o tb -j 2 && for s in 1 2 3; do build/lbist_ctrl/vl_regfile/tb +seed=$$s || exit 1; done'

.PHONY: unit-lbist-regfile unit-lbist-regfile-vl
