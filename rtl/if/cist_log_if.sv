// ============================================================================
// cist_log_if.sv : register file to fault manager, log and pass maps
// ============================================================================

interface cist_log_if;
  import cist_pkg::*;

  // Syndrome log head
  logic                  head_valid;
  verdict_t              head;
  logic [7:0]            count;
  logic [15:0]           overflow;
  logic                  pop;              // pulse

  // Pass bitmap read
  logic                  pass_req;
  logic                  pass_prev;        // previous epoch's map
  logic [SNIP_W-1:0]     pass_snippet;
  logic                  pass_gnt;
  logic                  pass_rvalid;
  logic [MAX_CORES-1:0]  pass_rdata;

  logic [IRQ_W-1:0]      irq_set;          // event pulses

  modport regfile (
    input  head_valid, head, count, overflow, pass_gnt, pass_rvalid, pass_rdata, irq_set,
    output pop, pass_req, pass_prev, pass_snippet
  );

  modport fm (
    output head_valid, head, count, overflow, pass_gnt, pass_rvalid, pass_rdata, irq_set,
    input  pop, pass_req, pass_prev, pass_snippet
  );
endinterface
