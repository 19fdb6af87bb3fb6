// ============================================================================
// cist_fetch_if.sv : image fetch request and result
// ============================================================================

interface cist_fetch_if;
  logic                       start_valid;
  logic                       start_ready;
  cist_pkg::desc_t            desc;
  logic                       from_wrapper;
  logic                       abandon;         // level: end a wrapper image still waiting for words

  logic                       done_valid;
  cist_pkg::desc_status_e     done_status;
  logic                       done_abandoned;  // with done_valid

  modport seq   (output start_valid, desc, from_wrapper, abandon,
                 input  start_ready, done_valid, done_status, done_abandoned);
  modport fetch (input  start_valid, desc, from_wrapper, abandon,
                 output start_ready, done_valid, done_status, done_abandoned);
endinterface
