// ============================================================================
// cist_lbist_own_if.sv : partition ownership and release
// ============================================================================

interface cist_lbist_own_if;

  // Controller to boundary
  logic run_req;      // level, from start until the run ends
  logic run_end;      // the last test pulse of the run is enabled this cycle

  // Boundary to controller and clock controller
  logic held;         // from grant until the partition is free again
  logic owned;        // partition granted and no release in progress
  logic scan_go;      // test points are up, scan enable may rise
  logic revoked;      // pulse, grant fell while owned
  logic release_now;  // release starts at the end of this cycle
  logic free_run;     // release clocks, every gate passes clk

  // Clock controller to boundary
  logic pulsed;       // a test pulse has reached the partition since grant

  modport ctrl (
    output run_req, run_end,
    input  owned, scan_go, revoked, release_now
  );

  modport boundary (
    input  run_req, run_end, pulsed,
    output held, owned, scan_go, revoked, release_now, free_run
  );

  modport occ (
    input  held, owned, scan_go, release_now, free_run,
    output pulsed
  );
endinterface
