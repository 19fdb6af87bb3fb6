// ============================================================================
// cist_bufrd_if.sv : snippet buffer row read port
// ============================================================================

interface cist_bufrd_if;
  import cist_pkg::*;

  logic                  req;          // held with buf_sel and row until gnt
  logic                  buf_sel;
  logic [ROW_IDX_W-1:0]  row;
  logic                  gnt;
  logic                  rvalid;       // one cycle after gnt
  logic [ROW_W-1:0]      rdata;        // valid with rvalid only

  modport req_port (output req, buf_sel, row, input gnt, rvalid, rdata);
  modport arb_port (input req, buf_sel, row, output gnt, rvalid, rdata);
endinterface
