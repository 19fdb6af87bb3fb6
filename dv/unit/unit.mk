# ============================================================================
# unit.mk : unit tests of the hardest units
# ============================================================================
# Each unit test runs in the simulator and in Verilator on fixed seeds.

VL_UNIT = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps

# ----------------------------------------------------------------------------
# Sequencer and fault manager
# ----------------------------------------------------------------------------

UNIT_TESTS += unit-seq-fm unit-seq-fm-vl

# tb_seq_close runs the sequencer with the real library fetch on wrapper images
unit-seq-fm:
	@$(CHECK) $@ bash -c 'for s in 1 2 3; do for top in tb_seq_fm tb_seq_close; do \
	  $(SIM_RUN) -f dv/unit/seq_fm/seq_fm.f $(SIM_TOP) $$top $(SIM_SEED) $$s || exit 1; done; done'

unit-seq-fm-vl:
	@$(CHECK) $@ bash -c 'for top in tb_seq_fm tb_seq_close; do mkdir -p build/vl/$$top && \
	  $(VL_UNIT) -f dv/unit/seq_fm/seq_fm.f --top-module $$top -Mdir build/vl/$$top -o tb -j 4 && \
	  build/vl/$$top/tb +verilator+seed+1 || exit 1; done'



# ----------------------------------------------------------------------------
# Cluster tester
# ----------------------------------------------------------------------------

UNIT_TESTS += unit-cluster unit-cluster-vl

unit-cluster:
	@$(CHECK) $@ bash -c 'for s in 1 2 3; do $(SIM_RUN) -f dv/unit/cluster/cist_cluster_tb.f $(SIM_TOP) cist_cluster_tb $(SIM_SEED) $$s || exit 1; done'

unit-cluster-vl:
	@$(CHECK) $@ bash -c 'mkdir -p build/vl/cluster && $(VL_UNIT) -f dv/unit/cluster/cist_cluster_tb.f --top-module cist_cluster_tb -Mdir build/vl/cluster -o tb -j 4 && build/vl/cluster/tb +verilator+seed+1 +verilator+error+limit+1000'

# ----------------------------------------------------------------------------
# Core slice
# ----------------------------------------------------------------------------

UNIT_TESTS += unit-core-slice unit-core-slice-vl

unit-core-slice:
	@$(CHECK) $@ bash -c 'for s in 1 2 3; do $(SIM_RUN) -f dv/unit/core_slice/cist_core_slice_tb.f $(SIM_TOP) cist_core_slice_tb $(SIM_SEED) $$s || exit 1; done'

unit-core-slice-vl:
	@$(CHECK) $@ bash -c 'mkdir -p build/vl/core_slice && $(VL_UNIT) -f dv/unit/core_slice/cist_core_slice_tb.f --top-module cist_core_slice_tb -Mdir build/vl/core_slice -o tb -j 4 && for s in 1 2 3; do build/vl/core_slice/tb +verilator+seed+$$s || exit 1; done'

# ----------------------------------------------------------------------------
# Register file and C header
# ----------------------------------------------------------------------------

UNIT_TESTS += unit-regfile unit-regfile-vl

REGFILE_F = -f dv/unit/regfile/cist_regfile_tb.f dv/unit/regfile/cist_regs_dpi.c

unit-regfile:
	@$(CHECK) $@ bash -c '$(SIM_RUN) $(REGFILE_F) -Isw/include $(SIM_TOP) cist_regfile_tb $(SIM_SEED) 1 +seed=1 && $(SIM_RUN) $(REGFILE_F) -Isw/include $(SIM_TOP) cist_regfile_tb $(SIM_SEED) 2 +seed=2 $(SIM_PARAM) NUM_CLUSTERS=3 $(SIM_PARAM) WRAPPER_EN=0'

unit-regfile-vl:
	@$(CHECK) $@ bash -c 'mkdir -p build/vl/regfile && $(VL_UNIT) --top-module cist_regfile_tb $(REGFILE_F) -CFLAGS -I$(CURDIR)/sw/include -Mdir build/vl/regfile -o tb -j 4 && build/vl/regfile/tb +seed=1'

# ----------------------------------------------------------------------------
# Library fetch and ring head
# ----------------------------------------------------------------------------

UNIT_TESTS += unit-lib-fetch unit-lib-fetch-vl unit-ring-head unit-ring-head-vl

unit-lib-fetch:
	@$(CHECK) $@ bash -c 'for s in 1 2 3; do $(SIM_RUN) -f dv/unit/lib_fetch/cist_lib_fetch_tb.f $(SIM_TOP) cist_lib_fetch_tb $(SIM_SEED) $$s || exit 1; done'

unit-lib-fetch-vl:
	@$(CHECK) $@ bash -c 'mkdir -p build/vl/lib_fetch && $(VL_UNIT) -f dv/unit/lib_fetch/cist_lib_fetch_tb.f --top-module cist_lib_fetch_tb -Mdir build/vl/lib_fetch -o tb -j 4 && build/vl/lib_fetch/tb +verilator+seed+1'

unit-ring-head:
	@$(CHECK) $@ bash -c 'for s in 1 2 3; do $(SIM_RUN) -f dv/unit/lib_fetch/cist_lib_fetch_tb.f $(SIM_TOP) cist_ring_head_tb $(SIM_SEED) $$s || exit 1; done'

unit-ring-head-vl:
	@$(CHECK) $@ bash -c 'mkdir -p build/vl/ring_head && $(VL_UNIT) -f dv/unit/lib_fetch/cist_lib_fetch_tb.f --top-module cist_ring_head_tb -Mdir build/vl/ring_head -o tb -j 4 && build/vl/ring_head/tb +verilator+seed+1'

# ----------------------------------------------------------------------------
# Test-access wrapper
# ----------------------------------------------------------------------------

UNIT_TESTS += unit-wrapper unit-wrapper-vl

WRAPPER_TB = -f dv/unit/wrapper/files.f $(SIM_TOP) cist_wrapper_tb

unit-wrapper:
	@$(CHECK) $@ bash -c 'for s in 1 2; do $(SIM_RUN) $(WRAPPER_TB) $(SIM_SEED) $$s +seed=$$s || exit 1; done && $(SIM_RUN) $(WRAPPER_TB) $(SIM_SEED) 3 +seed=3 +WRCK_PS=1800 && for s in 1 2 3; do $(SIM_RUN) $(WRAPPER_TB) $(SIM_SEED) $$s +seed=$$s +test=powerup $(call SIM_RANDOM_START,$$s,cist_wrapper) || exit 1; done'

unit-wrapper-vl:
	@$(CHECK) $@ bash -c 'mkdir -p build/vl/wrapper && $(VL_UNIT) --x-initial unique -f dv/unit/wrapper/files.f --top-module cist_wrapper_tb -Mdir build/vl/wrapper -o tb -j 4 && for s in 1 2; do build/vl/wrapper/tb +verilator+quiet +verilator+error+limit+1000 +verilator+seed+$$s +seed=$$s || exit 1; done && build/vl/wrapper/tb +verilator+quiet +verilator+seed+3 +seed=3 +WRCK_PS=1800 && build/vl/wrapper/tb +verilator+quiet +verilator+rand+reset+2 +verilator+seed+1 +seed=1 +test=powerup'
