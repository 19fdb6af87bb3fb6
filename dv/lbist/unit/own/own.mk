# ============================================================================
# own.mk : clock controller and partition boundary unit test
# ============================================================================
# Three seeds in each simulator, the third at three clock domains

OWN_F := dv/lbist/unit/own/own.f

UNIT_TESTS += unit-lbist-own unit-lbist-own-vl

unit-lbist-own:
	@$(CHECK) $@ bash -c '$(SIM_RUN) -f $(OWN_F) $(SIM_TOP) cist_lbist_own_tb $(SIM_SEED) 1 && $(SIM_RUN) -f $(OWN_F) $(SIM_TOP) cist_lbist_own_tb $(SIM_SEED) 2 && $(SIM_RUN) -f $(OWN_F) $(SIM_TOP) cist_lbist_own_tb $(SIM_SEED) 3 $(SIM_PARAM) NUM_DOMAINS=3'

unit-lbist-own-vl:
	@$(CHECK) $@ bash -c 'mkdir -p build/lbist_own/vl && $(VL_UNIT) -f $(OWN_F) --top-module cist_lbist_own_tb -Mdir build/lbist_own/vl -o tb -j 2 && for s in 1 2 3; do build/lbist_own/vl/tb +verilator+seed+$$s || exit 1; done'

.PHONY: unit-lbist-own unit-lbist-own-vl
