// ============================================================================
// cist_core_slice_tb_bufrd.sv : snippet buffer row port responder
// ============================================================================

module cist_core_slice_tb_bufrd
  import cist_pkg::*;
  import cist_core_slice_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    cist_bufrd_if port
);

  int unsigned grant_pct = 60;

  logic        allow_q;
  int unsigned waited;

  // Grant is combinational in the request cycle, as at the bank arbiter
  assign port.gnt = port.req && allow_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      allow_q <= 1'b0;
      waited = 0;
      port.rvalid <= 1'b0;
      port.rdata  <= '0;
    end else begin
      if (port.req && !port.gnt) begin
        waited++;
      end else begin
        waited = 0;
      end

      // Every request is granted within eight cycles
      allow_q <= (($urandom % 100) < grant_pct) || (waited >= 6);

      // The row is driven in the rvalid cycle only, as the bank RAM output
      // moves on with the next read
      port.rvalid <= port.req && port.gnt;
      if (port.req && port.gnt) begin
        port.rdata <= images[port.buf_sel].row(port.row);
      end else begin
        port.rdata <= {ROW_W{1'bx}};
      end
    end
  end

endmodule
