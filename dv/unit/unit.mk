# ============================================================================
# unit.mk : unit tests of the hardest units
# ============================================================================
# Each unit test runs in the simulator and in Verilator on fixed seeds.

VL_UNIT = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps

# ----------------------------------------------------------------------------
# Sequencer and fault manager
# ----------------------------------------------------------------------------

UNIT_TESTS += unit-seq-fm unit-seq-fm-vl

unit-seq-fm:
	@$(CHECK) $@ bash -c 'for s in 1 2 3; do $(SIM_RUN) -f dv/unit/seq_fm/seq_fm.f $(SIM_TOP) tb_seq_fm $(SIM_SEED) $$s || exit 1; done'

unit-seq-fm-vl:
	@$(CHECK) $@ bash -c 'mkdir -p build/vl/seq_fm && $(VL_UNIT) -f dv/unit/seq_fm/seq_fm.f --top-module tb_seq_fm -Mdir build/vl/seq_fm -o tb -j 4 && build/vl/seq_fm/tb +verilator+seed+1'



# ----------------------------------------------------------------------------
# Cluster tester
# ----------------------------------------------------------------------------

UNIT_TESTS += unit-cluster unit-cluster-vl

unit-cluster:
	@$(CHECK) $@ bash -c 'for s in 1 2 3; do $(SIM_RUN) -f dv/unit/cluster/cist_cluster_tb.f $(SIM_TOP) cist_cluster_tb $(SIM_SEED) $$s || exit 1; done'

unit-cluster-vl:
	@$(CHECK) $@ bash -c 'mkdir -p build/vl/cluster && $(VL_UNIT) -f dv/unit/cluster/cist_cluster_tb.f --top-module cist_cluster_tb -Mdir build/vl/cluster -o tb -j 4 && build/vl/cluster/tb +verilator+seed+1 +verilator+error+limit+1000'
