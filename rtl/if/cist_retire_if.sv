// ============================================================================
// cist_retire_if.sv : dual-lane retire trace of one core
// ============================================================================

interface cist_retire_if;
  logic [1:0]       valid;
  logic [1:0][63:0] pc;
  logic [1:0][4:0]  rd;
  logic [1:0]       wen;
  logic [1:0][63:0] data;

  modport core (output valid, pc, rd, wen, data);
  modport sink (input valid, pc, rd, wen, data);
endinterface
