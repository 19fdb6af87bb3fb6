# ============================================================================
# units.mk : parameters and resets of each unit built alone
# ============================================================================

# Parameters as cist_top sets them at 16 clusters with the wrapper, taking
# the last cluster and its last core
UNIT_PARAMS_cist_core_slice     := CORE_ID=63
UNIT_PARAMS_cist_cluster_tester := CLUSTER_ID=15
UNIT_PARAMS_cist_regfile        := NUM_CLUSTERS=16 WRAPPER_EN=1
UNIT_PARAMS_cist_sequencer      := NUM_CLUSTERS=16
UNIT_PARAMS_cist_lib_fetch      :=
UNIT_PARAMS_cist_ring_head      := NUM_CLUSTERS=16
UNIT_PARAMS_cist_fault_mgr      := NUM_CLUSTERS=16
UNIT_PARAMS_cist_wrapper        :=

# Synchronous reset inputs
UNIT_RESETS_cist_core_slice     := sys_rst_ni rst_ni
UNIT_RESETS_cist_cluster_tester := sys_rst_ni rst_ni
UNIT_RESETS_cist_regfile        := rst_ni
UNIT_RESETS_cist_sequencer      := rst_ni
UNIT_RESETS_cist_lib_fetch      := sys_rst_ni rst_ni
UNIT_RESETS_cist_ring_head      := rst_ni
UNIT_RESETS_cist_fault_mgr      := rst_ni
UNIT_RESETS_cist_wrapper        := wrst_ni rst_ni
