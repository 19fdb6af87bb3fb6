// ============================================================================
// cist_wrapper_tb_apb.sv : register file stand-in on the wrapper port
// ============================================================================

module cist_wrapper_tb_apb
  import cist_wrapper_tb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          cist_apb_if.slave apb
);

  int unsigned min_wait = 0;
  int unsigned max_wait = 3;
  int unsigned error_pct = 10;
  bit stall = 1'b0;

  logic [31:0] mem[logic [15:0]];
  apb_xfer_t log_q[$];
  int setups = 0;
  int stray = 0;

  int unsigned wait_q;
  logic [31:0] rdata_q;
  bit error_q;
  logic ready;

  function automatic logic [31:0] peek(input logic [15:0] addr);
    return mem.exists(addr) ? mem[addr] : reg_init(addr);
  endfunction

  // ==========================================================================
  // Completer
  // ==========================================================================

  // The response is fixed in the setup phase. Besides the address rule, a
  // random share of transfers fails, which the log records.
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= 0;
    end else if (apb.psel && !apb.penable) begin
      setups  <= setups + 1;
      wait_q  <= $urandom_range(max_wait, min_wait);
      error_q <= reg_error(apb.paddr) || ($urandom_range(99, 0) < error_pct);
      rdata_q <= peek(apb.paddr);
    end else if (apb.psel && apb.penable && !ready && wait_q != 0) begin
      wait_q <= wait_q - 1;
    end
  end

  assign ready       = rst_n && apb.psel && apb.penable && !stall && (wait_q == 0);
  assign apb.pready  = ready;
  assign apb.pslverr = ready && error_q;
  assign apb.prdata  = (ready && !apb.pwrite && !error_q) ? rdata_q : '0;

  always @(posedge clk) begin
    if (ready) begin
      log_q.push_back('{write: apb.pwrite, addr: apb.paddr, wdata: apb.pwdata,
                      rdata: apb.prdata, error: error_q});
      if (apb.pwrite && !error_q) begin
        mem[apb.paddr] = apb.pwdata;
      end
    end
    if (rst_n && apb.penable && !apb.psel) begin
      stray <= stray + 1;
    end
  end

endmodule
