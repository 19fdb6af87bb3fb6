// ============================================================================
// cist_desc_if.sv : descriptor table port of the sequencer
// ============================================================================

interface cist_desc_if;
  logic                           req;
  logic                           write;    // status field only
  logic [cist_pkg::SNIP_W-1:0]    index;
  cist_pkg::desc_status_e         wstatus;
  logic                           gnt;
  logic                           rvalid;
  cist_pkg::desc_t                rdata;

  modport seq     (output req, write, index, wstatus, input gnt, rvalid, rdata);
  modport regfile (input req, write, index, wstatus, output gnt, rvalid, rdata);
endinterface
