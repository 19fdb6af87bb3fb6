// ============================================================================
// cist_lbist_tb_if.sv : resets, APB and edge count of the harness
// ============================================================================

interface cist_lbist_tb_if (
    input logic clk
);

  logic          sys_rst_n;
  logic          rst_n;
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic   [11:0] paddr;
  logic   [31:0] pwdata;
  logic   [ 3:0] pstrb;
  logic   [ 2:0] pprot;
  logic          pready;
  logic   [31:0] prdata;
  logic          pslverr;
  logic          irq;

  // Rising edges so far. Read it between edges, where it names the last one.
  longint        edge_count = 0;

  always @(posedge clk) edge_count = edge_count + 1;

  initial begin
    sys_rst_n = 1'b0;
    rst_n     = 1'b0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;
  end

endinterface
