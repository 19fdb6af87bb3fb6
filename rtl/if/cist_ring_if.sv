// ============================================================================
// cist_ring_if.sv : one hop of the distribution ring
// ============================================================================

interface cist_ring_if;
  cist_pkg::flit_t flit;

  modport tx (output flit);
  modport rx (input flit);
endinterface
