// ============================================================================
// cist_fetch_if.sv : image fetch request and result
// ============================================================================

interface cist_fetch_if;
  logic                       start_valid;
  logic                       start_ready;
  cist_pkg::desc_t            desc;
  logic                       from_wrapper;

  logic                       done_valid;
  cist_pkg::desc_status_e     done_status;

  modport seq   (output start_valid, desc, from_wrapper, input start_ready, done_valid, done_status);
  modport fetch (input start_valid, desc, from_wrapper, output start_ready, done_valid, done_status);
endinterface
