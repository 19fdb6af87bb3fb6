// ============================================================================
// cist_wimg_if.sv : image words from the test-access wrapper
// ============================================================================

interface cist_wimg_if;
  logic        valid;
  logic        ready;
  logic        sof;    // start of image, carries no data word
  logic        cut;    // image cut by a reset, carries no data word
  logic [63:0] data;

  modport src (output valid, sof, cut, data, input ready);
  modport dst (input valid, sof, cut, data, output ready);
endinterface
