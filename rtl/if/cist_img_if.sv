// ============================================================================
// cist_img_if.sv : image word stream from fetch to ring head
// ============================================================================

interface cist_img_if;
  logic        valid;
  logic        ready;
  logic        last;   // end token, carries no data word
  logic        good;   // with last
  logic [63:0] data;

  modport src (output valid, last, good, data, input ready);
  modport dst (input valid, last, good, data, output ready);
endinterface
