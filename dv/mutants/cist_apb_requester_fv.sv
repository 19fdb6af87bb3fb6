// ============================================================================
// cist_apb_requester_fv.sv : APB4 requester rules for the mutant miters
// ============================================================================

module cist_apb_requester_fv #(
    parameter int ADDR_W = 12
) (
    input  logic              clk_i,
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [ADDR_W-1:0] paddr,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    input  logic              pready,
    output logic              started_o
);

  // An access phase follows a setup phase, and a setup phase or a waiting
  // access phase holds the transfer into the next cycle. No transfer starts
  // in the first cycle.
  logic              started_q;
  logic              hold_q;
  logic              write_q;
  logic [ADDR_W-1:0] addr_q;
  logic [      31:0] wdata_q;
  logic [       3:0] strb_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    hold_q    <= psel && (!penable || !pready);
    write_q   <= pwrite;
    addr_q    <= paddr;
    wdata_q   <= pwdata;
    strb_q    <= pstrb;
  end

  always_comb begin
    if (!started_q) begin
      assume (!psel);
    end
    if (penable) begin
      assume (psel);
    end
    if (started_q && !hold_q) begin
      assume (!penable);
    end
    if (started_q && hold_q) begin
      assume (psel && penable && pwrite == write_q && paddr == addr_q);
      assume (pwdata == wdata_q && pstrb == strb_q);
    end
  end

  assign started_o = started_q;

endmodule
