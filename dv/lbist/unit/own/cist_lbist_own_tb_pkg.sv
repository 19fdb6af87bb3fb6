// ============================================================================
// cist_lbist_own_tb_pkg.sv : phases and causes of the partition domain tests
// ============================================================================

package cist_lbist_own_tb_pkg;

  // Ownership phases of the expected model
  typedef enum int {
    M_IDLE,
    M_ARMED,
    M_REQUEST,
    M_OWNED,
    M_RELEASE,
    M_DRAIN
  } model_phase_e;

  // Phases that a release cause can meet
  typedef enum int {
    AT_IDLE,
    AT_REQUEST,
    AT_GRANT,
    AT_OWNED_EARLY,
    AT_LOAD,
    AT_CAPTURE_SETTLE,
    AT_TRAIN,
    AT_AFTER_TRAIN,
    AT_UNLOAD,
    AT_RELEASE,
    AT_DRAIN,
    AT_COUNT
  } cause_phase_e;

  typedef enum int {
    CAUSE_END,
    CAUSE_ABORT,
    CAUSE_REVOKE,
    CAUSE_RESET,
    CAUSE_COUNT
  } cause_e;

  // Edge stamp of an event that has not happened
  localparam int NEVER = -1000;

endpackage
