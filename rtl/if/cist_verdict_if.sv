// ============================================================================
// cist_verdict_if.sv : verdict intake from ring head to fault manager
// ============================================================================

interface cist_verdict_if;
  logic                 valid;
  logic                 ready;
  cist_pkg::verdict_t   verdict;

  modport src (output valid, verdict, input ready);
  modport dst (input valid, verdict, output ready);
endinterface
