// ============================================================================
// cist_run_if.sv : cluster tester to one core slice
// ============================================================================

interface cist_run_if;
  import cist_pkg::*;

  // Scheduling and binding
  logic                  want;         // registered: run the active buffer
  logic                  active_buf;
  logic                  bind_now;     // pulse, binds to active_buf
  logic                  unbind;       // pulse, frees bound_buf
  logic                  bound_buf;
  run_hdr_t              hdr;          // header of bound_buf

  // Verdict
  logic                  result_valid; // pulse
  cause_e                result_cause;
  logic [63:0]           result_sig;
  logic [RETIRE_W-1:0]   result_retired;
  logic [CYCLE_W-1:0]    result_cycles;
  logic                  result_ack;   // pulse: classified, quarantine updated

  logic                  quarantined;  // core domain

  // Claim
  logic                  claimed;      // core domain: from the claim request to its release

  modport cluster (
    output want, active_buf, hdr, result_ack, quarantined,
    input  bind_now, unbind, bound_buf, claimed,
    input  result_valid, result_cause, result_sig, result_retired, result_cycles
  );

  modport core (
    input  want, active_buf, hdr, result_ack, quarantined,
    output bind_now, unbind, bound_buf, claimed,
    output result_valid, result_cause, result_sig, result_retired, result_cycles
  );
endinterface
