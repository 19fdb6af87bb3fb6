// ============================================================================
// cist_clstat_if.sv : cluster status towards the sequencer
// ============================================================================

interface cist_clstat_if;
  logic                                    standby_free;   // registered
  logic                                    idle;           // no bound core, no verdict queued
  logic [cist_pkg::CORES_PER_CLUSTER-1:0]  quarantined;    // core domain

  modport cluster (output standby_free, idle, quarantined);
  modport seq     (input standby_free, idle, quarantined);
endinterface
