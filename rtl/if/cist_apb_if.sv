// ============================================================================
// cist_apb_if.sv : APB4 completer link
// ============================================================================

interface cist_apb_if #(
  parameter int ADDR_W = cist_pkg::APB_ADDR_W
);
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [31:0]       pwdata;
  logic [3:0]        pstrb;
  logic [2:0]        pprot;
  logic              pready;
  logic [31:0]       prdata;
  logic              pslverr;

  modport master (
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
    input  pready, prdata, pslverr
  );

  modport slave (
    input  psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
    output pready, prdata, pslverr
  );

  modport monitor (
    input psel, penable, pwrite, paddr, pwdata, pstrb, pprot, pready, prdata, pslverr
  );
endinterface
